#!/usr/bin/env python3
"""Category ring frames read behind a frame held by a busy medium for longer than
their lifetime plus half the 16-bit stamp range: they complete with TXS_LIFETIME
in ring order and never go on air, and a frame read later goes out as usual"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402

NAME = "tx_life_carry_long"
HELD = 3


# The wait past a lifetime at which a 16-bit microsecond stamp reads as fresh again
STAMP_HALF_US = 32768


def main(out_dir):
    report = ta.Report(NAME)
    words = ta.info_words(out_dir)
    lifetime = baseq.lifetime_us(int(ta.info_value(words, "lifetime_us")))
    set_at = int(ta.info_value(words, "lifetime_cycle"))
    release = int(ta.info_value(words, "release_cycle"))
    ring_number = int(ta.info_value(words, "ring"))
    msdus = ta.queued(out_dir)
    frames, _ = ta.frames_on_air(out_dir, report)
    reads = ta.first_reads(out_dir)
    cpls = ta.completions(out_dir)
    writes = ta.completion_writes(out_dir)
    lifetime_cyc = lifetime * at.CYC_PER_US
    order = sorted(msdus.items(), key=lambda item: item[1]["index"])
    owner = ta.body_owner(msdus)
    index_of = {cookie: m["index"] for cookie, m in order}
    missing = [m["index"] for _, m in order if m["index"] not in reads]
    if missing:
        report.error(f"no descriptor read seen for frames {missing}")
        return report.finish()

    # The held frames must have waited long enough for their stamps to read as fresh
    for index in range(1, HELD):
        waited_us = (release - reads[index]) // at.CYC_PER_US
        if reads[index] > set_at or waited_us <= lifetime + STAMP_HALF_US:
            report.error(f"frame {index} read at cycle {reads[index]}, {waited_us} us before the "
                         f"medium went idle, the case needs a read before the lifetime write at "
                         f"{set_at} and a wait past {lifetime + STAMP_HALF_US} us")
        else:
            report.note(f"frame {index} read {waited_us} us before the medium went idle, "
                        f"lifetime {lifetime} us")

    # Transmissions: the first frame was planned without a lifetime, the others with one
    sent = {}
    for f in frames:
        if f.hdr.fc0 != fr.FC_QOS_DATA:
            continue
        cookie = owner.get(f.body)
        if cookie is None:
            report.error(f"PSDU {f.psdu}: SN {f.hdr.sn} carries no queued frame")
            continue
        index = index_of[cookie]
        sent.setdefault(index, []).append(f)
        if f.hdr.sn != index:
            report.error(f"PSDU {f.psdu}: frame {index} sent with SN {f.hdr.sn}")
        ends = reads[index] + lifetime_cyc
        if index > 0 and f.request > ends + ta.READ_SLACK_CYC:
            report.error(f"PSDU {f.psdu}: frame {index} requested "
                         f"{(f.request - ends) // at.CYC_PER_US} us after its lifetime ended")

    # Completions in ring order: the held frames expired, the first and last acknowledged
    want = []
    for cookie, m in order:
        index = m["index"]
        if index == 0:
            status = ta.TXS_OK if 0 in sent else ta.TXS_LIFETIME
        elif index < HELD:
            status = ta.TXS_LIFETIME
        else:
            status = ta.TXS_OK
        want.append((cookie, status))
    got = [(c["cookie"], c["status"]) for c in cpls]
    if got != want:
        report.error(f"completions {[(f'{c:08x}', s) for c, s in got]}, model "
                     f"{[(f'{c:08x}', s) for c, s in want]}")
    for c in cpls:
        index = index_of.get(c["cookie"])
        if index is None:
            continue
        if c["ring"] != ring_number:
            report.error(f"frame {index}: completion ring {c['ring']}")
        if c["status"] == ta.TXS_LIFETIME and c["slot"] in writes:
            ends = reads[index] + lifetime_cyc
            if writes[c["slot"]][0] < ends - ta.READ_SLACK_CYC:
                report.error(f"frame {index} completed at cycle {writes[c['slot']][0]}, before "
                             f"its lifetime ended at {ends}")
        if c["status"] == ta.TXS_OK and c["retries"] != len(sent.get(index, [])) - 1:
            report.error(f"frame {index}: retries {c['retries']}, "
                         f"{len(sent.get(index, []))} transmissions")
    report.note(f"frames sent {sorted(sent)}, completions {[s for _, s in got]}")
    return report.finish()


if __name__ == "__main__":
    try:
        rc = main(sys.argv[1])
    except (OSError, ValueError, KeyError, IndexError) as exc:
        print(f"{NAME}: ERROR {exc}")
        print(f"FAIL check_{NAME}")
        rc = 1
    sys.exit(rc)
