#!/usr/bin/env python3
"""Unprotected group data, accepted before a group key is installed and dropped after"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402

NAME = "crypto_rx_group_plain"


def statuses(out_dir):
    """A plain group frame that arrives once a group key is valid is dropped
    as unprotected, like unicast data from a station with a pairwise key."""
    first = int(cc.info_value(cc.info_words(out_dir), "group_key_sn"))
    return {m["sn"]: cc.RXS_UNPROTECTED for m in cc.peer_mpdus(out_dir)
            if m["flags"] & crypto.SEAL_PLAIN and m["sn"] >= first}


if __name__ == "__main__":
    try:
        want = statuses(sys.argv[1])
    except (OSError, ValueError, KeyError) as exc:
        print(f"{NAME}: ERROR {exc}")
        print(f"FAIL check_{NAME}")
        sys.exit(1)
    print(f"{NAME}: model drops SNs {sorted(want)} as unprotected")
    if not want:
        print(f"{NAME}: ERROR no unprotected frame arrived under the group key")
        print(f"FAIL check_{NAME}")
        sys.exit(1)
    sys.exit(cc.check_rx_group(sys.argv[1], NAME, want))
