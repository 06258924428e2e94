#!/usr/bin/env python3
"""Check that the timeout of an earlier setup's BlockAckReq charges no MPDU of the new setup"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402


def main(out_dir):
    report = ta.Report("tx_session_reset_timeout")
    try:
        words = ta.info_words(out_dir)
        tid = int(ta.info_value(words, "tid"))
        ssn = int(ta.info_value(words, "ssn"))
        win = int(ta.info_value(words, "win"))
        limit = int(ta.info_value(words, "retry_limit"))
        new_ssn = int(ta.info_value(words, "new_ssn"))
        write_cycle = int(ta.info_value(words, "write_cycle"))
        msdus = int(ta.info_value(words, "msdus"))
        queued = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
        answered, acks = ta.peer_answers(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    # First setup: one unanswered A-MPDU drops the window at the retry limit of 1
    old = baseq.Originator(ssn=ssn, win_size=win, retry_limit=limit - 1)
    new = baseq.Originator(ssn=new_ssn, win_size=win, retry_limit=limit - 1)
    for cookie, m in sorted(queued.items(), key=lambda item: item[1]["index"]):
        (old if m["index"] < msdus else new).add(cookie)
    old.sent(sorted(old.entries))
    old.timeout()
    want = old.take_completions()

    # New setup: replay every PSDU that carries its MPDUs and the peer's answer
    by_psdu = {}
    for f in frames:
        if f.hdr.fc0 == fr.FC_QOS_DATA and f.hdr.tid == tid and f.request >= write_cycle:
            by_psdu.setdefault(f.psdu, []).append(f)
    for index in sorted(by_psdu):
        sns = [f.hdr.sn for f in by_psdu[index]]
        unknown = [sn for sn in sns if sn not in new.entries]
        if unknown:
            report.error(f"PSDU {index}: SNs {unknown} are not waiting in the new setup's window")
            continue
        new.sent(sns)
        if index in answered:
            new.merge(*answered[index])
        elif index in acks and len(sns) == 1:
            new.merge(sns[0], 1)
        else:
            new.timeout()
    want += new.take_completions()
    left = [sn for sn, e in new.entries.items() if e.state != "acked"]
    if left:
        report.error(f"SNs {sorted(left)} of the new setup never acknowledged, model sends them "
                     f"until the block ack reports them")

    # Compare the completion ring
    by_cookie = {c["cookie"]: c for c in cpls}
    if len(by_cookie) != len(cpls):
        report.error("a cookie completed more than once")
    for w in want:
        c = by_cookie.pop(w.cookie, None)
        if c is None:
            report.error(f"SN {w.sn}: no completion, model status {w.status}")
        elif (c["status"], c["sn"], c["retries"]) != (w.status, w.sn, w.retries):
            report.error(f"cookie {w.cookie:08x}: status {c['status']} SN {c['sn']} retries "
                         f"{c['retries']}, model status {w.status} SN {w.sn} retries {w.retries}")
    for cookie, c in by_cookie.items():
        report.error(f"completion of cookie {cookie:08x} SN {c['sn']} status {c['status']}, "
                     f"model none")
    report.note(f"new setup: {len(by_psdu)} PSDUs after the write, "
                f"{sum(1 for w in want if w.status == ta.TXS_OK)} MSDUs acknowledged in the model")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
