#!/usr/bin/env python3
"""Check that no MPDU of a started PPDU completes before its response, whatever its lifetime"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402


def main(out_dir):
    report = ta.Report("tx_life_on_air")
    try:
        words = ta.info_words(out_dir)
        tid = int(ta.info_value(words, "tid"))
        ssn = int(ta.info_value(words, "ssn"))
        lifetime_cyc = int(ta.info_value(words, "lifetime_us")) * at.CYC_PER_US
        queued = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
        writes = ta.completion_writes(out_dir)
        reads = ta.first_reads(out_dir)
        answers, acks = ta.peer_answers(out_dir)
        lost = {int(f[-1]) for kind, f in tf.phy_events(out_dir) if kind == "LOST" and len(f) > 1}
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    # PPDUs that carried each SN whole
    by_sn = {(ssn + m["index"]) % baseq.SN_MOD: (cookie, m) for cookie, m in queued.items()}
    carried = {}
    for f in frames:
        if f.hdr.fc0 != fr.FC_QOS_DATA or f.hdr.tid != tid:
            continue
        if f.hdr.sn not in by_sn or f.body != by_sn[f.hdr.sn][1]["body"]:
            report.error(f"PSDU {f.psdu}: SN {f.hdr.sn} is not a queued MSDU")
            continue
        carried.setdefault(f.hdr.sn, []).append(f)

    seen = {}
    for c in cpls:
        seen.setdefault(c["cookie"], []).append(c)
    for sn, (cookie, m) in sorted(by_sn.items(), key=lambda item: item[1][1]["index"]):
        entries = seen.get(cookie, [])
        if len(entries) != 1:
            report.error(f"SN {sn}: {len(entries)} completions")
            continue
        c = entries[0]
        written = writes.get(c["slot"], [None])[0]
        sends = carried.get(sn, [])
        expiry = reads.get(m["index"], 0) + lifetime_cyc

        # No PPDU starts after the lifetime of one of its MPDUs has ended
        for f in sends:
            if lifetime_cyc and m["index"] in reads and f.request > expiry + ta.READ_SLACK_CYC:
                report.error(f"SN {sn} sent in PSDU {f.psdu}, requested {f.request - expiry} "
                             f"cycles after its lifetime ended")

        # An MPDU of a started PPDU completes only after that PPDU, and as the answer says
        psdu_sns = {}
        for f in frames:
            psdu_sns.setdefault(f.psdu, []).append(f.hdr.sn)
        acked = [f for f in sends if f.psdu not in lost and (
            (f.psdu in answers and baseq.dist(sn, answers[f.psdu][0]) < baseq.WIN_MAX
             and answers[f.psdu][1] >> baseq.dist(sn, answers[f.psdu][0]) & 1)
            or (f.psdu in acks and psdu_sns[f.psdu] == [sn]))]
        for f in sends:
            if written is not None and f.preamble <= written < f.end:
                report.error(f"SN {sn} completed with status {c['status']} at cycle {written}, "
                             f"while PSDU {f.psdu} carrying it was on air ({f.preamble} to "
                             f"{f.end})")
        if acked and c["status"] != ta.TXS_OK:
            report.error(f"SN {sn}: status {c['status']}, but the answer to PSDU "
                         f"{acked[0].psdu} acknowledges it, so the model completes it with TXS_OK")
        if not acked and c["status"] == ta.TXS_OK:
            report.error(f"SN {sn}: TXS_OK, but no block ack reports it")
        if not sends and c["status"] != ta.TXS_LIFETIME:
            report.error(f"SN {sn} never went on air whole and completed with status "
                         f"{c['status']}, model TXS_LIFETIME")
        report.note(f"SN {sn} ({len(m['body'])} octets): {len(sends)} transmissions, status "
                    f"{c['status']} at cycle {written}, lifetime ends at {expiry}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
