#!/usr/bin/env python3
"""A group frame staged on a category ring before its group slot is rewritten under GCMP-256"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_crypto_group_rekey as rekey  # noqa: E402

if __name__ == "__main__":
    sys.exit(rekey.main(sys.argv[1], "crypto_group_rekey_gcmp"))
