#!/usr/bin/env python3
"""Check a category ring restarted at a new base while its plan waits behind a
drop for room in a completion ring that another ring's drops fill: the old
frames the write gives up get no completion and stay off the air, and the new
ring's eight frames are each sent once and complete TXS_OK in ring order"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model as rm  # noqa: E402
import tx_air as ta  # noqa: E402


def main(out_dir, name="ring_restart_waiting"):
    report = ta.Report(name)
    try:
        run = rm.Run(out_dir, report)
        fill = int(ta.info_value(run.words, "fill"))
        restart = int(ta.info_value(run.words, "restart"))
        restart_start = int(ta.info_value(run.words, "restart_start"))
        first_new = int(ta.info_value(run.words, "first_new"))
        held_psdus = int(ta.info_value(run.words, "held_psdus"))
        psdus_at_restart = int(ta.info_value(run.words, "psdus_at_restart"))
        release = int(ta.info_value(run.words, "release_cycle"))
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    old = [f for f in run.frames if f.index < first_new]
    new = [f for f in run.frames if f.index >= first_new]
    report.note(f"{len(old)} old frames ({fill} fill the completion ring), {len(new)} new, "
                f"{len(run.psdus)} PSDUs, {len(run.cpls)} completions, restart at {restart}, "
                f"release at {release}")
    report.note(f"PSDUs while the plan waited: {psdus_at_restart - held_psdus}")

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

    # Drops that fill the completion ring: never on air, completed first with TXS_TOO_LONG
    head = [(c["cookie"], rm.STATUS_NAMES.get(c["status"], c["status"]), c["ring"], c["msdus"])
            for c in run.cpls[:fill]]
    if head != [(f.cookie, "TOO_LONG", f.ring, f.descs) for f in old[:fill]]:
        report.error(f"first {fill} completions (cookie, status, ring, msdus) {head}, model the "
                     f"fill drops TOO_LONG in ring order")
    for f in old[:fill]:
        if f.index in sends:
            report.error(f"fill frame {f.index}, too long for any PPDU, went on air")

    # Old frames after the fill: a completion only for one queued before the write (a drop with
    # TXS_TOO_LONG, or a frame whose ACK ended before it), as a ring-order prefix, and nothing
    # of the old ring requested once the write was taken
    completed = []
    for f in old[fill:]:
        ms = sends.get(f.index, [])
        cs = by_cookie.get(f.cookie, [])
        after = [m.psdu for m in ms if m.request > restart_start]
        report.note(f"old frame {f.index}{' (too long)' if f.fault == rm.FAULT_LONG else ''}: "
                    f"{len(ms)} transmissions, completions "
                    f"{[rm.STATUS_NAMES.get(c['status'], c['status']) for c in cs]}")
        if after:
            report.error(f"old frame {f.index} requested in PSDUs {after}, after the ring entry "
                         f"write began at {restart_start}")
        if not cs:
            continue
        completed.append(f.index)
        if f.fault == rm.FAULT_LONG:
            if cs[0]["status"] != rm.TXS_TOO_LONG:
                report.error(f"old frame {f.index}, too long, completed "
                             f"{rm.STATUS_NAMES.get(cs[0]['status'])}, model TOO_LONG or none")
            continue
        if cs[0]["status"] != rm.TXS_OK:
            report.error(f"old frame {f.index} completed {rm.STATUS_NAMES.get(cs[0]['status'])}, "
                         f"model OK or none")
        acked = [m for m in ms if run.answer(run.psdus[m.psdu]) is not None
                 and run.answer(run.psdus[m.psdu]) < restart]
        if not acked:
            report.error(f"old frame {f.index} completed, yet no ACK of it ended before the "
                         f"write at {restart}, so the write gave it up")
    if completed != [f.index for f in old[fill:fill + len(completed)]]:
        report.error(f"old frames after the fill completed {completed}, not a prefix in ring "
                     f"order")
    report.note(f"old frames after the fill completed: {completed}, given up: "
                f"{[f.index for f in old[fill:] if f.index not in completed]}")

    # New ring: each frame sent once after the write, completed OK in ring order after every
    # old completion
    new_cookies = {f.cookie for f in new}
    cookies = [c["cookie"] for c in run.cpls if c["cookie"] in new_cookies]
    if cookies != [f.cookie for f in new]:
        report.error(f"new ring completions {[f'{c:08x}' for c in cookies]}, model "
                     f"{[f'{f.cookie:08x}' for f in new]}")
    positions = [k for k, c in enumerate(run.cpls) if c["cookie"] in new_cookies]
    if positions and positions != list(range(len(run.cpls) - len(positions), len(run.cpls))):
        report.error(f"new ring completions at positions {positions} of {len(run.cpls)}, model "
                     f"after every old completion")
    for f in new:
        ms = sends.get(f.index, [])
        if len(ms) != 1 or ms[0].request < restart:
            report.error(f"new frame {f.index}: on air {len(ms)} times, model once after the "
                         f"write at {restart}")
        elif ms[0].hdr.retry:
            report.error(f"new frame {f.index}: Retry set on its only transmission")
        cs = by_cookie.get(f.cookie, [])
        if cs and (cs[0]["status"], cs[0]["retries"], cs[0]["ring"]) != (rm.TXS_OK, 0, f.ring):
            report.error(f"new frame {f.index}: status {cs[0]['status']} retries "
                         f"{cs[0]['retries']} ring {cs[0]['ring']}, model OK, 0 and {f.ring}")
        if cs and len(ms) == 1 and cs[0]["sn"] != ms[0].hdr.sn:
            report.error(f"new frame {f.index}: completion SN {cs[0]['sn']}, on air "
                         f"{ms[0].hdr.sn}")
    rm.check_txops(run, packing=False)
    rm.check_no_overwrite(run)
    rm.check_hw_index(run)
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
