#!/usr/bin/env python3
"""Check a non-HT category ring retry whose descriptor refetch fails"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402

RING_AC_VO = 3


def main(out_dir):
    report = ta.Report("ring_refetch_err")
    try:
        msdus = ta.queued(out_dir)
        frames, psdus = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    owner = ta.body_owner(msdus)
    ring_frames = sorted((m["index"], cookie) for cookie, m in msdus.items())
    error_cookie = ring_frames[0][1]
    good_cookie = ring_frames[1][1]

    # Non-HT PPDUs only, each one whole frame of the ring
    for psdu in psdus:
        if psdu.rate.fmt != at.FMT_NON_HT:
            report.error(f"PSDU {psdu.index} is not non-HT")
    carried = [owner.get(f.body) for f in frames]
    for f, cookie in zip(frames, carried):
        if cookie is None:
            report.error(f"PSDU {f.psdu} carries no queued frame")
    sends_error = carried.count(error_cookie)
    sends_good = carried.count(good_cookie)
    report.note(f"first frame on air {sends_error} times, second {sends_good} times, "
                f"{len(psdus)} PSDUs")
    if sends_error != 1:
        report.error(f"first frame on air {sends_error} times: its retry could not be fetched, "
                     f"so the model sends it once")
    if sends_good != 1:
        report.error(f"second frame on air {sends_good} times, model once")
    if len(psdus) != len(frames):
        report.error(f"{len(psdus) - len(frames)} PSDUs hold no good frame")

    # Completions in ring order: the fetch error, then the good frame
    got = [(c["cookie"], c["status"], c["retries"], c["ring"]) for c in cpls]
    model = [(error_cookie, ta.TXS_FETCH_ERROR, sends_error - 1 if sends_error else 0, RING_AC_VO),
             (good_cookie, ta.TXS_OK, 0, RING_AC_VO)]
    if got != model:
        report.error(f"completions (cookie, status, retries, ring) {got}, model {model}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
