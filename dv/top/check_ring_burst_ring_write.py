#!/usr/bin/env python3
"""Check a category ring whose table entry is disabled in mid-burst and enabled
again at a new base: the write gives up every old frame without a queued
completion, nothing of the old ring goes out after it, and the new ring's
frames go out and complete in ring order"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model as rm  # noqa: E402
import tx_air as ta  # noqa: E402


def main(out_dir, name="ring_burst_ring_write"):
    report = ta.Report(name)
    try:
        run = rm.Run(out_dir, report)
        disable = int(ta.info_value(run.words, "disable"))
        disable_start = int(ta.info_value(run.words, "disable_start"))
        enable = int(ta.info_value(run.words, "enable"))
        first_new = int(ta.info_value(run.words, "first_new"))
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    old = [f for f in run.frames if f.index < first_new]
    new = [f for f in run.frames if f.index >= first_new]

    # Transmissions of every frame
    sends = {}
    for m in run.on_air:
        f = run.frame_of(m)
        if f is None:
            report.error(f"PSDU {m.psdu}: body matches no queued frame")
            continue
        sends.setdefault(f.index, []).append(m)

    # Completions: known cookies, none twice
    by_cookie = {}
    for c in run.cpls:
        by_cookie.setdefault(c["cookie"], []).append(c)
    known = {f.cookie for f in run.frames}
    for cookie, cs in by_cookie.items():
        if cookie not in known:
            report.error(f"completion for cookie {cookie:08x}, never queued")
        if len(cs) > 1:
            report.error(f"cookie {cookie:08x} completed {len(cs)} times")

    # Frames of the old ring: the completed ones are a prefix in ring order, each acknowledged
    # before the write, and no frame of the old ring is requested once the write was taken
    completed = []
    for f in old:
        ms = sends.get(f.index, [])
        cs = by_cookie.get(f.cookie, [])
        after = [m.psdu for m in ms if m.request > disable]
        report.note(f"old frame {f.index}: {len(ms)} transmissions ({len(after)} requested after "
                    f"the write), completions "
                    f"{[rm.STATUS_NAMES.get(c['status'], c['status']) for c in cs]}")
        if after:
            report.error(f"old frame {f.index} requested in PSDUs {after}, after the ring entry "
                         f"write was taken at {disable_start} to {disable}")
        if not cs:
            continue
        completed.append(f.index)
        if cs[0]["status"] != rm.TXS_OK:
            report.error(f"old frame {f.index} completed {rm.STATUS_NAMES.get(cs[0]['status'])}, "
                         f"model OK or no completion")
        acked = [m for m in ms if run.answer(run.psdus[m.psdu]) is not None
                 and run.answer(run.psdus[m.psdu]) < disable]
        if not acked:
            report.error(f"old frame {f.index} completed, yet no ACK of it ended before the "
                         f"write at {disable}")
    if completed != list(range(len(completed))):
        report.error(f"old frames completed {completed}, not a prefix of the ring")
    report.note(f"old frames completed before the write: {completed}, given up: "
                f"{[f.index for f in old if f.index not in completed]}")

    # Frames of the new ring: each sent once after the enable and completed OK in ring order
    cookies = [c["cookie"] for c in run.cpls if c["cookie"] in {f.cookie for f in new}]
    if cookies != [f.cookie for f in new]:
        report.error(f"new ring completions {[f'{c:08x}' for c in cookies]}, model "
                     f"{[f'{f.cookie:08x}' for f in new]}")
    for f in new:
        ms = sends.get(f.index, [])
        if len(ms) != 1 or ms[0].request < enable:
            report.error(f"new frame {f.index}: on air {len(ms)} times, model once after the "
                         f"enable at {enable}")
        cs = by_cookie.get(f.cookie, [])
        if cs and (cs[0]["status"], cs[0]["retries"]) != (rm.TXS_OK, 0):
            report.error(f"new frame {f.index}: status {cs[0]['status']} retries "
                         f"{cs[0]['retries']}, model OK and 0")
    rm.check_txops(run, packing=False)
    rm.check_no_overwrite(run)
    rm.check_hw_index(run)
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
