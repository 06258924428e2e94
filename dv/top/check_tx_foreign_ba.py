#!/usr/bin/env python3
"""Check the retries of the tx_foreign_ba completions against the transmissions on air"""

from collections import Counter
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import frames as fr  # noqa: E402

MSDUS = 16
COOKIE_BASE = 0xF0_0000
TID = 0


def main(out_dir):
    report = ta.Report("tx_foreign_ba")
    try:
        frames, _ = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    # Count the transmissions of each SN, which the session numbers from 0 in ring order
    sends = Counter(f.hdr.sn for f in frames
                    if f.hdr.fc0 == fr.FC_QOS_DATA and f.hdr.tid == TID)
    report.note(f"{len(frames)} MPDUs on air, {len(cpls)} completions")

    # Compare each completion's retries with its transmissions less one
    by_cookie = {}
    for c in cpls:
        by_cookie.setdefault(c["cookie"], []).append(c)
    for sn in range(MSDUS):
        entries = by_cookie.get(COOKIE_BASE + sn, [])
        if len(entries) != 1:
            report.error(f"SN {sn}: {len(entries)} completions")
            continue
        c = entries[0]
        want = min(max(sends[sn] - 1, 0), 15)
        report.note(f"SN {sn}: status {c['status']} retries {c['retries']}, {sends[sn]} on air")
        if sends[sn] == 0:
            report.error(f"SN {sn} never went on air")
        if c["retries"] != want:
            report.error(f"SN {sn}: retries {c['retries']}, model {want} from {sends[sn]} "
                         "transmissions on air")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
