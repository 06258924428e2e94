#!/usr/bin/env python3
"""Check two sessions whose station goes silent, and a third whose station keeps answering"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402

SILENT_RINGS = (4, 5)
BUSY_RING = 6

# The busy session may lose at most 10% of its MSDU rate after the silence,
# less one A-MPDU for the granularity of a window
RATE_TOLERANCE = 0.10


def main(out_dir):
    report = ta.Report("tx_silent_peers")
    try:
        words = ta.info_words(out_dir)
        silence = int(ta.info_value(words, "tsf_silence"))
        done = int(ta.info_value(words, "tsf_done"))
        bound = int(ta.info_value(words, "bound_us"))
        window = int(ta.info_value(words, "window_us"))
        max_mpdus = int(ta.info_value(words, "max_mpdus"))
        msdus = ta.queued(out_dir)
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    by_cookie = {}
    for c in cpls:
        by_cookie.setdefault(c["cookie"], []).append(c)
    for cookie, entries in by_cookie.items():
        if len(entries) > 1:
            report.error(f"cookie {cookie:08x} completed {len(entries)} times")
        if cookie not in msdus:
            report.error(f"completion of cookie {cookie:08x}, which was never queued")

    # Silent sessions: every MSDU once, dropped at the retry limit within the bound
    for ring in SILENT_RINGS:
        queued = {cookie: m for cookie, m in msdus.items() if m["ring"] == ring}
        acked = dropped = 0
        for cookie, m in sorted(queued.items()):
            entries = by_cookie.get(cookie, [])
            if not entries:
                report.error(f"ring {ring} MSDU {m['index']}: no completion")
                continue
            c = entries[0]
            if c["ring"] != ring or c["sn"] != m["index"]:
                report.error(f"ring {ring} MSDU {m['index']}: completion ring {c['ring']} SN {c['sn']}")
            if c["status"] == ta.TXS_OK:
                acked += 1
            elif c["status"] == ta.TXS_RETRY_LIMIT:
                dropped += 1
            else:
                report.error(f"ring {ring} MSDU {m['index']}: status {c['status']}")
            if c["tsf"] > silence + bound:
                report.error(f"ring {ring} MSDU {m['index']} completed {c['tsf'] - silence} us "
                             f"after the silence, bound {bound} us")
        report.note(f"ring {ring}: {acked} acknowledged, {dropped} dropped at the retry limit")
        if not dropped:
            report.error(f"ring {ring}: nothing dropped, so the silence did not hit this session")

    # Busy session: acknowledged throughout, and no slower once the silent ones are done
    busy = [c for c in cpls if c["ring"] == BUSY_RING]
    bad = [c for c in busy if c["status"] != ta.TXS_OK]
    if bad:
        report.error(f"busy session: {len(bad)} completions not acknowledged")
    before = sum(1 for c in busy if silence - window <= c["tsf"] < silence)
    after = sum(1 for c in busy if done <= c["tsf"] < done + window)
    floor = (1 - RATE_TOLERANCE) * before - max_mpdus
    report.note(f"busy session: {before} MSDUs in the {window} us before the silence, {after} in "
                f"the {window} us after the silent sessions drained ({done - silence} us after "
                f"the silence), floor {floor:.1f}")
    if after < floor:
        report.error(f"busy session rate fell from {before} to {after} MSDUs per {window} us")
    if before == 0:
        report.error("busy session completed nothing before the silence")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
