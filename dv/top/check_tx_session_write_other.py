#!/usr/bin/env python3
"""Check a write of one of two sessions of a category while its plan waits"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import session_write  # noqa: E402

PLACES = ("waiting", "before_first", "after_first", "before_second")

if __name__ == "__main__":
    sys.exit(session_write.check(sys.argv[1], "tx_session_write_other", "other", PLACES))
