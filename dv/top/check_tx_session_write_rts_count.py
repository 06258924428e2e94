#!/usr/bin/env python3
"""Check the MSDUs of a session written just before the RTS that protects them"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import session_write  # noqa: E402

PLACES = ("before_first", "first_air")

if __name__ == "__main__":
    sys.exit(session_write.check(sys.argv[1], "tx_session_write_rts_count", "rts", PLACES))
