#!/usr/bin/env python3
"""Check that no BlockAckReq of an earlier session setup goes out after the session is written again"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402


def main(out_dir):
    report = ta.Report("tx_session_reset_bar")
    try:
        words = ta.info_words(out_dir)
        tid = int(ta.info_value(words, "tid"))
        ssn = int(ta.info_value(words, "ssn"))
        win = int(ta.info_value(words, "win"))
        limit = int(ta.info_value(words, "retry_limit"))
        new_ssn = int(ta.info_value(words, "new_ssn"))
        write_cycle = int(ta.info_value(words, "write_cycle"))
        queued = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    # Replay the first setup: one A-MPDU without an answer drops the window at the limit
    model = baseq.Originator(ssn=ssn, win_size=win, retry_limit=limit - 1)
    cookies = {}
    for cookie, m in sorted(queued.items(), key=lambda item: item[1]["index"]):
        cookies[model.add(cookie)] = cookie
    first = [f for f in frames if f.hdr.fc0 == fr.FC_QOS_DATA and f.request < write_cycle]
    sns = sorted({f.hdr.sn for f in first})
    if sns != sorted(cookies):
        report.error(f"SNs {sns} on air before the write, model {sorted(cookies)}")
    model.sent(sorted(cookies))
    model.timeout()
    want = {c.cookie: c for c in model.take_completions()}
    for c in cpls:
        w = want.pop(c["cookie"], None)
        if w is None:
            report.error(f"completion of cookie {c['cookie']:08x} SN {c['sn']}, model none")
        elif (c["status"], c["sn"], c["retries"]) != (w.status, w.sn, w.retries):
            report.error(f"SN {c['sn']}: status {c['status']} retries {c['retries']}, model "
                         f"status {w.status} SN {w.sn} retries {w.retries}")
    for cookie, w in want.items():
        report.error(f"SN {w.sn}: no completion, model status {w.status}")
    bar_ssn = model.bar_ssn()
    report.note(f"first setup: SNs {sns} sent once, BlockAckReq due with SSN {bar_ssn}")

    # After the write no BlockAckReq of the session may carry an SSN outside the new window
    late = []
    for f in frames:
        if f.hdr.fc0 != fr.FC_BAR or f.hdr.tid != tid:
            continue
        if f.request < write_cycle:
            report.error(f"PSDU {f.psdu}: BlockAckReq sent at cycle {f.request} while the medium "
                         f"was held, before the write")
        elif baseq.dist(f.hdr.sn, new_ssn) >= win:
            late.append(f)
            report.error(f"PSDU {f.psdu}: BlockAckReq with SSN {f.hdr.sn} of the earlier setup "
                         f"sent at cycle {f.request}, after the write at {write_cycle} that set "
                         f"SSN {new_ssn}")
    if not late:
        report.note("no BlockAckReq of the earlier setup after the write")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
