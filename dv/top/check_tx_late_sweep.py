#!/usr/bin/env python3
"""Host latency sweep: late MPDUs as zero-length delimiters, every MSDU once or dropped"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import trafficcheck  # noqa: E402

if __name__ == "__main__":
    sys.exit(trafficcheck.check(sys.argv[1], "tx_late_sweep"))
