#!/usr/bin/env python3
"""Rekey through the other key ID with retries pending, without loss"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402

if __name__ == "__main__":
    sys.exit(cc.check_key_switch(sys.argv[1], "crypto_key_switch"))
