#!/usr/bin/env python3
"""MPDUs cut by receive end right after their delimiter: CNT_NO_BUFFER, CNT_PHY_ERR and the rest
against the counter model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import tbfiles as tf  # noqa: E402


def main(out_dir):
    setup, want, got = cm.replay_responses(out_dir)
    station = setup["station"]
    ssn = setup["ssn"]
    errors = cm.compare(got, want)
    for key in sorted(set(want) | {"CNT_NO_BUFFER", "CNT_PHY_ERR"}):
        print(f"check: {key} model {want.get(key, 0)} read {got.get(key)}")

    # Completions: the MPDUs that found a buffer, in SN order
    _, ring = tf.region(out_dir, "rx_cpl.txt")
    sns = [tf.field(e, 63, 52) for e in tf.entries(ring) if tf.field(e, 39, 39)]
    delivered = want.get(cm.station_key(station, "RX_MPDUS"), 0)
    if sns != list(range(ssn, ssn + delivered)):
        errors.append(f"completions for SNs {sns}, model {list(range(ssn, ssn + delivered))}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_cnt_rx_cut")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
