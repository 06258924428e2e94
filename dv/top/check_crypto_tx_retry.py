#!/usr/bin/env python3
"""Retries under pairwise key ID 1: same PN, same sealed body, Retry set"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import tbfiles as tf  # noqa: E402

KEY_ID = 1


def main(out_dir):
    report = cc.Report("crypto_tx_retry")
    words = cc.info_words(out_dir)
    station = int(cc.info_value(words, "station"))
    info, msdus = tf.tx_msdus(out_dir)
    ssn = int(info["ssn"])
    writes = cc.key_writes(out_dir)
    slot = crypto.pairwise_slot(station, KEY_ID)
    first_pn = [w for w in writes if w.slot == slot][0].tx_pn
    report.note(f"slot {slot}, first PN {first_pn}")
    sent = cc.sent_data(out_dir, report, writes,
                        lambda hdr, key_id: crypto.pairwise_slot(station, key_id),
                        tf.addr_hex(info["peer"]))
    sent = [s for s in sent if s.opened is not None]
    for s in sent:
        if s.opened.key_id != KEY_ID:
            report.error(f"{s.where}: key ID {s.opened.key_id}, station entry {KEY_ID}")

    # Each SN keeps its first PN, and its sealed octets do not change
    sends = cc.by_sn(sent)
    order = sorted(sends, key=cc.sn_order(ssn))
    for k, sn in enumerate(order):
        if sends[sn][0].opened.pn != first_pn + k:
            report.error(f"SN {sn}: PN {sends[sn][0].opened.pn}, model {first_pn + k}")
        cc.check_same_pn(report, sends[sn])
        hdr_len = sends[sn][0].hdr.header_len
        for again in sends[sn][1:]:
            if again.mpdu[hdr_len:-4] != sends[sn][0].mpdu[hdr_len:-4]:
                report.error(f"{again.where}: sealed octets differ from the first transmission")
    retried = [sn for sn in order if len(sends[sn]) > 1]
    dropped = sorted(int(f[1]) for kind, f in tf.phy_events(out_dir) if kind == "PEER_DROP")
    if sorted(retried) != dropped:
        report.error(f"SNs sent again {retried}, the peer lost {dropped}")
    report.note(f"{len(order)} MPDUs, PNs {first_pn} to {first_pn + len(order) - 1}, "
                f"SNs {retried} sent again with their first PN")

    # MSDUs delivered in order and acknowledged
    got = []
    for sn in order:
        got.append(sends[sn][0].opened.body)
    if got != [body for _, _, _, body in msdus]:
        report.error(f"{len(got)} bodies opened, {len(msdus)} queued, not equal in order")
    cpls = cc.tx_completions(out_dir)
    bad = [c for c in cpls if c["status"] != cc.TXS_OK]
    if len(cpls) != len(msdus) or bad:
        report.error(f"{len(cpls)} completions, {len(bad)} not TXS_OK, want {len(msdus)} TXS_OK")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
