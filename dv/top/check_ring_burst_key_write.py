#!/usr/bin/env python3
"""Check a protected category ring burst whose pairwise slot is rewritten while a frame waits for its lost ACK and later frames are staged"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model  # noqa: E402

if __name__ == "__main__":
    sys.exit(ring_model.check_protected_ring(sys.argv[1], "ring_burst_key_write"))
