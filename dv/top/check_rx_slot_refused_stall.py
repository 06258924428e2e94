#!/usr/bin/env python3
"""Check of rx_slot_refused_stall against the reorder model"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from check_rx_slot_refused import check  # noqa: E402

if __name__ == "__main__":
    sys.exit(check(sys.argv[1], "rx_slot_refused_stall"))
