#!/usr/bin/env python3
"""Check AC_VO and AC_VI ring frames sent while the completion ring is held
full, with lost ACKs and a no-ack frame on AC_VO. A frame whose ACK is lost is
sent again before any later frame of its ring, every frame goes on air the
model's number of times with the Retry bit only on a frame on air before, and
each ring completes in ring order once the host frees the completion ring."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model as rm  # noqa: E402
import tx_air as ta  # noqa: E402


def main(out_dir):
    report = ta.Report("ring_cpl_full_retry")
    try:
        run = rm.Run(out_dir, report)
        release = int(ta.info_value(run.words, "release_cycle"))
        vi_hw = int(ta.info_value(run.words, "vi_hw_index"))
        vi_slots = int(ta.info_value(run.words, "vi_slots"))
        lost = {e[1] for e in ta.events(out_dir, "LOST") if len(e) > 1}
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    limit = max(1, min(run.limit, 15))

    # Whole data frames on air, one per PSDU
    data = []
    for m in run.on_air:
        if m.hdr.ftype != 2:
            report.error(f"PSDU {m.psdu}: frame control {m.hdr.fc0:02x}, want data")
        elif run.frame_of(m) is None:
            report.error(f"PSDU {m.psdu}: body of {len(m.body)} octets matches no queued frame")
        else:
            data.append(m)
    carried = {}
    for m in data:
        carried.setdefault(run.frame_of(m).index, []).append(m.psdu)
    late = ta.late_psdus(out_dir, report)
    if late:
        report.note(f"PSDUs with zero-length delimiters: {late}")

    # Per ring: air order, Retry and SN, and completions in ring order
    size = 1 << run.cpl_exp
    writes = rm.completion_writes(out_dir)
    full_from = writes[size - 1][0] if len(writes) >= size else None
    expected_all = []
    for ring in sorted({f.ring for f in run.frames}):
        frames = [f for f in run.frames if f.ring == ring]
        want_air, expected = rm.model_carried(frames, carried, lost, limit)
        expected_all += expected
        got_air = [run.frame_of(m).index for m in data if run.frame_of(m).ring == ring]
        if got_air != want_air:
            report.error(f"ring {ring}: frames on air {got_air}, model {want_air}")
        got = [(c["cookie"], rm.STATUS_NAMES.get(c["status"], c["status"]), c["retries"],
                c["msdus"], c["sn"]) for c in run.cpls if c["ring"] == ring]
        want = [(e.cookie, rm.STATUS_NAMES[e.status], max(0, min(e.sends - 1, 15)), e.msdus, e.sn)
                for e in expected]
        for k in range(max(len(got), len(want))):
            g = got[k] if k < len(got) else None
            w = want[k] if k < len(want) else None
            if g != w:
                report.error(f"ring {ring} completion {k} (cookie, status, retries, msdus, sn) "
                             f"{g}, model {w}")
    rm.check_headers(run, data, expected_all)

    # The case needs a lost ACK while the completion ring is full
    during = []
    for p in sorted(lost):
        if full_from is not None and p < len(run.psdus) and \
                full_from <= run.psdus[p].end_cycle < release:
            during.append(p)
    report.note(f"completion ring full from cycle {full_from} to {release}, responses lost for "
                f"PSDUs {sorted(lost)}, of which {during} while it was full")
    if not during:
        report.error("no ACK was lost while the completion ring was full, so the run does not "
                     "reach its case")

    rm.check_txops(run, packing=False)
    rm.check_no_overwrite(run)
    rm.check_hw_index(run)
    if vi_hw != vi_slots % 65536:
        report.error(f"AC_VI consumer index {vi_hw} after every completion, want {vi_slots}")
    report.note(f"{len(run.frames)} frames, {len(run.psdus)} PSDUs, {len(run.cpls)} completions")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
