#!/usr/bin/env python3
"""Check a category ring burst longer than its TXOP limit: no TXOP of more than one frame runs past the limit, and a frame goes to the next TXOP only when it does not fit"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model  # noqa: E402

if __name__ == "__main__":
    sys.exit(ring_model.check_ring_burst(sys.argv[1], "ring_burst_txop_split"))
