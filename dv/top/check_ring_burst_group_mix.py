#!/usr/bin/env python3
"""Check group and no-ack frames among acknowledged ones in a category ring burst: each ends its TXOP and completes at its transmit end"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model  # noqa: E402

if __name__ == "__main__":
    sys.exit(ring_model.check_ring_burst(sys.argv[1], "ring_burst_group_mix"))
