#!/usr/bin/env python3
"""Key written to an empty pairwise slot while a plain A-MPDU is on air"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402

NAME = "crypto_key_plain"

if __name__ == "__main__":
    try:
        rc = cc.check_key_plain(sys.argv[1], NAME)
        rc |= cc.check_rekey_psdu(sys.argv[1], NAME)
    except (OSError, ValueError, KeyError, IndexError) as exc:
        print(f"{NAME}: ERROR {exc}")
        print(f"FAIL check_{NAME}")
        rc = 1
    sys.exit(rc)
