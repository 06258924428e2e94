#!/usr/bin/env python3
"""Check the peak-rate run with 64-octet MSDUs, a 1,280-cycle host and symbol-burst pulls"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import peak_host  # noqa: E402

if __name__ == "__main__":
    sys.exit(peak_host.check(sys.argv[1], "tx_peak_64"))
