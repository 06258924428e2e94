#!/usr/bin/env python3
"""Receive check of corner_bar_past against the reorder model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import rxcheck  # noqa: E402

if __name__ == "__main__":
    sys.exit(rxcheck.check(sys.argv[1], "corner_bar_past"))
