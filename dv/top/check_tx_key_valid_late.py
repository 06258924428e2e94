#!/usr/bin/env python3
"""MPDUs planned plain that went out only as zero-length delimiters before their
slot became valid: they are sent protected under the new key with fresh PNs in
SN order, without Retry, and are never completed with TXS_KEY_REPLACED"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

NAME = "tx_key_valid_late"
LATE_SNS = [1, 2]


def late_case(out_dir):
    """The late SNs were not on air before the write, their PPDU carried zero-length
    delimiters, and each went out once after it with Retry clear and retries 0."""
    report = cc.Report(NAME + "_late")
    words = cc.info_words(out_dir)
    rekey = int(cc.info_value(words, "rekey"))
    first_psdu = int(cc.info_value(words, "first_psdu"))
    info, _ = tf.tx_msdus(out_dir)
    peer = tf.addr_hex(info["peer"])
    psdus = tf.tx_psdus(out_dir)
    sends = {}
    for psdu in psdus:
        for offset, mpdu in cc.psdu_mpdus(psdu):
            hdr = fr.parse_header(mpdu)
            if hdr.ftype == 2 and hdr.ra == peer:
                sends.setdefault(hdr.sn, []).append((psdu, hdr))
    first = [p for p in psdus if p.index == first_psdu]
    if not first or cc.zero_delimiters(first[0]) == 0:
        report.error(f"PSDU {first_psdu} carries no zero-length delimiters, the case needs them")
    between = [p.index for p in psdus if first_psdu < p.index and p.request_cycle < rekey]
    if between:
        report.error(f"PSDUs {between} were requested before the key write, the case needs none")
    for sn in LATE_SNS:
        early = [p.index for p, _ in sends.get(sn, []) if p.request_cycle < rekey]
        if early:
            report.error(f"SN {sn} went on air in PSDUs {early} before the key write, the case "
                         f"needs it late")
        if sn in sends and sends[sn][0][1].retry:
            report.error(f"SN {sn}: first transmission, PSDU {sends[sn][0][0].index}, with Retry set")
    for c in cc.tx_completions(out_dir):
        count = len(sends.get(c["sn"], []))
        if c["status"] == cc.TXS_KEY_REPLACED:
            report.error(f"SN {c['sn']}: completed with TXS_KEY_REPLACED")
        if count and c["retries"] != min(count - 1, 15):
            report.error(f"SN {c['sn']}: retries {c['retries']}, model {count - 1} "
                         f"({count} transmissions)")
    report.note(f"late SNs {LATE_SNS} sent after the key write at cycle {rekey} in PSDUs "
                f"{[[p.index for p, _ in sends.get(sn, [])] for sn in LATE_SNS]}")
    return report.finish()


if __name__ == "__main__":
    try:
        rc = cc.check_key_plain(sys.argv[1], NAME)
        rc |= late_case(sys.argv[1])
    except (OSError, ValueError, KeyError, IndexError) as exc:
        print(f"{NAME}: ERROR {exc}")
        print(f"FAIL check_{NAME}")
        rc = 1
    sys.exit(rc)
