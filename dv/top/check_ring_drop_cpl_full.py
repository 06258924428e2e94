#!/usr/bin/env python3
"""Check a dropped category ring frame and the good frame behind it while the
completion ring is full. Nothing is overwritten or lost, and the good frame is sent once."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402

RING_AC_VO = 3
RING_SESSION = 4


def main(out_dir):
    report = ta.Report("ring_drop_cpl_full")
    try:
        words = ta.info_words(out_dir)
        fill = int(ta.info_value(words, "fill"))
        release = int(ta.info_value(words, "release_cycle"))
        msdus = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        first = ta.completions(out_dir, "tx_cpl_first.txt", phase=1)
        second = ta.completions(out_dir, "tx_cpl.txt", phase=0)
        kept = ta.completions(out_dir, "tx_cpl.txt", phase=1)
        writes = ta.completion_writes(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    owner = ta.body_owner(msdus)
    ring_frames = sorted((m["index"], cookie) for cookie, m in msdus.items()
                         if m["ring"] == RING_AC_VO)
    error_cookie = ring_frames[0][1]
    good_cookie = ring_frames[1][1]

    # The first pass holds the session MSDUs
    session = sorted(cookie for cookie, m in msdus.items() if m["ring"] == RING_SESSION)
    got = sorted(c["cookie"] for c in first if c["ring"] == RING_SESSION and c["status"] == ta.TXS_OK)
    if got != session or len(first) != fill:
        report.error(f"first pass: {len(first)} completions, session cookies {got}")

    # No slot is written again before the host consumed the first pass
    for slot, cycles in sorted(writes.items()):
        later = [c for c in cycles[1:] if c < release]
        if later:
            report.error(f"completion slot {slot} written again at cycle {later[0]}, before the "
                         f"host consumed the ring at {release}")

    # The second pass: the failed descriptor, then the good frame, and nothing else
    want = [(0, RING_AC_VO, ta.TXS_FETCH_ERROR, 0, 1, 0),
            (1, RING_AC_VO, ta.TXS_OK, good_cookie, 1, 0)]
    got = [(c["slot"], c["ring"], c["status"], c["cookie"], c["msdus"], c["sn"] if c["status"] else 0)
           for c in second]
    if got != want:
        report.error(f"second pass (slot, ring, status, cookie, msdus, sn) {got}, model {want}")
    untouched = sorted(c["slot"] for c in kept)
    if untouched != list(range(len(second), fill)):
        report.error(f"first-pass slots left {untouched}, want {len(second)} to {fill - 1}")

    # The good frame goes on air once, after the host made room, and the failed one never
    good = [f for f in frames if owner.get(f.body) == good_cookie]
    if len(good) != 1:
        report.error(f"good frame on air {len(good)} times, model once")
    error_written = (writes.get(0) or [0])[-1]
    for f in good:
        report.note(f"good frame in PSDU {f.psdu}, requested {f.request - release} cycles after "
                    f"the host consumed the ring")
        if f.request < release or f.request < error_written:
            report.error(f"good frame requested at cycle {f.request}, before the completion of "
                         f"the failed descriptor was written at {error_written}")
    if any(owner.get(f.body) == error_cookie for f in frames):
        report.error("the frame whose descriptor read failed went on air")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
