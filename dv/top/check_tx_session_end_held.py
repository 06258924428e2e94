#!/usr/bin/env python3
"""Check a transmit session ended with every MPDU held"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402


def main(out_dir):
    report = ta.Report("tx_session_end_held")
    try:
        words = ta.info_words(out_dir)
        tid = int(ta.info_value(words, "tid"))
        ssn = int(ta.info_value(words, "ssn"))
        end_cycle = int(ta.info_value(words, "end_cycle"))
        msdus = int(ta.info_value(words, "msdus"))
        hw_index = int(ta.info_value(words, "hw_index"))
        queued = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    # Transmissions of each SN before the end, and anything of the session after it
    sends = {}
    for f in frames:
        if f.hdr.fc0 == fr.FC_QOS_DATA and f.hdr.tid == tid:
            if f.request >= end_cycle:
                report.error(f"PSDU {f.psdu}: SN {f.hdr.sn} of the ended session sent at cycle "
                             f"{f.request}, after the end at {end_cycle}")
            else:
                sends[f.hdr.sn] = sends.get(f.hdr.sn, 0) + 1
        elif f.hdr.fc0 == fr.FC_BAR and f.hdr.tid == tid and f.request >= end_cycle:
            report.error(f"PSDU {f.psdu}: BlockAckReq with SSN {f.hdr.sn} of the ended session "
                         f"sent at cycle {f.request}")

    # Every held MPDU completes once as dropped, with its transmissions less one as retries
    by_cookie = {}
    for c in cpls:
        by_cookie.setdefault(c["cookie"], []).append(c)
    for cookie, m in sorted(queued.items(), key=lambda item: item[1]["index"]):
        sn = (ssn + m["index"]) % baseq.SN_MOD
        entries = by_cookie.pop(cookie, [])
        if len(entries) != 1:
            report.error(f"MSDU {m['index']} (SN {sn}): {len(entries)} completions, model 1 with "
                         f"TXS_RETRY_LIMIT")
            continue
        c = entries[0]
        want_retries = max(sends.get(sn, 0) - 1, 0)
        if (c["status"], c["sn"], c["retries"]) != (ta.TXS_RETRY_LIMIT, sn, want_retries):
            report.error(f"MSDU {m['index']}: status {c['status']} SN {c['sn']} retries "
                         f"{c['retries']}, model status {ta.TXS_RETRY_LIMIT} SN {sn} retries "
                         f"{want_retries}")
    for cookie, entries in by_cookie.items():
        report.error(f"{len(entries)} completions of cookie {cookie:08x}, which was never queued")
    if hw_index != msdus:
        report.error(f"consumer index {hw_index} after the end, model {msdus}")
    report.note(f"{len(cpls)} completions, {sum(sends.values())} transmissions before the end, "
                f"consumer index {hw_index}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
