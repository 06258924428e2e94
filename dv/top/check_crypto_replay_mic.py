#!/usr/bin/env python3
"""Replay, MIC failure, unprotected frame and missing key, each with its status"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402

RX_STATION = 1
RX_TID = 6

# SN 18 replays PN 104, 19 has a corrupt MIC, 21 is unprotected, 22 names key ID 1 with no key
STATUSES = {18: cc.RXS_REPLAY, 19: cc.RXS_MIC, 21: cc.RXS_UNPROTECTED, 22: cc.RXS_NO_KEY}

if __name__ == "__main__":
    sys.exit(cc.check_rx(sys.argv[1], "crypto_replay_mic", STATUSES, RX_STATION, RX_TID).finish())
