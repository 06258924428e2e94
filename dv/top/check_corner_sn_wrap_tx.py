#!/usr/bin/env python3
"""Transmit check of corner_sn_wrap_tx against the reference model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import txcheck  # noqa: E402

if __name__ == "__main__":
    sys.exit(txcheck.check_sn_wrap(sys.argv[1], "corner_sn_wrap_tx"))
