#!/usr/bin/env python3
"""Check a category ring burst with lost ACKs in the middle: ring order on air and in the completions, each retry ahead of every later frame"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model  # noqa: E402

if __name__ == "__main__":
    sys.exit(ring_model.check_ring_burst(sys.argv[1], "ring_burst_retry_mid"))
