#!/usr/bin/env python3
"""Check the octet, RTS failure and response timeout counters of the cnt_pending test"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402


def main(out_dir):
    lengths = []
    tid = 0
    with open(os.path.join(out_dir, "tx_batches.txt")) as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == "BATCH":
                tid = int(parts[3])
                lengths += [int(p) for p in parts[4:]]
    ac = cm.tid_ac(tid)
    model = cm.Counters()
    for length in lengths:
        model.station(1, "TX_MPDUS")
        model.station(1, "TX_OCTETS", cm.QOS_HEADER_LEN + length + cm.FCS_LEN)

    # One CTS lost after the RTS of batch a, one block ack lost in batch b
    model.add(cm.ac_key("RTS_FAIL", ac))
    model.add(cm.ac_key("RESP_TIMEOUT", ac))
    model.station(1, "BA_MISSED", 2)
    want = model.values
    names = set(want) | {cm.ac_key(kind, a) for kind in ("COLLISION", "RTS_FAIL", "RESP_TIMEOUT", "FOREIGN")
                         for a in range(4)} | {"CNT_REPLAY", "CNT_MIC_FAIL"}
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    errors = cm.compare(got, want, names)
    for key in sorted(names):
        print(f"check: {key} model {want.get(key, 0)} read {got.get(key)}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_cnt_pending ({len(names)} counters compared)")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
