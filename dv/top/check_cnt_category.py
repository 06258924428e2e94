#!/usr/bin/env python3
"""Check the per-station and category counters of the cnt_category test"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import counters as cm  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

AC_VO = 3
HEADER_LEN = {0: 26, 1: 24, 2: 24}
TXS_OK = 0
TXS_RETRY_LIMIT = 1
TXS_GROUP_SENT = 7

# Frame 6 goes to a silent peer, and the ACK of the first try of frame 5 is lost
DROPPED = {6}


def frames(out_dir):
    out = []
    with open(os.path.join(out_dir, "cnt_frames.txt")) as f:
        for line in f:
            p = line.split()
            if p and p[0] == "FRAME":
                out.append({"kind": int(p[2]), "no_ack": p[3] == "1", "group": p[4] == "1",
                            "length": HEADER_LEN[int(p[2])] + int(p[5]) + cm.FCS_LEN,
                            "station": int(p[6]), "cookie": int(p[7], 16)})
    return out


def first_mpdu(psdu):
    if psdu.rate.fmt == at.FMT_NON_HT:
        return psdu.data
    mpdus = fr.parse_psdu(psdu.data).mpdus
    return mpdus[0].data if mpdus else b""


def main(out_dir):
    errors = []
    sent = frames(out_dir)
    by_length = {f["length"]: i for i, f in enumerate(sent)}
    model = cm.Counters()

    # Walk the air: TXOP starts, and frames whose response never came
    answered = []
    for kind, _ in tf.phy_events(out_dir):
        if kind == "TXEND":
            answered.append(False)
        elif kind == "RESPONSE" and answered:
            answered[-1] = True
    failures = [0] * len(sent)
    sends = [0] * len(sent)
    for index, psdu in enumerate(tf.tx_psdus(out_dir)):
        mpdu = first_mpdu(psdu)
        if len(mpdu) not in by_length:
            errors.append(f"PSDU {index} carries an MPDU of {len(mpdu)} octets, sent by no frame")
            continue
        frame = sent[by_length[len(mpdu)]]
        sends[by_length[len(mpdu)]] += 1
        if not psdu.sifs_start:
            model.add(cm.ac_key("TXOP_WON", AC_VO))
        if frame["group"] or frame["no_ack"] or answered[index]:
            continue
        model.add(cm.ac_key("RESP_TIMEOUT", AC_VO))
        model.add("CNT_RETRY")
        failures[by_length[len(mpdu)]] += 1

    # Completions, and the station counters of the frames that solicit a response
    _, data = tf.region(out_dir, "tx_cpl.txt")
    status_of = {tf.field(e, 31, 0): tf.field(e, 47, 44) for e in tf.entries(data)
                 if tf.field(e, 63, 63)}
    for i, frame in enumerate(sent):
        want = TXS_GROUP_SENT if frame["group"] else TXS_RETRY_LIMIT if i in DROPPED else TXS_OK
        got = status_of.get(frame["cookie"])
        print(f"check: frame {i} status {got}, {sends[i]} transmissions, "
              f"{failures[i]} unanswered")
        if got is None:
            errors.append(f"frame {i}: no completion")
        elif got != want and not frame["no_ack"]:
            errors.append(f"frame {i}: status {got}, want {want}")
        if frame["group"] or frame["no_ack"]:
            continue
        model.station(frame["station"], "TX_RETRIES", min(max(sends[i] - 1, 0), 15))
        if i in DROPPED:
            model.station(frame["station"], "TX_DROPS")
            model.add("CNT_DROP")
        else:
            model.station(frame["station"], "TX_MPDUS")
            model.station(frame["station"], "TX_OCTETS", frame["length"])

    want = model.values
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    errors += cm.compare(got, want)
    for key in sorted(want):
        print(f"check: {key} model {want[key]} read {got.get(key)}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_cnt_category ({len(got)} counters compared)")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
