#!/usr/bin/env python3
"""Check a session write placed around the block ack ahead of a TXOP continuation"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import session_write  # noqa: E402

PLACES = ("first_air", "answer_wait", "answer_rx", "after_answer")

if __name__ == "__main__":
    sys.exit(session_write.check(sys.argv[1], "tx_session_write_txop", "txop", PLACES))
