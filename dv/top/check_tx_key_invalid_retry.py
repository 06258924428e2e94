#!/usr/bin/env python3
"""A CCMP-128 A-MPDU loses its block ack and two of its MPDUs, and its slot is
then written with valid clear: an MPDU on air with its PN never goes out again,
in plaintext or otherwise, and completes with TXS_KEY_REPLACED unless a block
ack reported it, and the MPDUs that never went on air are sent plain and
acknowledged"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

NAME = "tx_key_invalid_retry"


def main(out_dir):
    report = cc.Report(NAME)
    words = cc.info_words(out_dir)
    station = int(cc.info_value(words, "station"))
    rekey = int(cc.info_value(words, "rekey"))
    first_psdu = int(cc.info_value(words, "first_psdu"))
    info, msdus = tf.tx_msdus(out_dir)
    ssn = int(info["ssn"])
    peer = tf.addr_hex(info["peer"])
    writes = cc.key_writes(out_dir)
    slot = crypto.pairwise_slot(station, cc.TX_KEY_ID)
    old = [w for w in writes if w.slot == slot][0]
    bodies = {(ssn + i) % 4096: body for i, (_, _, _, body) in enumerate(msdus)}

    # Sort every data MPDU to the peer by the slot state of its request
    protected = []
    on_air = {}
    plain = {}
    for psdu in tf.tx_psdus(out_dir):
        for offset, mpdu in cc.psdu_mpdus(psdu):
            hdr = fr.parse_header(mpdu)
            if hdr.ftype != 2 or hdr.ra != peer:
                continue
            where = f"PSDU {psdu.index} octet {offset} (SN {hdr.sn})"
            after = psdu.request_cycle >= rekey
            if hdr.sn in on_air and after:
                report.error(f"{where}: on air with PN {on_air[hdr.sn]} before the slot was "
                             f"written invalid, sent again "
                             f"{'protected' if hdr.flags & fr.FLAG_PROTECTED else 'in plaintext'}")
                continue
            if not hdr.flags & fr.FLAG_PROTECTED:
                if not after:
                    report.error(f"{where}: sent plain while the slot was valid")
                if bytes(mpdu[hdr.header_len:-fr.FCS_LEN]) != bodies.get(hdr.sn):
                    report.error(f"{where}: plain body differs from MSDU {hdr.sn}")
                if hdr.sn not in plain and hdr.retry:
                    report.error(f"{where}: first transmission with Retry set")
                plain.setdefault(hdr.sn, []).append(psdu.index)
                continue
            if after:
                report.error(f"{where}: protected after the slot was written invalid")
                continue
            opened = crypto.open_mpdu(writes, slot, mpdu, hdr.header_len, psdu.request_cycle)
            if opened is None or opened.write is not old:
                report.error(f"{where}: the slot's first key does not open it")
                continue
            if opened.body != bodies.get(hdr.sn):
                report.error(f"{where}: body differs from MSDU {hdr.sn}")
            protected.append(cc.Sent(psdu, offset, hdr, mpdu, opened))
            on_air.setdefault(hdr.sn, opened.pn)
    if protected:
        cc.dissect(out_dir, report, protected)
    for sn, sends in cc.by_sn(protected).items():
        cc.check_same_pn(report, sends)
    order = sorted(on_air, key=cc.sn_order(ssn))
    cc.check_pn_run(report, "first key", [cc.by_sn(protected)[sn][0] for sn in order], old.tx_pn)

    # The case needs the first A-MPDU unanswered and no retry before the write
    lost = [int(f[1]) for kind, f in tf.phy_events(out_dir) if kind == "LOST" and len(f) > 1]
    if first_psdu not in lost:
        report.error(f"the block ack of PSDU {first_psdu} was not lost")
    between = [p.index for p in tf.tx_psdus(out_dir) if p.index > first_psdu
               and p.request_cycle < rekey]
    if between:
        report.error(f"PSDUs {between} were requested before the slot write, the case needs none")
    if not on_air:
        report.error("no protected MPDU went on air before the slot write")
    zeros = [(p.index, cc.zero_delimiters(p)) for p in tf.tx_psdus(out_dir)
             if p.request_cycle >= rekey and cc.zero_delimiters(p)]
    report.note(f"SNs {order} on air with PNs {[on_air[sn] for sn in order]} before the write at "
                f"cycle {rekey}, SNs {sorted(plain, key=cc.sn_order(ssn))} sent plain after it, "
                f"zero-length delimiters after it (PSDU, count) {zeros}")

    # SNs that a block ack reaching the block reported
    answered = set()
    lost_resp = set(lost) | {int(f[0]) for kind, f in tf.phy_events(out_dir) if kind == "RESP_LOST"}
    for kind, f in tf.phy_events(out_dir):
        if kind != "PEER_BA" or int(f[0]) in lost_resp:
            continue
        start, bitmap = int(f[2]), int(f[3], 16)
        answered |= {(start + k) % 4096 for k in range(64) if bitmap >> k & 1}
    retried = [sn for sn in on_air if sn not in answered]
    if not retried:
        report.error("the peer acknowledged every SN that was on air, the case needs a retry")

    # Completions: each SN once, replaced if it was on air with its PN and never acknowledged
    seen = {}
    for c in cc.tx_completions(out_dir):
        seen.setdefault(c["sn"], []).append(c["status"])
    for sn in sorted(bodies, key=cc.sn_order(ssn)):
        want = [cc.TXS_KEY_REPLACED] if sn in retried else [cc.TXS_OK]
        if seen.get(sn) != want:
            report.error(f"SN {sn}: completions {seen.get(sn)}, model {want}")
        if sn not in on_air and sn not in plain:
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
