#!/usr/bin/env python3
"""Check group frames whose buffer reads fail on a VHT and a non-HT category ring"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import trafficcheck as tc  # noqa: E402

TXS_GROUP_SENT = 7


def ring_model(vht, limit):
    """PSDUs of one ring in send order ("empty" or a slot), and its completions. Slot 0 fails
    its first read, slot 1 every read and slot 2 none. A failed read costs one attempt against
    the short limit and goes as zero-length delimiters in a VHT PPDU, while a non-HT PPDU is not
    started for it. Only a frame on air completes with TXS_GROUP_SENT. The VHT ring has a
    unicast slot 3, which the peer acknowledges."""
    psdus = []
    psdus += ["empty"] if vht else []
    psdus += [0]
    psdus += ["empty"] * limit if vht else []
    psdus += [2, 3] if vht else [2]
    cpls = [(0, TXS_GROUP_SENT), (1, ta.TXS_FETCH_ERROR), (2, TXS_GROUP_SENT)]
    cpls += [(3, ta.TXS_OK)] if vht else []
    return psdus, cpls


def main(out_dir):
    report = ta.Report("tx_group_empty")
    try:
        words = ta.info_words(out_dir)
        limit = int(ta.info_value(words, "retry_limit"))
        rings = {int(ta.info_value(words, "vht_ring")): True,
                 int(ta.info_value(words, "nonht_ring")): False}
        late_starts = int(ta.info_value(words, "late_starts"))
        msdus = ta.queued(out_dir)
        frames, psdus = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError, TypeError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    owner = ta.body_owner(msdus)
    slot_of = {cookie: m["index"] for cookie, m in msdus.items()}
    ring_of = {cookie: m["ring"] for cookie, m in msdus.items()}

    # Every frame on air is a queued frame sent once without Retry. A group frame solicits no
    # response and carries Duration 0, and the unicast one solicits an ACK.
    for f in frames:
        cookie = owner.get(f.body)
        if cookie is None:
            report.error(f"PSDU {f.psdu} carries no queued frame")
            continue
        group = slot_of[cookie] < 3
        if group and f.hdr.ra != fr.BROADCAST:
            report.error(f"PSDU {f.psdu}: RA {f.hdr.ra.hex()}, model the broadcast address")
        if f.hdr.retry:
            report.error(f"PSDU {f.psdu}: Retry set, the frame was never on air before")
        if group and f.hdr.duration != 0:
            report.error(f"PSDU {f.psdu}: Duration {f.hdr.duration}, model 0")
        if not group and f.hdr.duration == 0:
            report.error(f"PSDU {f.psdu}: unicast frame with Duration 0")

    # Name each PSDU by the frame it carries, or as zero-length delimiters only
    seen = {ring: [] for ring in rings}
    by_psdu = {f.psdu: owner.get(f.body) for f in frames}
    for p in psdus:
        vht = p.rate.fmt != at.FMT_NON_HT
        ring = next((r for r, v in rings.items() if v == vht), None)
        cookie = by_psdu.get(p.index)
        if cookie is not None:
            seen[ring].append(slot_of[cookie])
            if ring_of[cookie] != ring:
                report.error(f"PSDU {p.index} carries a frame of ring {ring_of[cookie]} at the "
                             f"rate of ring {ring}")
        elif vht:
            items, _ = tc.walk_vht(p, report)
            if any(i[0] == "mpdu" for i in items) or not any(i[0] == "late" for i in items):
                report.error(f"PSDU {p.index} holds neither a frame nor zero-length delimiters")
            seen[ring].append("empty")
        else:
            seen[ring].append("empty")
            report.error(f"PSDU {p.index}: a non-HT PPDU was started without its frame")

    # Compare each ring with the model
    for ring, vht in rings.items():
        want_psdus, want_cpls = ring_model(vht, limit)
        report.note(f"ring {ring} ({'VHT' if vht else 'non-HT'}): PSDUs {seen[ring]}")
        if seen[ring] != want_psdus:
            report.error(f"ring {ring}: PSDUs {seen[ring]}, model {want_psdus}")
        got = [(slot_of.get(c["cookie"]), c["status"], c["retries"], c["msdus"])
               for c in cpls if c["ring"] == ring]
        model = [(slot, status, 0, 1) for slot, status in want_cpls]
        if got != model:
            report.error(f"ring {ring}: completions (slot, status, retries, msdus) {got}, "
                         f"model {model}")
        once = int(ta.info_value(words, f"ring{ring}_once_reads"))
        always = int(ta.info_value(words, f"ring{ring}_always_reads"))
        if once != 1 or always != limit:
            report.error(f"ring {ring}: {once} failed reads of slot 0 and {always} of slot 1, "
                         f"model 1 and {limit}")
    if len(cpls) != 7:
        report.error(f"{len(cpls)} completions, model 7")
    if late_starts != 0:
        report.error(f"CNT_LATE_START {late_starts}, model 0")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
