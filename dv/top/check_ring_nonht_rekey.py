#!/usr/bin/env python3
"""Check protected non-HT category ring frames staged before their key slots are rewritten: none goes out under the old key"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model  # noqa: E402

if __name__ == "__main__":
    sys.exit(ring_model.check_protected_ring(sys.argv[1], "ring_nonht_rekey"))
