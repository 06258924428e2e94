#!/usr/bin/env python3
"""Check the rx_first_limit test against the reorder model"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_rx_old_single  # noqa: E402

if __name__ == "__main__":
    sys.exit(check_rx_old_single.main(sys.argv[1], "rx_first_limit"))
