#!/usr/bin/env python3
"""Protected MPDUs too short for their security header and MIC, and MIC failures, against CNT_MIC_FAIL"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import kindscheck as kc  # noqa: E402

STATION = 1
TID = 6


def main(out_dir):
    report = cc.Report("cnt_mic_short")
    writes = cc.key_writes(out_dir)
    slots = {key_id: kc.last_key(writes, crypto.pairwise_slot(STATION, key_id)) for key_id in (0, 1)}
    if slots[0] is None or slots[1] is None:
        report.error("the test did not write both pairwise keys")
        return report.finish()
    mpdus = kc.sent(out_dir)
    cpls = cc.rx_completions(out_dir)
    buffers = cc.rx_buffers(out_dir)
    want = cm.Counters()
    counted = []
    if [c["sn"] for c in cpls] != [m["sn"] for m in mpdus]:
        report.error(f"completions for SNs {[c['sn'] for c in cpls]}, model {[m['sn'] for m in mpdus]}")
    for cpl, m in zip(cpls, mpdus):
        # Every frame is sealed with the CCMP-128 key; the one labelled gcmp_short names key ID 1
        m["key_id"] = 1 if m["label"] == "gcmp_short" else 0
        m["corrupt"] = m["label"] == "bad_mic"
        status = kc.rx_status(m, slots[0], slots[m["key_id"]], counted)
        report.note(f"SN {m['sn']} ({m['label']}, body {len(m['plain']) - 26} octets): model status "
                    f"{status}, completion status {cpl['status']}")
        kc.compare_completion(report, cpl, m, status, STATION, TID, 1, buffers, True)
        if status == cc.RXS_OK:
            want.station(STATION, "RX_MPDUS")
            want.station(STATION, "RX_OCTETS", len(m["plain"]))
    report.note(f"MIC failures the engine finds, by the model: SNs {counted}")
    want.add("CNT_MIC_FAIL", len(counted))
    kc.compare_counters(report, out_dir, want.values,
                        {"CNT_MIC_FAIL", "CNT_REPLAY", cm.station_key(STATION, "RX_MPDUS"),
                         cm.station_key(STATION, "RX_OCTETS")})
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
