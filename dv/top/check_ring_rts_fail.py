#!/usr/bin/env python3
"""Check AC_VO frames with RTS to two stations, one of which never sends a CTS.
Only the frames to the silent station are charged for the missing CTS, each
reaches the short limit, and the frames to the other station behind them are
sent once and complete in ring order."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model as rm  # noqa: E402
import tx_air as ta  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402


def main(out_dir):
    report = ta.Report("ring_rts_fail")
    try:
        run = rm.Run(out_dir, report)
        silent = int(ta.info_value(run.words, "silent_station"))
        silent_addr = tf.addr_hex(ta.info_value(run.words, "silent_addr"))
        cnt_retry = int(ta.info_value(run.words, "cnt_retry"))
        cnt_rts_fail = int(ta.info_value(run.words, "cnt_rts_fail"))
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    limit = max(1, min(run.limit, 15))
    to_silent = [f for f in run.frames if f.station == silent]
    to_peer = [f for f in run.frames if f.station != silent]

    # Model: the answering station's frames once each, in ring order, with SNs of their own
    # flow; the silent station's frames never on air and dropped at the short limit
    counters = {}
    expected = []
    sn_of = {}
    for f in run.frames:
        sn = counters.get(rm.flow_key(f), 0)
        counters[rm.flow_key(f)] = (sn + 1) % 4096
        sn_of[f.cookie] = sn
        if f.station != silent:
            expected.append(rm.Expected(f, sn, 1, rm.TXS_OK, f.cookie, f.descs))

    # Data frames on air: the answering station's, in ring order, each once
    data = [m for m in run.on_air if m.hdr.ftype == 2]
    peer_data = [m for m in data if run.frame_of(m) is None or run.frame_of(m).station != silent]
    names = [run.frame_of(m).index if run.frame_of(m) else None for m in peer_data]
    want = [f.index for f in to_peer]
    if names != want:
        report.error(f"data frames to the peer on air {names}, model {want}")
    rm.check_headers(run, peer_data, expected)

    # RTS frames: to one of the two stations. Each silent station's frame takes the short limit
    # in attempts, RTS frames that got no CTS and data sent in a TXOP continuation that got no
    # ACK alike
    rts = [m for m in run.on_air if m.hdr.fc0 == fr.FC_RTS]
    others = [m for m in run.on_air if m.hdr.ftype != 2 and m.hdr.fc0 != fr.FC_RTS]
    for m in others:
        report.error(f"PSDU {m.psdu}: frame control {m.hdr.fc0:02x}, neither data nor RTS")
    order = ["silent" if m.hdr.ra == silent_addr else
             "peer" if m.hdr.ra == run.peer else m.hdr.ra.hex() for m in rts]
    report.note(f"RTS frames in air order: {' '.join(order)}")
    for m, who in zip(rts, order):
        if who not in ("silent", "peer"):
            report.error(f"PSDU {m.psdu}: RTS to {who}, neither station of the ring")
    silent_data = [m for m in data if run.frame_of(m) and run.frame_of(m).station == silent]
    for m in silent_data:
        psdu = run.psdus[m.psdu]
        if not psdu.sifs_start:
            report.error(f"PSDU {m.psdu}: data to the silent station opening a TXOP without a CTS")
        else:
            report.note(f"PSDU {m.psdu}: data to the silent station as a TXOP continuation, "
                        f"without an RTS of its own")
    want_silent = limit * len(to_silent)
    attempts = order.count("silent") + len(silent_data)
    if attempts != want_silent:
        report.error(f"{order.count('silent')} RTS frames and {len(silent_data)} data PPDUs to the "
                     f"silent station, model {want_silent} attempts ({len(to_silent)} frames at "
                     f"short limit {limit})")

    # Completions in ring order: the silent station's at the limit, never sent, so retries 0
    got = [(c["cookie"], rm.STATUS_NAMES.get(c["status"], c["status"]), c["retries"], c["ring"],
            c["msdus"]) for c in run.cpls]
    model = []
    for f in run.frames:
        status = "RETRY_LIMIT" if f.station == silent else "OK"
        model.append((f.cookie, status, 0, f.ring, f.descs))
    for k in range(max(len(got), len(model))):
        g = got[k] if k < len(got) else None
        w = model[k] if k < len(model) else None
        if g != w:
            report.error(f"completion {k} (cookie, status, retries, ring, msdus) {g}, model {w}")
    # A frame never sent carries the flow SN given at its first plan
    for c in run.cpls:
        if c["cookie"] in sn_of and c["sn"] != sn_of[c["cookie"]]:
            report.error(f"completion of cookie {c['cookie']:08x}: SN {c['sn']}, model "
                         f"{sn_of[c['cookie']]}")

    # Each missing CTS is one RTS failure and one attempt of the frame of its plan
    if cnt_rts_fail != order.count("silent"):
        report.error(f"CNT_RTS_FAIL(AC_VO) {cnt_rts_fail}, model {order.count('silent')}")
    if cnt_retry != want_silent:
        report.error(f"CNT_RETRY {cnt_retry}, model {want_silent} (the attempts of the silent "
                     f"station's frames alone, so a frame waiting behind one was charged)")
    rm.check_no_overwrite(run)
    rm.check_hw_index(run)
    report.note(f"{len(run.frames)} frames, {len(to_silent)} to the silent station, "
                f"{len(run.psdus)} PSDUs, {len(rts)} RTS, {len(run.cpls)} completions")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
