#!/usr/bin/env python3
"""Receive session entry set up for another station while MPDUs of the first are held: every
completion carries the station and TID of its MPDU"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import baseq as bq  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import frames as fr  # noqa: E402
from model import kindscheck as kc  # noqa: E402
from model import tbfiles as tf  # noqa: E402


def read_log(out_dir):
    """MPDU, PPDU and SETUP records in order."""
    out = []
    with open(os.path.join(out_dir, "setup_sent.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "MPDU":
                out.append(("MPDU", {"ta": tf.addr_hex(parts[1]), "tid": int(parts[2]),
                                     "sn": int(parts[3]), "lost": parts[4] == "1",
                                     "plain": bytes.fromhex(parts[5]), "label": "station"}))
            elif parts[0] == "PPDU":
                out.append(("PPDU", int(parts[1])))
            elif parts[0] == "SETUP":
                out.append(("SETUP", [int(p) for p in parts[1:6]]))
    return out


def main(out_dir):
    report = cc.Report("rx_setup_other_sta")
    words = cc.info_words(out_dir)
    mac = tf.addr_hex(cc.info_value(words, "mac"))
    stations = {tf.addr_hex(cc.info_value(words, "peer")): 1,
                tf.addr_hex(cc.info_value(words, "station2")): 2}
    sent = tf.tx_psdus(out_dir)
    cpls = cc.rx_completions(out_dir)
    buffers = cc.rx_buffers(out_dir)

    # Replay each setup through its own recipient model
    recipient = None
    setup = 0
    entry = None
    pending = []
    owner = {}
    early = set()
    for kind, value in read_log(out_dir):
        if kind == "SETUP":
            _, station, tid, ssn, valid = value
            if recipient is not None:
                early |= {sn for sn in owner if owner[sn][2] == setup}
            setup += 1
            entry = (station, tid) if valid else None
            recipient = bq.Recipient(ssn=ssn) if valid else None
        elif kind == "MPDU":
            pending.append(value)
        else:
            rxend = value
            for m in pending:
                station = stations[m["ta"]]
                if m["lost"]:
                    continue
                owner[m["sn"]] = (station, m["tid"], setup, m)
                if recipient is not None and entry == (station, m["tid"]):
                    if recipient.commit(m["sn"]) == bq.STORE:
                        recipient.drain_result(m["sn"])
            answers = [p for p in sent if p.sifs_start and rxend < p.preamble_cycle <= rxend + at_sifs()]
            if recipient is not None and pending:
                ssn, bitmap = recipient.bitmap()
                ta = pending[0]["ta"]
                want = fr.block_ack(ta, mac, pending[0]["tid"], ssn, bitmap)
                if not answers or answers[0].data != want:
                    got = answers[0].data.hex() if answers else "none"
                    report.error(f"response after {rxend}: {got}, model block ack to {ta.hex()} SSN {ssn} "
                                 f"bitmap {bitmap:016x}")
            pending = []
    released_last = [r.sn for r in recipient.take_released() if r.status == bq.RXS_OK]

    # Every completion carries its own MPDU's station and TID, and every good MPDU comes back once
    seen = {}
    for index, cpl in enumerate(cpls):
        if cpl["sn"] not in owner:
            report.error(f"completion {index}: SN {cpl['sn']} was never stored")
            continue
        station, tid, cpl_setup, m = owner[cpl["sn"]]
        seen[cpl["sn"]] = seen.get(cpl["sn"], 0) + 1
        held_early = cpl["sn"] in early
        allowed = (bq.RXS_OK, bq.RXS_FLUSHED) if held_early else (bq.RXS_OK,)
        status = cpl["status"] if cpl["status"] in allowed else bq.RXS_OK
        report.note(f"completion {index}: SN {cpl['sn']} station {cpl['station']} TID {cpl['tid']} "
                    f"status {cpl['status']}, MPDU of station {station} TID {tid}")
        kc.compare_completion(report, cpl, m, status, station, tid, 1, buffers, False)
    for sn in owner:
        if seen.get(sn, 0) != 1:
            report.error(f"SN {sn} completed {seen.get(sn, 0)} times, model once")

    # Completions of the earlier setups with a drain result come in SN order before the new setup's
    first_new = next((i for i, c in enumerate(cpls) if c["sn"] not in early), len(cpls))
    late_old = [c["sn"] for c in cpls[first_new:] if c["sn"] in early and c["status"] == bq.RXS_OK]
    if late_old:
        report.error(f"SNs {late_old} of the earlier setup completed RXS_OK after the new setup's MPDUs")
    old_ok = [c["sn"] for c in cpls if c["sn"] in early and c["status"] == bq.RXS_OK]
    if old_ok != sorted(old_ok):
        report.error(f"earlier setup completions out of SN order: {old_ok}")
    new_order = [c["sn"] for c in cpls if c["sn"] not in early]
    if new_order != released_last:
        report.error(f"new setup completions {new_order}, model release order {released_last}")
    return report.finish()


def at_sifs():
    return 16 * 320 + 64


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
