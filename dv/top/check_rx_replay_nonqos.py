#!/usr/bin/env python3
"""Check the replay statuses, buffers and counters of the rx_replay_nonqos test"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import tbfiles as tf  # noqa: E402

STATION = 1
NO_QOS = 16
NO_QOS_COUNTER = 15
PROTECTED = 0x40


def sent_frames(out_dir):
    out = []
    with open(os.path.join(out_dir, "count_sent.txt")) as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == "MPDU":
                out.append((int(parts[1]), int(parts[2]), int(parts[3]), bytes.fromhex(parts[4])))
    if not out:
        raise ValueError("the test logged no frames")
    return out


def main(out_dir):
    errors = []
    frames = sent_frames(out_dir)
    counters = cm.Counters()
    replay = {}
    want_status = []

    # One replay counter per TID of the pairwise slot, TID 15 for data without QoS
    print(f"check: {len(frames)} protected single MPDUs through the replay model")
    for tid, sn, pn, plain in frames:
        key = NO_QOS_COUNTER if tid == NO_QOS else tid
        counters.add("CNT_ACK_SENT")
        if pn > replay.get(key, 0):
            replay[key] = pn
            want_status.append(cc.RXS_OK)
            counters.station(STATION, "RX_MPDUS")
            counters.station(STATION, "RX_OCTETS", len(plain))
        else:
            want_status.append(cc.RXS_REPLAY)
            counters.add("CNT_REPLAY")

    # Completions come in arrival order, because no frame belongs to a session
    _, data = tf.region(out_dir, "rx_cpl.txt")
    cpls = tf.entries(data)
    buffers = cc.rx_buffers(out_dir)
    for i, (tid, sn, pn, plain) in enumerate(frames):
        cpl = cpls[i]
        status = tf.field(cpl, 35, 32)
        got_sn = tf.field(cpl, 63, 52)
        print(f"check: frame {i} TID {tid} SN {sn} PN {pn}: status {status}, want {want_status[i]}")
        if not tf.field(cpl, 39, 39):
            errors.append(f"frame {i}: no completion")
            continue
        if got_sn != sn:
            errors.append(f"frame {i}: completion SN {got_sn}, want {sn}")
        if status != want_status[i]:
            errors.append(f"frame {i}: status {status}, want {want_status[i]}")
            continue
        if status != cc.RXS_OK:
            continue
        if tf.field(cpl, 29, 16) != len(plain):
            errors.append(f"frame {i}: length {tf.field(cpl, 29, 16)}, want {len(plain)}")
        stored = buffers.get(tf.field(cpl, 15, 0), b"")
        expected = bytes([plain[0], plain[1] | PROTECTED]) + plain[2:]
        if stored[:len(expected)] != expected:
            errors.append(f"frame {i}: buffer does not hold the header and plaintext")
    if len(cpls) > len(frames) and tf.field(cpls[len(frames)], 39, 39):
        errors.append("a completion past the frames sent")

    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    errors += cm.compare(got, counters.values)
    for key in sorted(counters.values):
        print(f"check: {key} model {counters.values[key]} read {got.get(key)}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_rx_replay_nonqos ({len(frames)} frames)")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
