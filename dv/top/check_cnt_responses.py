#!/usr/bin/env python3
"""Check the response, receive and no-buffer counters of the cnt_responses test"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

RESPONSE_KINDS = {fr.FC_CTS: "CNT_CTS_SENT", fr.FC_ACK: "CNT_ACK_SENT", fr.FC_BA: "CNT_BA_SENT"}


def main(out_dir):
    _, want, got = cm.replay_responses(out_dir)
    errors = cm.compare(got, want)

    # The responses on air must match the counts too
    seen = {}
    for psdu in tf.tx_psdus(out_dir):
        if psdu.sifs_start and psdu.data and psdu.data[0] in RESPONSE_KINDS:
            key = RESPONSE_KINDS[psdu.data[0]]
            seen[key] = seen.get(key, 0) + 1
    for key in RESPONSE_KINDS.values():
        if seen.get(key, 0) != want.get(key, 0):
            errors.append(f"{key}: {seen.get(key, 0)} on air, model {want.get(key, 0)}")
    for key in sorted(want):
        print(f"check: {key} model {want[key]} read {got.get(key)}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_cnt_responses ({len(got)} counters compared)")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
