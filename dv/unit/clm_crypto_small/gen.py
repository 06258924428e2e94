#!/usr/bin/env python3
"""Write crypto unit stimuli for the small build."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "clm_crypto"))

import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(small=True)
