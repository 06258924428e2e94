#!/usr/bin/env python3
"""Check the retries field of each completion against the transmissions on air and the model"""

from collections import Counter
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402


def model_run(count, retry_limit, drop_once, lost):
    """Originator rounds against a peer that loses drop_once once per listing and lost always.

    The specification drops an MPDU when its attempts reach the retry limit,
    and the model's retry_limit counts the retries after the first
    transmission, so the model runs with one less."""
    origin = baseq.Originator(0, retry_limit=retry_limit - 1)
    for _ in range(count):
        origin.add()
    losses = Counter(drop_once)
    sends = Counter()
    while origin.entries:
        plan = origin.plan()
        if not plan:
            break
        origin.sent(plan)
        bitmap = 0
        for sn in plan:
            sends[sn] += 1
            if sn in lost:
                continue
            if losses[sn]:
                losses[sn] -= 1
                continue
            bitmap |= 1 << sn
        origin.merge(0, bitmap)
    return sends, {c.sn: c for c in origin.take_completions()}


def main(out_dir):
    report = ta.Report("tx_retries_field")
    try:
        words = ta.info_words(out_dir)
        retry_limit = int(ta.info_value(words, "retry_limit"))
        at_drop = words.index("drop_once")
        at_lost = words.index("lost")
        drop_once = [int(w) for w in words[at_drop + 1:at_lost]]
        lost = [int(words[at_lost + 1])]
        msdus = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    by_sn = {m["index"]: cookie for cookie, m in msdus.items()}
    want_sends, want_cpl = model_run(len(by_sn), retry_limit, drop_once, lost)

    # Transmissions on air per SN
    sends = Counter(f.hdr.sn for f in frames if f.hdr.fc0 == fr.FC_QOS_DATA)
    for sn in sorted(by_sn):
        if sends[sn] != want_sends[sn]:
            report.error(f"SN {sn}: {sends[sn]} transmissions on air, model {want_sends[sn]}")

    # Each completion's retries field is its transmissions less one
    seen = {}
    for c in cpls:
        seen.setdefault(c["cookie"], []).append(c)
    for sn, cookie in sorted(by_sn.items()):
        entries = seen.get(cookie, [])
        if len(entries) != 1:
            report.error(f"SN {sn}: {len(entries)} completions")
            continue
        c = entries[0]
        model = want_cpl[sn]
        on_air = min(max(sends[sn] - 1, 0), 15)
        report.note(f"SN {sn}: status {c['status']} retries {c['retries']}, {sends[sn]} on air, "
                    f"model status {model.status} retries {model.retries}")
        if c["status"] != model.status:
            report.error(f"SN {sn}: status {c['status']}, model {model.status}")
        if c["retries"] != on_air:
            report.error(f"SN {sn}: retries {c['retries']}, {sends[sn]} transmissions on air")
        if c["retries"] != model.retries:
            report.error(f"SN {sn}: retries {c['retries']}, model {model.retries}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
