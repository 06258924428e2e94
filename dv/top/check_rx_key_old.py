#!/usr/bin/env python3
"""Check the statuses, buffers and counters of the rx_key_old test"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import cryptocheck as cc  # noqa: E402

STATION = 1
RXS_KEY_OLD = 6

# SN 1 is lost in the first A-MPDU and sent again after the key write, so SNs 2
# to 5 were decrypted under the old key and reach their replay check after it
STATUSES = {0: cc.RXS_OK, 1: cc.RXS_OK, 2: RXS_KEY_OLD, 3: RXS_KEY_OLD, 4: RXS_KEY_OLD,
            5: RXS_KEY_OLD}


def main(out_dir):
    errors = []
    sent = {}
    for mpdu in cc.peer_mpdus(out_dir):
        sent[mpdu["sn"]] = mpdu
    cpls = cc.rx_completions(out_dir)
    buffers = cc.rx_buffers(out_dir)
    counters = cm.Counters()
    counters.add("CNT_BA_SENT")
    counters.add("CNT_ACK_SENT")
    counters.add("CNT_BAD_FCS")
    if len(cpls) != len(STATUSES):
        errors.append(f"{len(cpls)} completions, want {len(STATUSES)}")
    for index, cpl in enumerate(cpls[:len(STATUSES)]):
        print(f"check: completion {index}: SN {cpl['sn']} status {cpl['status']}")
        if cpl["sn"] != index:
            errors.append(f"completion {index}: SN {cpl['sn']}, want {index}")
            continue
        if cpl["status"] != STATUSES[index]:
            errors.append(f"SN {index}: status {cpl['status']}, want {STATUSES[index]}")
            continue
        if cpl["status"] != cc.RXS_OK:
            continue
        frame, length = cc.delivered_form(sent[index])
        counters.station(STATION, "RX_MPDUS")
        counters.station(STATION, "RX_OCTETS", length)
        if cpl["length"] != length:
            errors.append(f"SN {index}: length {cpl['length']}, want {length}")
        if buffers.get(cpl["buf"], b"")[:len(frame)] != frame:
            errors.append(f"SN {index}: buffer does not hold the header and plaintext")
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    errors += cm.compare(got, counters.values)
    for key in sorted(counters.values):
        print(f"check: {key} model {counters.values[key]} read {got.get(key)}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_rx_key_old ({len(cpls)} completions)")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
