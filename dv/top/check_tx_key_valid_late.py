#!/usr/bin/env python3
"""Session MPDUs planned plain that never went on air before their slot became
valid, once after their PPDU and once while it was on air with their buffers
still being read: each is sent protected under the new key with a fresh PN in
SN order and Retry clear, and none is completed with TXS_KEY_REPLACED"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

NAME = "tx_key_valid_late"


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
    plain = {}
    sends = {}
    for psdu in psdus:
        state = state_at(psdu.request_cycle)
        for offset, mpdu in cc.psdu_mpdus(psdu):
            hdr = fr.parse_header(mpdu)
            if hdr.ftype != 2 or hdr.ra != peer:
                continue
            where = f"PSDU {psdu.index} octet {offset} (SN {hdr.sn})"
            if hdr.sn not in sends and hdr.retry:
                report.error(f"{where}: first transmission with Retry set")
            sends.setdefault(hdr.sn, []).append(psdu.index)
            is_plain, opened = cc.check_slot_mpdu(report, where, psdu, mpdu, hdr, state, writes,
                                                  slot, bodies)
            if is_plain:
                plain.setdefault(hdr.sn, []).append(psdu.index)
                continue
            if opened is None:
                continue
            protected.append(cc.Sent(psdu, offset, hdr, mpdu, opened))
    if protected:
        cc.dissect(out_dir, report, protected)
    for sn, runs in cc.by_sn(protected).items():
        cc.check_same_pn(report, runs)

    # Each phase: SNs of its first PSDU never on air before the write, then fresh PNs
    for first, rekey in cc.rekey_phases(out_dir):
        held = [p for p in psdus if p.index == first]
        if not held or cc.zero_delimiters(held[0]) == 0:
            report.error(f"PSDU {first} carries no zero-length delimiters, the case needs them")
        write = state_at(rekey)
        if write is None or not write.valid:
            report.error(f"no valid key written at cycle {rekey}")
            continue
        under = [s for s in protected if s.opened.write is write]
        want = cc.check_fresh_order(report, ssn, under, rekey, write.tx_pn)
        between = [p.index for p in psdus if first < p.index and p.request_cycle < rekey]
        if between:
            report.error(f"PSDUs {between} were requested before the write at cycle {rekey}, "
                         f"the case needs none")
        if not want:
            report.error(f"no SN went out under the key written at cycle {rekey}")
        report.note(f"write at cycle {rekey}: SNs {sorted(want, key=cc.sn_order(ssn))} took PNs "
                    f"{[want[sn] for sn in sorted(want, key=cc.sn_order(ssn))]}")
    missing = sorted(set(bodies) - set(sends), key=cc.sn_order(ssn))
    if missing:
        report.error(f"SNs {missing} never went on air")
    report.note(f"SNs {sorted(plain, key=cc.sn_order(ssn))} sent plain, "
                f"{sorted(cc.by_sn(protected), key=cc.sn_order(ssn))} protected")

    # Completions: every SN once, acknowledged, retries counting its transmissions
    seen = {}
    for c in cc.tx_completions(out_dir):
        seen.setdefault(c["sn"], []).append(c)
    for sn in sorted(bodies, key=cc.sn_order(ssn)):
        statuses = [c["status"] for c in seen.get(sn, [])]
        if statuses != [cc.TXS_OK]:
            report.error(f"SN {sn}: completions {statuses}, model {[cc.TXS_OK]}")
            continue
        count = len(sends.get(sn, []))
        if count and seen[sn][0]["retries"] != min(count - 1, 15):
            report.error(f"SN {sn}: retries {seen[sn][0]['retries']}, model {count - 1} "
                         f"({count} transmissions)")
    return report.finish()


if __name__ == "__main__":
    try:
        rc = main(sys.argv[1])
    except (OSError, ValueError, KeyError, IndexError) as exc:
        print(f"{NAME}: ERROR {exc}")
        print(f"FAIL check_{NAME}")
        rc = 1
    sys.exit(rc)
