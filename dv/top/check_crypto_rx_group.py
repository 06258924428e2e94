#!/usr/bin/env python3
"""Group frames of two TIDs under one group key, each TID on its own replay counter"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402

# SN 104 repeats PN 11 of TID 6
STATUSES = {104: cc.RXS_REPLAY}

if __name__ == "__main__":
    sys.exit(cc.check_rx_group(sys.argv[1], "crypto_rx_group", STATUSES))
