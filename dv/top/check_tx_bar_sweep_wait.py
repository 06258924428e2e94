#!/usr/bin/env python3
"""Check retries and CNT_RETRY when block acks come later than BAR_TIMEOUT after the last MPDU"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402


def main(out_dir):
    report = ta.Report("tx_bar_sweep_wait")
    try:
        words = ta.info_words(out_dir)
        tid = int(ta.info_value(words, "tid"))
        ssn = int(ta.info_value(words, "ssn"))
        win = int(ta.info_value(words, "win"))
        limit = int(ta.info_value(words, "retry_limit"))
        cnt_retry = int(ta.info_value(words, "cnt_retry"))
        queued = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
        answers, acks = ta.peer_answers(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    # Replay every data PSDU of the session and its answer through the originator model
    model = baseq.Originator(ssn=ssn, win_size=win, retry_limit=limit - 1)
    bodies = {}
    for cookie, m in sorted(queued.items(), key=lambda item: item[1]["index"]):
        bodies[model.add(cookie)] = m["body"]
    by_psdu = {}
    for f in frames:
        if f.hdr.fc0 == fr.FC_BAR and f.hdr.tid == tid:
            report.error(f"PSDU {f.psdu}: BlockAckReq with SSN {f.hdr.sn}, but every exchange was "
                         f"answered and no MPDU dropped")
        elif f.hdr.fc0 == fr.FC_QOS_DATA and f.hdr.tid == tid:
            if bodies.get(f.hdr.sn) != f.body:
                report.error(f"PSDU {f.psdu}: SN {f.hdr.sn} is not a queued MSDU")
                continue
            by_psdu.setdefault(f.psdu, []).append(f.hdr.sn)
    charged = 0
    for index in sorted(by_psdu):
        sns = by_psdu[index]
        waiting = [sn for sn in sns if sn in model.entries
                   and model.entries[sn].state in ("queued", "failed")]
        if waiting != sns:
            report.error(f"PSDU {index}: SNs {sns}, of which only {waiting} wait to be sent")
        model.sent(waiting)
        done = len(model.completions)
        if index in answers:
            model.merge(*answers[index])
        elif index in acks and len(waiting) == 1:
            model.merge(waiting[0], 1)
        else:
            model.timeout()
        acked = {c.sn for c in model.completions[done:] if c.status == ta.TXS_OK}
        charged += sum(1 for sn in waiting if sn not in acked)
    want = model.take_completions()

    # Completions and CNT_RETRY against the model
    by_cookie = {}
    for c in cpls:
        by_cookie.setdefault(c["cookie"], []).append(c)
    for w in want:
        entries = by_cookie.pop(w.cookie, [])
        if len(entries) != 1:
            report.error(f"SN {w.sn}: {len(entries)} completions, model 1")
            continue
        c = entries[0]
        if (c["status"], c["sn"], c["retries"]) != (w.status, w.sn, w.retries):
            report.error(f"SN {w.sn}: status {c['status']} retries {c['retries']}, model status "
                         f"{w.status} retries {w.retries}")
    for cookie, entries in by_cookie.items():
        report.error(f"{len(entries)} completions of cookie {cookie:08x}, model none")
    left = sorted(model.entries)
    if left:
        report.error(f"SNs {left} never completed in the model's replay of the air")
    if cnt_retry != charged:
        report.error(f"CNT_RETRY {cnt_retry}, model {charged}")
    report.note(f"{len(by_psdu)} data PSDUs, {len(want)} completions, CNT_RETRY {cnt_retry}, "
                f"model {charged}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
