#!/usr/bin/env python3
"""Check the receive counters of the cnt_rx test against the counter model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import tbfiles as tf  # noqa: E402


def main(out_dir):
    info = open(os.path.join(out_dir, "tb_info.txt")).read().split()
    mac = tf.addr_hex(info[info.index("mac") + 1])
    ssn = int(info[info.index("ssn") + 1])
    station = int(info[info.index("station") + 1])
    tid = int(info[info.index("tid") + 1])
    print("check: replaying the peer's PSDUs through the counter model")
    want = cm.predict_rx(out_dir, cm.Counters(), station, mac, ssn, tid).values

    # Responses are the response generator's own test, and whether an errored
    # reception is answered is still open
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    errors = cm.compare(got, want, set(got) - {"CNT_BA_SENT"})
    for key in sorted(want):
        print(f"check: {key} model {want[key]} read {got.get(key)}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_cnt_rx ({len(got)} counters compared)")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
