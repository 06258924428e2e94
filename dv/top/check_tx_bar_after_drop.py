#!/usr/bin/env python3
"""Check that a BlockAckReq past a dropped SN is sent although block acks still report the gap"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402


def main(out_dir):
    report = ta.Report("tx_bar_after_drop")
    try:
        words = ta.info_words(out_dir)
        tid = int(ta.info_value(words, "tid"))
        ssn = int(ta.info_value(words, "ssn"))
        failed = int(ta.info_value(words, "failed_index"))
        queued = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    by_sn = {(ssn + m["index"]) % baseq.SN_MOD: (cookie, m["body"]) for cookie, m in queued.items()}
    dropped = (ssn + failed) % baseq.SN_MOD

    # Transmissions of each SN, whole and with the queued body
    sends = {}
    bars = []
    for f in frames:
        if f.hdr.fc0 == fr.FC_BAR and f.hdr.tid == tid:
            bars.append(f)
        elif f.hdr.fc0 == fr.FC_QOS_DATA and f.hdr.tid == tid:
            if f.hdr.sn not in by_sn or f.body != by_sn[f.hdr.sn][1]:
                report.error(f"PSDU {f.psdu}: SN {f.hdr.sn} is not a queued MSDU")
                continue
            sends[f.hdr.sn] = sends.get(f.hdr.sn, 0) + 1
    if dropped in sends:
        report.error(f"SN {dropped}, whose every buffer read fails, went on air whole")

    # Completions: the failed SN at its limit with TXS_FETCH_ERROR, the rest acknowledged
    seen = {}
    for c in cpls:
        seen.setdefault(c["cookie"], []).append(c)
    for sn, (cookie, _) in sorted(by_sn.items(), key=lambda item: baseq.dist(item[0], ssn)):
        entries = seen.get(cookie, [])
        if len(entries) != 1:
            report.error(f"SN {sn}: {len(entries)} completions")
            continue
        c = entries[0]
        want = (ta.TXS_FETCH_ERROR if sn == dropped else ta.TXS_OK, sn,
                max(sends.get(sn, 0) - 1, 0))
        if (c["status"], c["sn"], c["retries"]) != want:
            report.error(f"SN {sn}: status {c['status']} SN {c['sn']} retries {c['retries']}, "
                         f"model status {want[0]} retries {want[2]}")

    # A BlockAckReq past the dropped SN, and the peer's reorder model releasing the rest
    past = [f for f in bars if 0 < baseq.dist(f.hdr.sn, dropped) < baseq.HALF]
    for f in bars:
        report.note(f"BlockAckReq with SSN {f.hdr.sn} in PSDU {f.psdu} at cycle {f.request}")
    if not past:
        report.error(f"no BlockAckReq with an SSN past the dropped SN {dropped}, so the peer "
                     f"keeps SNs {sorted(sn for sn in by_sn if sn != dropped)} behind the gap")
    peer = baseq.Recipient(ssn)
    for f in frames:
        if f.hdr.fc0 == fr.FC_BAR and f.hdr.tid == tid:
            peer.block_ack_req(f.hdr.sn)
        elif f.hdr.fc0 == fr.FC_QOS_DATA and f.hdr.tid == tid and f.hdr.sn in by_sn:
            if peer.commit(f.hdr.sn) == baseq.STORE:
                peer.drain_result(f.hdr.sn)
    released = [(r.sn, r.status) for r in peer.take_released()]
    want = [(sn, baseq.RXS_FLUSHED if sn == dropped else baseq.RXS_OK)
            for sn in sorted(by_sn, key=lambda s: baseq.dist(s, ssn))]
    if released != want:
        report.error(f"the peer's reorder model released {released}, model {want}")
    else:
        report.note(f"the peer's reorder model released all {len(want)} SNs in order")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
