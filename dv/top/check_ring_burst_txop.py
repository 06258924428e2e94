#!/usr/bin/env python3
"""Check a burst of category ring frames: ring order, SIFS continuations after
each ACK, the TXOP limit, and a lost ACK retried before the next frame"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402

RING_AC_VO = 3
BASIC_RATES = 0x15


def main(out_dir, name="ring_burst_txop"):
    report = ta.Report(name)
    try:
        words = ta.info_words(out_dir)
        txop_cyc = int(ta.info_value(words, "txop_us")) * at.CYC_PER_US
        lost_ack = int(ta.info_value(words, "lost_ack"))
        msdus = ta.queued(out_dir)
        frames, psdus = ta.frames_on_air(out_dir, report)
        ack_ends = [e[0] for e in ta.events(out_dir, "RXEND")]
        lost = [e[1] for e in ta.events(out_dir, "LOST") if len(e) > 1]
        cpls = ta.completions(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    owner = ta.body_owner(msdus)
    order = sorted(msdus, key=lambda c: msdus[c]["index"])

    # Model: ring order, the frame whose ACK is lost sent twice in a row
    want = []
    for k, cookie in enumerate(order):
        want.append(cookie)
        if k + 1 == lost_ack:
            want.append(cookie)

    # Frames on air, one MPDU per PSDU
    sent = []
    for f in frames:
        if f.hdr.fc0 != fr.FC_QOS_DATA:
            report.error(f"PSDU {f.psdu}: frame control {f.hdr.fc0:02x}, want QoS data")
            continue
        if sum(1 for g in frames if g.psdu == f.psdu) != 1:
            report.error(f"PSDU {f.psdu} carries more than one MPDU")
        sent.append(f)
    cookies = [owner.get(f.body) for f in sent]
    if cookies != want:
        report.error(f"frames on air {[f'{c:08x}' if c else None for c in cookies]}, "
                     f"model {[f'{c:08x}' for c in want]}")

    # Timing: each frame after an ACK starts SIFS after that ACK ends, in the same TXOP
    ack_time = at.ack_cycles(at.response_rate(psdus[0].rate, BASIC_RATES)) if psdus else 0
    prev_ack = None
    txops = []
    for k, f in enumerate(sent):
        ack = [end for end in ack_ends if f.end < end <= f.end + at.SIFS_CYC + ack_time + 64]
        f_ack = ack[0] if ack else None
        if f.psdu in lost and f_ack is not None:
            report.error(f"PSDU {f.psdu}: the peer lost its ACK, yet an ACK ended at {f_ack}")
        if f.psdu not in lost and f_ack is None:
            report.error(f"PSDU {f.psdu}: no ACK from the peer")
        retry_want = k > 0 and cookies[k] == cookies[k - 1]
        if f.hdr.retry != retry_want:
            report.error(f"PSDU {f.psdu}: Retry {int(f.hdr.retry)}, model {int(retry_want)}")
        if prev_ack is None:
            if f.sifs_start:
                report.error(f"PSDU {f.psdu} starts a TXOP with sifs_start set")
            txops.append([f.preamble, f_ack or f.end])
        else:
            gap = f.preamble - prev_ack
            report.note(f"PSDU {f.psdu}: preamble {gap} cycles after the previous ACK ended")
            if not f.sifs_start or gap != at.SIFS_CYC:
                report.error(f"PSDU {f.psdu}: sifs_start {int(f.sifs_start)}, preamble {gap} cycles "
                             f"after the previous ACK, want a continuation at {at.SIFS_CYC}")
            txops[-1][1] = f_ack or f.end
        prev_ack = f_ack
    want_txops = 2 if lost_ack else 1
    if len(txops) != want_txops:
        report.error(f"{len(txops)} TXOPs, model {want_txops}")
    for start, end in txops:
        report.note(f"TXOP of {(end - start) / at.CYC_PER_US:.1f} us, limit "
                    f"{txop_cyc // at.CYC_PER_US} us")
        if end - start > txop_cyc:
            report.error(f"TXOP from {start} to {end} is {end - start} cycles, limit {txop_cyc}")

    # Completions in ring order, the lost ACK charged once
    got = [(c["cookie"], c["status"], c["retries"], c["ring"]) for c in cpls]
    model = [(c, ta.TXS_OK, 1 if k + 1 == lost_ack else 0, RING_AC_VO) for k, c in enumerate(order)]
    if got != model:
        report.error(f"completions {got}, model {model}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
