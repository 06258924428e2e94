#!/usr/bin/env python3
"""Check a transmit session written again at a series of points of its exchange"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import session_rewrite  # noqa: E402

PLACES = ("busy", "before_start", "after_start", "air", "gap", "free")

if __name__ == "__main__":
    sys.exit(session_rewrite.check(sys.argv[1], "tx_session_rewrite_sweep", PLACES))
