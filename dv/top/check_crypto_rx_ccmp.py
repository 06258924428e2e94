#!/usr/bin/env python3
"""Protected A-MPDUs from the peer delivered decrypted in SN order"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402

RX_STATION = 1
RX_TID = 6


if __name__ == "__main__":
    sys.exit(cc.check_rx(sys.argv[1], "crypto_rx_ccmp", {}, RX_STATION, RX_TID).finish())
