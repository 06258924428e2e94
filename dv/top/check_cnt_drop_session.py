#!/usr/bin/env python3
"""Retry-limit drops of session MPDUs that the peer loses every time: completions, CNT_DROP and
CNT_RETRY against the model's count of the failures on air"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import tbfiles as tf  # noqa: E402

STATION = 1
TXS_RETRY_LIMIT = 1


def main(out_dir):
    report = cc.Report("cnt_drop_session")
    words = cc.info_words(out_dir)
    limit = int(cc.info_value(words, "retry_limit"))
    start = words.index("drop_always") + 1
    lost = set()
    for word in words[start:]:
        if not word.isdigit():
            break
        lost.add(int(word))
    batches = cm.read_batches(out_dir, {"drop": "mixed"})
    lengths = batches[0]["lengths"]
    tid = batches[0]["tid"]

    # Failures on air: each loss the peer logged, and every MPDU of a data PSDU nobody answered
    psdus = tf.tx_psdus(out_dir)
    answered = []
    drops_on_air = {}
    for kind, fields in tf.phy_events(out_dir):
        if kind == "TXEND":
            answered.append(False)
        elif kind == "RESPONSE" and answered:
            answered[-1] = True
        elif kind == "PEER_DROP":
            sn = int(fields[1])
            drops_on_air[sn] = drops_on_air.get(sn, 0) + 1
    failures = dict(drops_on_air)
    for index, psdu in enumerate(psdus):
        kind, _, mpdus = cm.tx_air_frames(psdu)
        if kind == "data" and not answered[index]:
            for _, sn in mpdus:
                failures[sn] = failures.get(sn, 0) + 1

    # Each lost SN fails exactly the retry limit, then completes as dropped
    want = cm.Counters()
    for sn, length in enumerate(lengths):
        if sn in lost:
            if failures.get(sn, 0) != limit:
                report.error(f"SN {sn} failed {failures.get(sn, 0)} times on air, retry limit {limit}")
            want.add("CNT_DROP")
            want.station(STATION, "TX_DROPS")
        else:
            want.station(STATION, "TX_MPDUS")
            want.station(STATION, "TX_OCTETS", cm.QOS_HEADER_LEN + length + cm.FCS_LEN)
    want.add("CNT_RETRY", sum(failures.values()))
    report.note(f"failures on air by SN {dict(sorted(failures.items()))}, TID {tid}")

    cpls = cc.tx_completions(out_dir)
    got = sorted((c["sn"], c["status"]) for c in cpls)
    model = sorted((sn, TXS_RETRY_LIMIT if sn in lost else cc.TXS_OK) for sn in range(len(lengths)))
    if got != model:
        report.error(f"completions (SN, status) {got}, model {model}")
    if want.values.get("CNT_DROP", 0) == 0:
        report.error("the stimulus made no drop")
    kc_names = {"CNT_DROP", "CNT_RETRY", cm.station_key(STATION, "TX_DROPS"),
                cm.station_key(STATION, "TX_MPDUS"), cm.station_key(STATION, "TX_OCTETS")}
    got_counters = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    for key in sorted(kc_names):
        report.note(f"{key} model {want.values.get(key, 0)} read {got_counters.get(key)}")
    for e in cm.compare(got_counters, want.values, kc_names):
        report.error(e)
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
