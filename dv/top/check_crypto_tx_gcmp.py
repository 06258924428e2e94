#!/usr/bin/env python3
"""Protected A-MPDUs of A-MSDUs: every MPDU opened and checked"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck  # noqa: E402

if __name__ == "__main__":
    sys.exit(cryptocheck.check_tx(sys.argv[1], "crypto_tx_gcmp"))
