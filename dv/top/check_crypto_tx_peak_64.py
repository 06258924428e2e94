#!/usr/bin/env python3
"""Peak-rate transmit with CCMP and 64-octet MSDUs: every MPDU opened, no zero-length delimiter"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402

MSDU_LEN = 64

if __name__ == "__main__":
    sys.exit(cc.check_tx_peak(sys.argv[1], "crypto_tx_peak_64", MSDU_LEN))
