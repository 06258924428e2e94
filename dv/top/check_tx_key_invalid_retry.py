#!/usr/bin/env python3
"""Session A-MPDUs under CCMP-128 lose their block ack and two MPDUs each, and the
slot is then written with valid clear, once while the retry waits behind a busy
medium and once inside the response timeout: an MPDU on air with its PN never
goes out again under another slot state, in plaintext or under another key, and
completes with TXS_KEY_REPLACED unless a block ack reported it, without a place
in any PPDU after the write, and an MPDU never on air takes the slot state of the
plan that sends it"""

import itertools
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402
from model import trafficcheck as tc  # noqa: E402

NAME = "tx_key_invalid_retry"
QOS_HEADER = 26
CCMP_OCTETS = 16


def subframe_octets(body_len, protected):
    """Delimiter, QoS data MPDU and padding of one MSDU, with the CCMP-128 octets or not."""
    mpdu = QOS_HEADER + body_len + fr.FCS_LEN + (CCMP_OCTETS if protected else 0)
    return fr.DELIM_LEN + mpdu + (-mpdu % 4)


def check_no_place(report, psdus, rekey, replaced, bodies):
    """A session retry on air with a PN that its slot no longer holds is completed
    without being planned, so no zero-length run after the write has the size of
    such retries, sized plain or protected."""
    sizes = {}
    for protected in (False, True):
        for k in range(1, len(replaced) + 1):
            for sns in itertools.combinations(replaced, k):
                total = sum(subframe_octets(len(bodies[sn]), protected) for sn in sns)
                sizes.setdefault(total, (sns, protected))
    for psdu in psdus:
        if psdu.request_cycle < rekey or psdu.rate.fmt == 0:
            continue
        items, _ = tc.walk_vht(psdu, report)
        for item in items:
            if item[0] == "late" and 4 * item[2] in sizes:
                sns, protected = sizes[4 * item[2]]
                report.error(f"PSDU {psdu.index}: {item[2]} zero-length delimiters at octet "
                             f"{item[1]}, the subframes of SNs {list(sns)} sized "
                             f"{'protected' if protected else 'plain'}, so a retry whose PN its "
                             f"slot no longer holds took a place in a PPDU after the write")


def main(out_dir):
    report = cc.Report(NAME)
    words = cc.info_words(out_dir)
    station = int(cc.info_value(words, "station"))
    info, msdus = tf.tx_msdus(out_dir)
    ssn = int(info["ssn"])
    peer = tf.addr_hex(info["peer"])
    writes = cc.key_writes(out_dir)
    slot = crypto.pairwise_slot(station, cc.TX_KEY_ID)
    slot_writes = [w for w in writes if w.slot == slot]
    bodies = {(ssn + i) % 4096: body for i, (_, _, _, body) in enumerate(msdus)}
    psdus = tf.tx_psdus(out_dir)
    state_at = cc.slot_state(slot_writes)

    # Every data MPDU to the peer against the slot state of its request
    protected = []
    first_pn = {}
    plain = {}
    for psdu in psdus:
        state = state_at(psdu.request_cycle)
        for offset, mpdu in cc.psdu_mpdus(psdu):
            hdr = fr.parse_header(mpdu)
            if hdr.ftype != 2 or hdr.ra != peer:
                continue
            where = f"PSDU {psdu.index} octet {offset} (SN {hdr.sn})"
            if hdr.sn in first_pn and first_pn[hdr.sn][0] is not state:
                report.error(f"{where}: on air with PN {first_pn[hdr.sn][1]} under the write at "
                             f"cycle {first_pn[hdr.sn][0].cycle}, sent again "
                             f"{'protected' if hdr.flags & fr.FLAG_PROTECTED else 'in plaintext'} "
                             f"under the write at cycle {state.cycle}")
                continue
            is_plain, opened = cc.check_slot_mpdu(report, where, psdu, mpdu, hdr, state, writes,
                                                  slot, bodies)
            if is_plain:
                if hdr.sn not in plain and hdr.retry:
                    report.error(f"{where}: first transmission with Retry set")
                plain.setdefault(hdr.sn, []).append(psdu.index)
                continue
            if opened is None:
                continue
            protected.append(cc.Sent(psdu, offset, hdr, mpdu, opened))
            first_pn.setdefault(hdr.sn, (state, opened.pn))
    if protected:
        cc.dissect(out_dir, report, protected)
    sends = cc.by_sn(protected)
    for sn, runs in sends.items():
        cc.check_same_pn(report, runs)
    for write in slot_writes:
        if write.valid:
            firsts = sorted((sn for sn in first_pn if first_pn[sn][0] is write),
                            key=cc.sn_order(ssn))
            cc.check_pn_run(report, f"key written at cycle {write.cycle}",
                            [sends[sn][0] for sn in firsts], write.tx_pn)

    # SNs that a block ack reaching the block reported
    events = tf.phy_events(out_dir)
    lost = {int(f[1]) for kind, f in events if kind == "LOST" and len(f) > 1}
    lost |= {int(f[0]) for kind, f in events if kind == "RESP_LOST"}
    answered = set()
    for kind, f in events:
        if kind != "PEER_BA" or int(f[0]) in lost:
            continue
        start, bitmap = int(f[2]), int(f[3], 16)
        answered |= {(start + k) % 4096 for k in range(64) if bitmap >> k & 1}
    replaced = sorted((sn for sn in first_pn if sn not in answered), key=cc.sn_order(ssn))

    # Each phase needs its block ack lost, no retry before the write and an SN to retry
    for first, rekey in cc.rekey_phases(out_dir):
        if first not in lost:
            report.error(f"the block ack of PSDU {first} was not lost")
        between = [p.index for p in psdus if first < p.index and p.request_cycle < rekey]
        if between:
            report.error(f"PSDUs {between} were requested before the write at cycle {rekey}, "
                         f"the case needs none")
        held = [p for p in psdus if p.index == first]
        phase_state = state_at(held[0].request_cycle) if held else None
        in_phase = [sn for sn in replaced if first_pn[sn][0] is phase_state]
        if not in_phase:
            report.error(f"no SN of PSDU {first} was left to retry at the write at cycle {rekey}")
        zeros = [(p.index, cc.zero_delimiters(p)) for p in psdus
                 if p.request_cycle >= rekey and cc.zero_delimiters(p)]
        report.note(f"PSDU {first}: SNs {in_phase} left to retry at the write at cycle {rekey}, "
                    f"zero-length delimiters after it (PSDU, count) {zeros}")
        check_no_place(report, psdus, rekey, in_phase, bodies)
    report.note(f"SNs {sorted(first_pn, key=cc.sn_order(ssn))} on air with a PN, SNs "
                f"{sorted(plain, key=cc.sn_order(ssn))} sent plain")

    # Completions: each SN once, replaced if it was on air with its PN and never acknowledged
    seen = {}
    for c in cc.tx_completions(out_dir):
        seen.setdefault(c["sn"], []).append(c["status"])
    for sn in sorted(bodies, key=cc.sn_order(ssn)):
        want = [cc.TXS_KEY_REPLACED] if sn in replaced else [cc.TXS_OK]
        if seen.get(sn) != want:
            report.error(f"SN {sn}: completions {seen.get(sn)}, model {want}")
        if sn not in first_pn and sn not in plain:
            report.error(f"SN {sn} never went on air")
    for sn in set(seen) - set(bodies):
        report.error(f"completion for SN {sn}, which was never queued")
    return report.finish()


if __name__ == "__main__":
    try:
        rc = main(sys.argv[1])
    except (OSError, ValueError, KeyError, IndexError) as exc:
        print(f"{NAME}: ERROR {exc}")
        print(f"FAIL check_{NAME}")
        rc = 1
    sys.exit(rc)
