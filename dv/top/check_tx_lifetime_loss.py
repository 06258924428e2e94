#!/usr/bin/env python3
"""Check lifetime drops against the descriptor reads, and in-order delivery at the peer"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402


def main(out_dir):
    report = ta.Report("tx_lifetime_loss")
    try:
        words = ta.info_words(out_dir)
        lifetime_cyc = int(ta.info_value(words, "lifetime_us")) * at.CYC_PER_US
        lost_at = words.index("lost")
        lost = [int(w) for w in words[lost_at + 1:lost_at + 3]]
        msdus = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        reads = ta.first_reads(out_dir)
        cpls = ta.completions(out_dir)
        writes = ta.completion_writes(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    # Queued MSDUs by SN: one MSDU per MPDU from SN 0
    by_sn = {m["index"]: (cookie, m["body"]) for cookie, m in msdus.items()}
    report.note(f"{len(by_sn)} MSDUs queued, SNs {lost} lost at the peer, "
                f"lifetime {lifetime_cyc // at.CYC_PER_US} us")

    # Transmissions of each SN, and the BlockAckReqs
    sends = {}
    bars = []
    for f in frames:
        if f.hdr.fc0 == fr.FC_BAR:
            bars.append((f.psdu, f.hdr.sn))
            continue
        if f.hdr.fc0 != fr.FC_QOS_DATA:
            continue
        if f.hdr.sn not in by_sn:
            report.error(f"PSDU {f.psdu}: SN {f.hdr.sn} was never queued")
            continue
        if f.body != by_sn[f.hdr.sn][1]:
            report.error(f"PSDU {f.psdu}: body of SN {f.hdr.sn} differs from its MSDU")
        sends.setdefault(f.hdr.sn, []).append(f)

    # No transmission of a lost SN starts past its lifetime
    for sn in lost:
        if sn not in reads:
            report.error(f"no descriptor read seen for SN {sn}")
            continue
        expiry = reads[sn] + lifetime_cyc
        tries = sends.get(sn, [])
        if not tries:
            report.error(f"SN {sn} never went on air")
        late = [f for f in tries if f.request > expiry + ta.READ_SLACK_CYC]
        for f in late:
            report.error(f"SN {sn} sent in PSDU {f.psdu}, requested {f.request - expiry} cycles "
                         f"after its lifetime ended")
        report.note(f"SN {sn}: {len(tries)} transmissions, descriptor read at {reads[sn]}, "
                    f"lifetime ends at {expiry}")

    # Every MSDU completes once, the lost ones past their lifetime
    seen = {}
    for c in cpls:
        seen.setdefault(c["cookie"], []).append(c)
    for sn, (cookie, _) in sorted(by_sn.items()):
        entries = seen.get(cookie, [])
        if len(entries) != 1:
            report.error(f"SN {sn}: {len(entries)} completions")
            continue
        c = entries[0]
        want = ta.TXS_LIFETIME if sn in lost else ta.TXS_OK
        if c["status"] != want or c["sn"] != sn:
            report.error(f"SN {sn}: completion status {c['status']} SN {c['sn']}, model status "
                         f"{want}")
        if sn in lost and sn in reads and c["slot"] in writes:
            written = writes[c["slot"]][0]
            if written < reads[sn] + lifetime_cyc - ta.READ_SLACK_CYC:
                report.error(f"SN {sn} completed at cycle {written}, before its lifetime ended at "
                             f"{reads[sn] + lifetime_cyc}")

    # The peer's reorder buffer releases every other SN in order once a BlockAckReq passes the holes
    peer = baseq.Recipient(0)
    for f in frames:
        if f.hdr.fc0 == fr.FC_BAR:
            peer.block_ack_req(f.hdr.sn)
        elif f.hdr.fc0 == fr.FC_QOS_DATA and f.hdr.sn not in lost:
            if peer.commit(f.hdr.sn) == baseq.STORE:
                peer.drain_result(f.hdr.sn)
    released = [(r.sn, r.status) for r in peer.take_released()]
    want = [(sn, baseq.RXS_FLUSHED if sn in lost else baseq.RXS_OK) for sn in sorted(by_sn)]
    if released != want:
        report.error(f"peer released {released}, model {want}")
    past = [(index, ssn) for index, ssn in bars if all(baseq.before(sn, ssn) for sn in lost)]
    if not past:
        report.error(f"no BlockAckReq past SNs {lost}: BlockAckReqs {bars}")
    else:
        report.note(f"BlockAckReq to SSN {past[0][1]} in PSDU {past[0][0]}")
    report.note(f"peer released {len(released)} SNs in order")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
