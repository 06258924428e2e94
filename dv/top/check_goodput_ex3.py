#!/usr/bin/env python3
"""Goodput of worked example 3 against S_max with the measured backoff"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import goodput  # noqa: E402

if __name__ == "__main__":
    sys.exit(goodput.check(sys.argv[1], example=3))
