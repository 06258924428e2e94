#!/usr/bin/env python3
"""NAV reset by the RTS rule: CTS answers, the waiting TXOP and the CTS counters against the NAV model"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from check_nav_cf_end import check_nav_test  # noqa: E402

if __name__ == "__main__":
    sys.exit(check_nav_test(sys.argv[1], "nav_rts_reset", "rts", 2))
