#!/usr/bin/env python3
"""Pairwise key rewritten while an A-MPDU of that key is on air"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import tbfiles as tf  # noqa: E402

NAME = "crypto_key_on_air"


def fresh_order(out_dir, name):
    """R-3 after a key write under a started PPDU: the MPDUs that PPDU sent
    empty take the first PNs of the new key, ahead of every later SN."""
    report = cc.Report(name + "_order")
    words = cc.info_words(out_dir)
    station = int(cc.info_value(words, "station"))
    rekey = int(cc.info_value(words, "rekey"))
    info, _ = tf.tx_msdus(out_dir)
    ssn = int(info["ssn"])
    writes = cc.key_writes(out_dir)
    slot = crypto.pairwise_slot(station, cc.TX_KEY_ID)
    new = [w for w in writes if w.slot == slot][1]
    sent = [s for s in cc.sent_data(out_dir, report, writes,
                                    lambda hdr, key_id: crypto.pairwise_slot(station, key_id),
                                    tf.addr_hex(info["peer"]))
            if s.opened is not None]
    on_air = {s.hdr.sn for s in sent if s.psdu.request_cycle < rekey}
    want = cc.check_fresh_order(report, ssn, sent, rekey, new.tx_pn)
    if not want:
        report.error("no MPDU was sent under the new key")
    order = sorted(want, key=cc.sn_order(ssn))
    report.note(f"the started PPDU sent SNs {sorted(on_air)} whole; SNs {order} took new PNs "
                f"{[want[sn] for sn in order]}")
    return report.finish()


if __name__ == "__main__":
    rc = cc.check_key_replace(sys.argv[1], NAME)
    for check in (cc.check_rekey_psdu, fresh_order):
        try:
            rc |= check(sys.argv[1], NAME)
        except (OSError, ValueError, KeyError, IndexError) as exc:
            print(f"{NAME}: ERROR {exc}")
            print(f"FAIL check_{NAME}_{check.__name__}")
            rc = 1
    sys.exit(rc)
