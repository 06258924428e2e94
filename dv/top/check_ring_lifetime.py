#!/usr/bin/env python3
"""Check the lifetime of category ring frames: a frame that waits past its
ring's lifetime is completed TXS_LIFETIME and is never sent after it, and
frames inside their lifetime go out as usual"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model as rm  # noqa: E402
import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402


# A frame on air when its lifetime ends is dropped once its response fails
EXCHANGE_SLACK_CYC = 250 * at.CYC_PER_US


def phases(words):
    out = []
    k = 0
    while "phase" in words[k:]:
        k = words.index("phase", k)
        out.append((int(words[k + 1]), int(words[k + 2]), int(words[k + 3])))
        k += 1
    return out


def main(out_dir, name="ring_lifetime"):
    report = ta.Report(name)
    try:
        run = rm.Run(out_dir, report)
        lifetime_cyc = int(ta.info_value(run.words, "lifetime_us")) * at.CYC_PER_US
        sweep_cyc = int(ta.info_value(run.words, "sweep_cyc"))
        steps = phases(run.words)
        reads = ta.first_reads(out_dir)
        writes = rm.completion_writes(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    def phase_of(frame):
        return max(p for p, _, first in steps if first <= frame.index)

    sends = {}
    for m in run.on_air:
        f = run.frame_of(m)
        if f is None:
            report.error(f"PSDU {m.psdu}: body matches no queued frame")
            continue
        sends.setdefault(f.index, []).append(m)

    # Model: behind the busy medium and the silent peer every frame outlives its lifetime
    want = []
    for f in run.frames:
        phase = phase_of(f)
        ms = sends.get(f.index, [])
        status = rm.TXS_LIFETIME if phase in (1, 3) else rm.TXS_OK
        retries = max(0, len(ms) - 1)
        want.append((f.cookie, rm.STATUS_NAMES[status], retries))
        if phase == 1 and ms:
            report.error(f"frame {f.index} waited past its lifetime behind the busy medium, yet "
                         f"went on air in PSDU {ms[0].psdu}")
        if phase in (2, 4) and len(ms) != 1:
            report.error(f"frame {f.index} on air {len(ms)} times, model once")

    # No PPDU starts after the lifetime of its frame has ended, since a waiting plan is
    # withdrawn in the microsecond its first MPDU expires
    for f in run.frames:
        if f.slot not in reads:
            report.error(f"frame {f.index}: no read of its descriptor in slot {f.slot} seen")
            continue
        expiry = reads[f.slot] + lifetime_cyc
        for m in sends.get(f.index, []):
            if m.request > expiry + ta.READ_SLACK_CYC:
                report.error(f"frame {f.index} requested in PSDU {m.psdu} "
                             f"{m.request - expiry} cycles after its lifetime ended, bound "
                             f"{ta.READ_SLACK_CYC}")
        report.note(f"frame {f.index} (phase {phase_of(f)}): descriptor read at {reads[f.slot]}, "
                    f"lifetime ends at {expiry}, {len(sends.get(f.index, []))} transmissions")

    # Completions in ring order, and a lifetime drop neither early nor late
    got = [(c["cookie"], rm.STATUS_NAMES.get(c["status"], c["status"]), c["retries"])
           for c in run.cpls]
    if got != want:
        report.error(f"completions (cookie, status, retries) {got}, model {want}")
    for k, c in enumerate(run.cpls):
        f = next((g for g in run.frames if g.cookie == c["cookie"]), None)
        if f is None or c["status"] != rm.TXS_LIFETIME or f.slot not in reads or k >= len(writes):
            continue
        expiry = reads[f.slot] + lifetime_cyc
        written = writes[k][0]
        report.note(f"frame {f.index} completed TXS_LIFETIME {written - expiry} cycles after its "
                    f"lifetime ended")
        if written < expiry - ta.READ_SLACK_CYC:
            report.error(f"frame {f.index} completed at {written}, before its lifetime ended at "
                         f"{expiry}")
        if written > expiry + sweep_cyc + EXCHANGE_SLACK_CYC:
            report.error(f"frame {f.index} completed {written - expiry} cycles after its lifetime "
                         f"ended, bound {sweep_cyc + EXCHANGE_SLACK_CYC}")
    rm.check_txops(run, packing=False)
    rm.check_no_overwrite(run)
    rm.check_hw_index(run)
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
