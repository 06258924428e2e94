#!/usr/bin/env python3
"""Check the lifetime drops of the cnt_lifetime test, as cnt_drops is checked"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_cnt_drops  # noqa: E402

if __name__ == "__main__":
    sys.exit(check_cnt_drops.main(sys.argv[1]))
