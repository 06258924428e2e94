#!/usr/bin/env python3
"""Check category ring frames against the ring's lifetime, in ring order, with the ring model"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402


def main(out_dir):
    report = ta.Report("tx_ring_lifetime")
    try:
        words = ta.info_words(out_dir)
        lifetime = baseq.lifetime_us(int(ta.info_value(words, "lifetime_us")))
        limit = int(ta.info_value(words, "retry_limit"))
        ring_number = int(ta.info_value(words, "ring"))
        lost_at = words.index("lost")
        lost = [int(w) for w in words[lost_at + 1:lost_at + 3]]
        msdus = ta.queued(out_dir)
        frames, _ = ta.frames_on_air(out_dir, report)
        reads = ta.first_reads(out_dir)
        cpls = ta.completions(out_dir)
        writes = ta.completion_writes(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    lifetime_cyc = lifetime * at.CYC_PER_US

    # Queued frames in ring order, each taking the next SN of its flow
    order = sorted(msdus.items(), key=lambda item: item[1]["index"])
    owner = ta.body_owner(msdus)
    index_of = {cookie: m["index"] for cookie, m in order}
    report.note(f"{len(order)} frames on ring {ring_number}, SNs {lost} lost at the peer, "
                f"lifetime {lifetime} us, retry limit {limit}")

    # Build the ring model from the first descriptor reads
    ring = baseq.RingOriginator(limit)
    for cookie, m in order:
        if m["index"] not in reads:
            report.error(f"no descriptor read seen for frame {m['index']}")
            return report.finish()
        ring.add(cookie, reads[m["index"]] + lifetime_cyc)

    # Replay every transmission through the model. A later frame may go only once the frame
    # ahead of it is done, which for an unanswered frame means its lifetime has ended.
    for f in frames:
        if f.hdr.fc0 != fr.FC_QOS_DATA:
            continue
        cookie = owner.get(f.body)
        if cookie is None:
            report.error(f"PSDU {f.psdu}: SN {f.hdr.sn} carries no queued frame")
            continue
        index = index_of[cookie]
        if f.hdr.sn != index:
            report.error(f"PSDU {f.psdu}: frame {index} sent with SN {f.hdr.sn}")
        while ring.head() is not None and ring.head().cookie != cookie:
            if not ring.expired(f.request):
                report.error(f"PSDU {f.psdu}: frame {index} sent while frame "
                             f"{index_of[ring.head().cookie]} waits inside its lifetime")
                break
            ring.expire()
        head = ring.head()
        if head is None or head.cookie != cookie:
            report.error(f"PSDU {f.psdu}: frame {index} sent again after it was done")
            continue
        if f.request > head.expiry + ta.READ_SLACK_CYC:
            report.error(f"PSDU {f.psdu}: frame {index} requested {f.request - head.expiry} "
                         f"cycles after its lifetime ended")
        ring.sent(acked=f.hdr.sn not in lost)
    while ring.head() is not None:
        ring.expire()
    want = ring.take_completions()

    # The completion ring holds the model's completions in ring order
    got = [(c["cookie"], c["status"], c["retries"]) for c in cpls]
    model = [(c.cookie, c.status, c.retries) for c in want]
    if got != model:
        report.error(f"completions {got}, model {model}")
    for c in cpls:
        index = index_of.get(c["cookie"])
        if index is None:
            report.error(f"completion slot {c['slot']} names cookie {c['cookie']:#x}")
            continue
        if c["sn"] != index or c["ring"] != ring_number:
            report.error(f"frame {index}: completion SN {c['sn']} ring {c['ring']}")
        if c["status"] == ta.TXS_LIFETIME and c["slot"] in writes:
            ends = reads[index] + lifetime_cyc
            if writes[c["slot"]][0] < ends - ta.READ_SLACK_CYC:
                report.error(f"frame {index} completed at cycle {writes[c['slot']][0]}, before "
                             f"its lifetime ended at {ends}")
    for sn in lost:
        sends = [f for f in frames if f.hdr.fc0 == fr.FC_QOS_DATA and f.hdr.sn == sn]
        report.note(f"SN {sn}: {len(sends)} transmissions, descriptor read at "
                    f"{reads.get(sn)}, lifetime ends at {reads.get(sn, 0) + lifetime_cyc}")
    report.note(f"{len(cpls)} completions match the ring model")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
