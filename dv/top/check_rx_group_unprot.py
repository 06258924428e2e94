#!/usr/bin/env python3
"""Unprotected group data while a group key is installed: RXS_UNPROTECTED, counted as the specification says"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import kindscheck as kc  # noqa: E402

STATIONS = {"station1": 1, "station2": 2}


def main(out_dir):
    report = cc.Report("rx_group_unprot")
    words = cc.info_words(out_dir)
    stations = int(cc.info_value(words, "stations"))
    key_id = int(cc.info_value(words, "group_key_id"))
    writes = cc.key_writes(out_dir)
    group = kc.last_key(writes, crypto.group_slot(stations, key_id))
    if group is None:
        report.error("the test wrote no group key")
        return report.finish()
    mpdus = kc.sent(out_dir)
    cpls = cc.rx_completions(out_dir)
    buffers = cc.rx_buffers(out_dir)
    want = cm.Counters()
    counted = []
    if [c["sn"] for c in cpls] != [m["sn"] for m in mpdus]:
        report.error(f"completions for SNs {[c['sn'] for c in cpls]}, model {[m['sn'] for m in mpdus]} "
                     f"(arrival order)")
    for cpl, m in zip(cpls, mpdus):
        station = STATIONS[m["label"]]
        if m["pn"] is None:
            status = cc.RXS_UNPROTECTED
        else:
            m["key_id"] = key_id
            status = kc.rx_status(m, group, group, counted)
        report.note(f"SN {m['sn']} from station {station}, {'PN ' + str(m['pn']) if m['pn'] else 'unprotected'}: "
                     f"model status {status}, completion status {cpl['status']}")
        kc.compare_completion(report, cpl, m, status, station, 0, 0, buffers, m["pn"] is not None)
        if status == cc.RXS_OK:
            want.station(station, "RX_MPDUS")
            want.station(station, "RX_OCTETS", len(m["plain"]))
    want.add("CNT_MIC_FAIL", len(counted))
    names = {"CNT_MIC_FAIL", "CNT_REPLAY"}
    for station in STATIONS.values():
        names |= {cm.station_key(station, "RX_MPDUS"), cm.station_key(station, "RX_OCTETS")}
    kc.compare_counters(report, out_dir, want.values, names)
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
