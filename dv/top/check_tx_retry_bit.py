#!/usr/bin/env python3
"""Check the Retry bit of every MPDU on air against whether its SN was on air before"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import frames as fr  # noqa: E402


def main(out_dir):
    report = ta.Report("tx_retry_bit")
    try:
        msdus = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        late = ta.late_psdus(out_dir, report)
        ignored = [e[0] for e in ta.events(out_dir, "RTS_IGNORED")]
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    by_sn = {m["index"]: (cookie, m["body"]) for cookie, m in msdus.items()}

    # Walk the air in order: Retry is set exactly when the SN was on air before
    on_air = set()
    first_psdu = {}
    resent = 0
    for f in frames:
        if f.hdr.fc0 != fr.FC_QOS_DATA:
            continue
        sn = f.hdr.sn
        if sn not in by_sn or f.body != by_sn[sn][1]:
            report.error(f"PSDU {f.psdu}: SN {sn} does not carry its MSDU")
            continue
        want = sn in on_air
        if f.hdr.retry != want:
            report.error(f"PSDU {f.psdu}: SN {sn} has Retry {int(f.hdr.retry)}, model {int(want)} "
                         f"({'on air before' if want else 'first time on air'})")
        resent += want
        if sn not in on_air:
            first_psdu[sn] = f.psdu
        on_air.add(sn)

    # The cases the test is there for must have happened
    after_rts = sorted(sn for sn, index in first_psdu.items()
                       if any(rts < index for rts in ignored))
    report.note(f"{resent} retransmissions, {len(ignored)} RTS frames unanswered, "
                f"{len(late)} PSDUs with late MPDUs")
    report.note(f"SNs first on air after an unanswered RTS: {after_rts}")
    if resent == 0:
        report.error("no MPDU was sent twice")
    if len(ignored) < 2:
        report.error(f"{len(ignored)} RTS frames went unanswered, the test plans 2")
    elif not [sn for sn, index in first_psdu.items() if ignored[0] < index]:
        report.error("no MPDU went on air after the unanswered RTS frames")
    if not late:
        report.error("no MPDU went out late, so the late case was not tested")

    # Every MSDU completes once
    seen = {}
    for c in cpls:
        seen.setdefault(c["cookie"], []).append(c)
    for sn, (cookie, _) in sorted(by_sn.items()):
        entries = seen.get(cookie, [])
        if len(entries) != 1:
            report.error(f"SN {sn}: {len(entries)} completions")
        elif entries[0]["status"] not in (ta.TXS_OK, ta.TXS_RETRY_LIMIT):
            report.error(f"SN {sn}: completion status {entries[0]['status']}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
