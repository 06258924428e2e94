#!/usr/bin/env python3
"""Check the foreign, no-buffer and per-station counters of the cnt_station test"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import tbfiles as tf  # noqa: E402


def main(out_dir):
    info = open(os.path.join(out_dir, "tb_info.txt")).read().split()
    mac = tf.addr_hex(info[info.index("mac") + 1])
    station = int(info[info.index("station") + 1])
    tid = int(info[info.index("tid") + 1])
    batches = cm.read_batches(out_dir, {"a": "ok"})
    print("check: predicting batch a from the air and the single MPDUs with the counter model")

    # The foreign block ack is no response, so the exchange counts as unanswered
    model = cm.predict_tx_air(out_dir, cm.Counters(), station, batches)
    model.add(cm.ac_key("FOREIGN", cm.tid_ac(tid)))
    model = cm.predict_rx_single(out_dir, model, station, mac)
    want = model.values
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    errors = cm.compare(got, want)
    for key in sorted(want):
        print(f"check: {key} model {want[key]} read {got.get(key)}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_cnt_station ({len(got)} counters compared)")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
