#!/usr/bin/env python3
"""Check the drop, TXOP, timeout and per-station counters of the cnt_drops and
cnt_lifetime tests"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import tbfiles as tf  # noqa: E402

# The retry-limit batch goes to a silent peer, which answers again before the
# batch after it
OUTCOMES = {"life": "drop", "limit": "drop", "after": "ok"}

# Completion status of each batch, and the session ring its cookies name
STATUSES = {"life": 2, "limit": 1, "after": 0}
RINGS = {"life": 5, "limit": 4, "after": 4}
FIRST_SLOT = {"life": 0, "limit": 0, "after": 4}


def check_statuses(out_dir, batches_by_label):
    """Every cookie completes once with the status of its batch."""
    errors = []
    _, data = tf.region(out_dir, "tx_cpl.txt")
    seen = {}
    for entry in tf.entries(data):
        if tf.field(entry, 63, 63):
            seen[tf.field(entry, 31, 0)] = tf.field(entry, 47, 44)
    for label, count in batches_by_label.items():
        for i in range(count):
            cookie = 0xD00000 + (RINGS[label] << 8) + FIRST_SLOT[label] + i
            if cookie not in seen:
                errors.append(f"no completion for {label} MSDU {i} (cookie {cookie:x})")
            elif seen[cookie] != STATUSES[label]:
                errors.append(f"{label} MSDU {i}: status {seen[cookie]}, want {STATUSES[label]}")
    return errors


def main(out_dir):
    batches = cm.read_batches(out_dir, OUTCOMES)
    print("check: predicting the counters from the batches and the PSDUs on air")
    want = cm.predict_tx_air(out_dir, cm.Counters(), 1, batches).values
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    errors = cm.compare(got, want)
    labels = {}
    with open(os.path.join(out_dir, "tx_batches.txt")) as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == "BATCH":
                labels[parts[1]] = len(parts) - 4
    errors += check_statuses(out_dir, labels)
    for key in sorted(want):
        print(f"check: {key} model {want[key]} read {got.get(key)}")
    for e in errors:
        print(f"check: ERROR {e}")
    name = os.path.basename(os.path.normpath(out_dir)).split("_", 2)[-1]
    print(f"{'PASS' if not errors else 'FAIL'} check_{name} ({len(got)} counters compared)")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
