#!/usr/bin/env python3
"""Check a category ring burst whose third ACK is lost, as ring_burst_txop is checked"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_ring_burst_txop  # noqa: E402

if __name__ == "__main__":
    sys.exit(check_ring_burst_txop.main(sys.argv[1], "ring_burst_lost_ack"))
