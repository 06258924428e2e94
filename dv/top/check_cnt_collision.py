#!/usr/bin/env python3
"""Check the internal collision and TXOP counters of the cnt_collision test"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402

OUTCOMES = {"be": "ok", "vi": "ok"}


def main(out_dir):
    batches = cm.read_batches(out_dir, OUTCOMES)
    print("check: predicting the counters from the batches and the PSDUs on air")
    model = cm.predict_tx_air(out_dir, cm.Counters(), 1, batches)

    # Both categories end AIFS with a zero backoff in the same slot once. AC_VI
    # wins, and AC_BE then has no rival left.
    model.add(cm.ac_key("COLLISION", 1))
    want = model.values
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    errors = cm.compare(got, want)
    for key in sorted(want):
        print(f"check: {key} model {want[key]} read {got.get(key)}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_cnt_collision ({len(got)} counters compared)")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
