#!/usr/bin/env python3
"""Check a category ring burst with failed descriptor reads and a chain too long for any PPDU while the completion ring is full: no record is lost or overwritten"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model  # noqa: E402

if __name__ == "__main__":
    sys.exit(ring_model.check_ring_burst(sys.argv[1], "ring_burst_drop_race", packing=False))
