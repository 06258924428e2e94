#!/usr/bin/env python3
"""Session MPDUs held across a full lap of their key slot's generation"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402

NAME = "crypto_key_gen_wrap"

# Result of the replay check in release order
RXS_KEY_OLD = 6


def statuses(out_dir):
    """SNs decrypted under the first key and released after the slot was
    written again are old-key drops, however many writes came between.
    The model's key cache counts every write of the slot."""
    words = cc.info_words(out_dir)
    station = int(cc.info_value(words, "station"))
    writes = [w for w in cc.key_writes(out_dir) if w.slot == crypto.pairwise_slot(station, 0)]
    if len(writes) != int(cc.info_value(words, "key_writes")):
        raise ValueError(f"{len(writes)} key writes logged")
    first_key = writes[0].cycle
    held = [m["sn"] for m in cc.peer_mpdus(out_dir)
            if m["sn"] in (2, 3, 4, 5) and not m["flags"] & cc.PEER_BAD_FCS]
    print(f"{NAME}: slot written {len(writes)} times from cycle {first_key}, SNs {held} "
          f"decrypted under the first key")
    return {sn: RXS_KEY_OLD for sn in held}


if __name__ == "__main__":
    try:
        want = statuses(sys.argv[1])
        words = cc.info_words(sys.argv[1])
        report = cc.check_rx(sys.argv[1], NAME, want, int(cc.info_value(words, "station")),
                             int(cc.info_value(words, "tid")))
        rc = report.finish()
    except (OSError, ValueError, KeyError) as exc:
        print(f"{NAME}: ERROR {exc}")
        print(f"FAIL check_{NAME}")
        rc = 1
    sys.exit(rc)
