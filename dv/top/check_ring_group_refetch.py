#!/usr/bin/env python3
"""Check group frames on AC_VO behind frames whose first ACK is lost, each
followed by a frame whose descriptor answers SLVERR from a moment near the
group frame on. Every group frame goes on air whole once and completes
TXS_GROUP_SENT once, the failed frames complete TXS_FETCH_ERROR without going
on air, and completions follow ring order."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model as rm  # noqa: E402
import tx_air as ta  # noqa: E402


def list_after(words, key, end):
    start = words.index(key) + 1
    return [int(w) for w in words[start:words.index(end, start)]]


def main(out_dir):
    report = ta.Report("ring_group_refetch")
    try:
        run = rm.Run(out_dir, report)
        planted = {}
        k = 0
        while "refetch_error" in run.words[k:]:
            k = run.words.index("refetch_error", k)
            frame, slot, cycle = (int(w) for w in run.words[k + 1:k + 4])
            planted[frame] = (slot, cycle)
            k += 1
        error_reads = list_after(run.words, "error_reads", "error_reads_end")
        lost = {e[1] for e in ta.events(out_dir, "LOST") if len(e) > 1}
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    failed = sorted(planted)
    if len(failed) != 2 or len(error_reads) != 2:
        report.error(f"two refetch errors planted, log names frames {failed} and reads "
                     f"{error_reads}")
        return report.finish()

    # The case needs a read of each failed descriptor after its error was planted
    for frame, reads in zip(failed, error_reads):
        report.note(f"frame {frame}: error planted at cycle {planted[frame][1]}, {reads} reads "
                    f"answered SLVERR")
        if reads == 0:
            report.error(f"the descriptor of frame {frame} was never read again after its error "
                         f"was planted, so the run does not reach its case")

    # Where the failed reads fell: the case is a failed read while a group PPDU is on air
    k = 0
    while "error_read" in run.words[k:]:
        k = run.words.index("error_read", k)
        frame, cycle = int(run.words[k + 1]), int(run.words[k + 2])
        inside = [p.index for p in run.psdus if p.request_cycle <= cycle <= p.end_cycle]
        report.note(f"failed read of frame {frame} at cycle {cycle}, "
                    f"{'during PSDU ' + str(inside[0]) if inside else 'between PSDUs'}")
        k += 1

    # Whole frames on air; the failed frames never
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

    # Model: the other frames in ring order, a lost ACK sent again before any later frame,
    # each group frame once
    limit = max(1, min(run.limit, 15))
    want, expected = rm.model_carried([f for f in run.frames if f.index not in planted],
                                      carried, lost, limit)
    names = [run.frame_of(m).index for m in data]
    if names != want:
        report.error(f"frames on air {names}, model {want}")
    for frame in failed:
        if frame in names:
            report.error(f"frame {frame}, whose descriptor read failed, went on air whole")
    for f in run.frames:
        if not f.solicits and names.count(f.index) > 1:
            report.error(f"group frame {f.index} went on air whole {names.count(f.index)} times")
    rm.check_headers(run, data, expected)
    late = ta.late_psdus(out_dir, report)
    if late:
        report.note(f"PSDUs with zero-length delimiters: {late}")
    report.note(f"responses lost for PSDUs {sorted(lost)}")

    # Completions in ring order. A failed frame completes TXS_FETCH_ERROR, never sent, so
    # retries 0; its cookie and MSDU count are either its own or those of a lone failed
    # descriptor (cookie 0, one MSDU)
    by_cookie = {e.frame.cookie: e for e in expected}
    got = run.cpls
    if len(got) != len(run.frames):
        report.error(f"{len(got)} completions, model {len(run.frames)}")
    for k, f in enumerate(run.frames):
        if k >= len(got):
            break
        c = got[k]
        status = rm.STATUS_NAMES.get(c["status"], c["status"])
        if f.index in planted:
            if (c["status"], c["retries"], c["ring"]) != (rm.TXS_FETCH_ERROR, 0, f.ring):
                report.error(f"completion {k} (frame {f.index}): status {status}, retries "
                             f"{c['retries']}, ring {c['ring']}, model FETCH_ERROR, 0, {f.ring}")
            if (c["cookie"], c["msdus"]) not in ((f.cookie, f.descs), (0, 1)):
                report.error(f"completion {k} (frame {f.index}): cookie {c['cookie']:08x} msdus "
                             f"{c['msdus']}, model {f.cookie:08x} and {f.descs}, or 0 and 1")
            report.note(f"completion {k} (frame {f.index}): FETCH_ERROR with cookie "
                        f"{c['cookie']:08x}")
            continue
        e = by_cookie[f.cookie]
        g = (c["cookie"], status, c["retries"], c["ring"], c["msdus"], c["sn"])
        w = (e.cookie, rm.STATUS_NAMES[e.status], max(0, min(e.sends - 1, 15)), f.ring, e.msdus,
             e.sn)
        if g != w:
            report.error(f"completion {k} (cookie, status, retries, ring, msdus, sn) {g}, "
                         f"model {w}")
    sent_group = [c for c in got if c["status"] == rm.TXS_GROUP_SENT]
    groups = [f for f in run.frames if not f.solicits]
    if len(sent_group) != len(groups):
        report.error(f"{len(sent_group)} TXS_GROUP_SENT completions, model {len(groups)}")

    rm.check_txops(run, packing=False)
    rm.check_no_overwrite(run)
    rm.check_hw_index(run)
    report.note(f"{len(run.frames)} frames, {len(run.psdus)} PSDUs, {len(got)} completions")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
