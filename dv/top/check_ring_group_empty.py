#!/usr/bin/env python3
"""Check group frames of a category ring whose data did not go out whole: a
frame sent as zero-length delimiters must be sent again or completed with an
error status, never with TXS_GROUP_SENT while nothing of it went out"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model as rm  # noqa: E402
import tx_air as ta  # noqa: E402

TXS_ECC = 5
ERROR_STATUSES = {rm.TXS_RETRY_LIMIT, rm.TXS_FETCH_ERROR, rm.TXS_LIFETIME, rm.TXS_KEY_REPLACED,
                  TXS_ECC}


def main(out_dir, name="ring_group_empty"):
    report = ta.Report(name)
    try:
        run = rm.Run(out_dir, report)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    # Whole transmissions of each frame, and PSDUs that carried nothing whole
    sends = {}
    order = []
    for m in run.on_air:
        f = run.frame_of(m)
        if f is None:
            report.error(f"PSDU {m.psdu}: body of {len(m.body)} octets matches no queued frame")
            continue
        sends.setdefault(f.index, []).append(m)
        order.append(f.index)
    whole = {m.psdu for m in run.on_air}
    empty = [p.index for p in run.psdus if p.index not in whole]
    report.note(f"PSDUs with no whole MPDU: {empty}; whole frames in air order {order}")

    # Ring order on air, each frame whole at most once, Retry clear on the first whole one
    if order != sorted(order):
        report.error(f"whole frames on air {order}, not in ring order")
    for index, ms in sends.items():
        f = run.frames[index]
        firsts = ms if f.solicits else ms[:1]
        if not f.solicits and len(ms) > 1:
            report.error(f"group frame {index} whole on air {len(ms)} times, in PSDUs "
                         f"{[m.psdu for m in ms]}")
        for k, m in enumerate(firsts):
            if m.hdr.retry != (k > 0):
                report.error(f"PSDU {m.psdu} (frame {index}): Retry {int(m.hdr.retry)}, model "
                             f"{int(k > 0)}")

    # One completion per frame, in ring order
    cookies = [c["cookie"] for c in run.cpls]
    if cookies != [f.cookie for f in run.frames]:
        report.error(f"completion cookies {[f'{c:08x}' for c in cookies]}, model ring order "
                     f"{[f'{f.cookie:08x}' for f in run.frames]}")
    by_cookie = {c["cookie"]: c for c in run.cpls}
    for f in run.frames:
        c = by_cookie.get(f.cookie)
        if c is None:
            continue
        n = len(sends.get(f.index, []))
        status = rm.STATUS_NAMES.get(c["status"], c["status"])
        report.note(f"frame {f.index} ({'group' if f.group else 'unicast'}, fault {f.fault}): "
                    f"{n} whole transmissions, status {status}, retries {c['retries']}")
        if f.solicits:
            if c["status"] != rm.TXS_OK or n == 0:
                report.error(f"frame {f.index}: status {status} after {n} whole transmissions, "
                             f"model OK")
            continue
        if c["status"] == rm.TXS_GROUP_SENT and n == 0:
            report.error(f"group frame {f.index} completed GROUP_SENT, yet it never went on air "
                         f"whole")
        elif n > 0 and c["status"] != rm.TXS_GROUP_SENT:
            report.error(f"group frame {f.index} went out whole and completed {status}")
        elif n == 0 and c["status"] not in ERROR_STATUSES:
            report.error(f"group frame {f.index} never went out whole and completed {status}, "
                         f"not an error status")
        if n and c["retries"] != 0:
            report.error(f"group frame {f.index}: retries {c['retries']} after one whole "
                         f"transmission")
        last = sends[f.index][-1] if n else None
        if last is not None:
            writes = rm.completion_writes(out_dir)
            k = run.cpls.index(c)
            if k < len(writes) and writes[k][0] < last.end:
                report.error(f"group frame {f.index} completed at cycle {writes[k][0]}, before "
                             f"its PSDU {last.psdu} ended at {last.end}")
    rm.check_txops(run, packing=False)
    rm.check_no_overwrite(run)
    rm.check_hw_index(run)
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
