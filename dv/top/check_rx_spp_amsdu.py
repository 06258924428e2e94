#!/usr/bin/env python3
"""SPP A-MSDUs received under a key slot with spp_amsdu set, one sealed without SPP"""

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
    report = cc.Report("rx_spp_amsdu")
    writes = cc.key_writes(out_dir)
    slot = kc.last_key(writes, crypto.pairwise_slot(STATION, 0))
    if slot is None or not slot.spp:
        report.error("the test wrote no pairwise key with SPP set")
        return report.finish()
    mpdus = kc.sent(out_dir)
    cpls = cc.rx_completions(out_dir)
    buffers = cc.rx_buffers(out_dir)
    counted = []
    want = cm.Counters()
    if [c["sn"] for c in cpls] != [m["sn"] for m in mpdus]:
        report.error(f"completions for SNs {[c['sn'] for c in cpls]}, model {[m['sn'] for m in mpdus]}")
    for cpl, mpdu in zip(cpls, mpdus):
        status = kc.rx_status(mpdu, slot, slot, counted)
        report.note(f"SN {mpdu['sn']}: sealed with SPP {int(mpdu['spp'])}, model status {status}, "
                    f"completion status {cpl['status']}")
        kc.compare_completion(report, cpl, mpdu, status, STATION, TID, 1, buffers, True)
        if status == cc.RXS_OK:
            want.station(STATION, "RX_MPDUS")
            want.station(STATION, "RX_OCTETS", len(mpdu["plain"]))
    if not any(m["spp"] and mpdu_amsdu(m) for m in mpdus):
        report.error("no SPP A-MSDU was sent")
    want.add("CNT_MIC_FAIL", len(counted))
    kc.compare_counters(report, out_dir, want.values,
                        {"CNT_MIC_FAIL", "CNT_REPLAY", cm.station_key(STATION, "RX_MPDUS"),
                         cm.station_key(STATION, "RX_OCTETS")})
    return report.finish()


def mpdu_amsdu(mpdu):
    return bool(mpdu["plain"][24] & 0x80)


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
