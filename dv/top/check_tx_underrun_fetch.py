#!/usr/bin/env python3
"""Heavy fetch at the peak rate: no underrun, framing against the TXVECTOR, every MSDU once"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import trafficcheck  # noqa: E402

if __name__ == "__main__":
    sys.exit(trafficcheck.check(sys.argv[1], "tx_underrun_fetch"))
