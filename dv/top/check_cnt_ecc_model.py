#!/usr/bin/env python3
"""Staging ECC counts, lost records and the error log against the model's count of planted errors"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

TID = 6
RXS_ECC = 4
# Four records wait per buffer and one more is held ready for the next read
LOG_PLACES = 4 + 1


def read_log(out_dir):
    counts = {}
    records = {}
    plants = []
    mpdus = None
    with open(os.path.join(out_dir, "cmodel.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "COUNTS":
                counts[parts[1]] = tuple(int(p) for p in parts[2:5])
            elif parts[0] == "RECORD":
                records.setdefault(parts[1], []).append(int(parts[2], 16))
            elif parts[0] == "PLANT":
                plants.append((parts[1], parts[2], int(parts[3])))
            elif parts[0] == "MPDUS":
                mpdus = int(parts[1])
    return counts, records, plants, mpdus


def model_phase(plants, kind, path):
    """Records a phase makes: each planted error is found once, by the scrub while the drain
    waits, or by the drain's read with the scrub stopped."""
    found = [p for p in plants if p[0] == kind and p[1] == path]
    record = (1 << 31) | (1 << 16)
    if path == "scrub":
        record |= (1 << 17) | (1 << 19)
    if kind == "double":
        record |= 1 << 18
    return len(found), record


def main(out_dir):
    report = cc.Report("cnt_ecc_model")
    counts, records, plants, mpdus = read_log(out_dir)
    for label in ("start", "scrub", "drain"):
        if label not in counts:
            report.error(f"no ECC counts read at {label}")
            return report.finish()
    if mpdus is None:
        report.error("the test logged no MPDU count")
        return report.finish()

    # Scrub phase: single-bit errors corrected in place, the log keeps five records
    singles, single_record = model_phase(plants, "single", "scrub")
    doubles, double_record = model_phase(plants, "double", "port")
    phases = (("scrub", "start", singles, 0, single_record), ("drain", "scrub", 0, doubles, double_record))
    for label, before, corrected, uncorrectable, record in phases:
        got = tuple(counts[label][k] - counts[before][k] for k in range(3))
        found = corrected + uncorrectable
        want = (corrected, uncorrectable, max(0, found - LOG_PLACES))
        report.note(f"{label}: ECC_COUNTS corrected, uncorrectable and ECC_LOST rose by {got}, model {want}")
        if got != want:
            report.error(f"{label}: counts rose by {got} (corrected, uncorrectable, lost), model {want}")
        logged = records.get(label, [])
        want_records = min(found, LOG_PLACES)
        if len(logged) != want_records:
            report.error(f"{label}: {len(logged)} log records, model {want_records}")
        for value in logged:
            if value & 0xFFFFC000 != record:
                report.error(f"{label}: record {value:08x}, model flags {record:08x}")
    if records.get("start"):
        report.error(f"log records before any error: {[hex(v) for v in records['start']]}")

    # Completions: every MPDU once in SN order, RXS_ECC for the first MPDU after each double plant
    words = cc.info_words(out_dir)
    mac = tf.addr_hex(cc.info_value(words, "mac"))
    peer = tf.addr_hex(cc.info_value(words, "peer"))
    ecc_sns = {p[2] for p in plants if p[0] == "double"}
    sent = {}
    for _, _, mpdu_list in tf.rx_psdus(out_dir):
        for _, sn, body_len, seed, _ in mpdu_list:
            sent[sn] = fr.mpdu(fr.qos_data_header(mac, peer, peer, sn, TID),
                               bytes((seed + k) & 0xFF for k in range(body_len)))
    cpls = cc.rx_completions(out_dir)
    buffers = cc.rx_buffers(out_dir)
    if [c["sn"] for c in cpls] != list(range(mpdus)):
        report.error(f"completions for SNs {[c['sn'] for c in cpls]}, model 0 to {mpdus - 1}")
    for c in cpls:
        status = RXS_ECC if c["sn"] in ecc_sns else cc.RXS_OK
        if c["status"] != status:
            report.error(f"SN {c['sn']}: status {c['status']}, model {status}")
            continue
        if status == cc.RXS_OK:
            frame = sent.get(c["sn"], b"")
            if c["length"] != len(frame) - 4 or buffers.get(c["buf"], b"")[:len(frame)] != frame:
                report.error(f"SN {c['sn']}: buffer {c['buf']} or length {c['length']} differs from the MPDU sent")

    # CNT_ECC_UNCORR counts each read of a double-bit word once
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    report.note(f"CNT_ECC_UNCORR model {doubles} read {got.get('CNT_ECC_UNCORR')}")
    if got.get("CNT_ECC_UNCORR") != doubles:
        report.error(f"CNT_ECC_UNCORR reads {got.get('CNT_ECC_UNCORR')}, model {doubles}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
