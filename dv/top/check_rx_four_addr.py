#!/usr/bin/env python3
"""Four-address data: session MPDUs delivered in order, a single one outside the session, group dropped"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import baseq as bq  # noqa: E402
from model import counters as cm  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import frames as fr  # noqa: E402
from model import kindscheck as kc  # noqa: E402
from model import tbfiles as tf  # noqa: E402

STATION = 1
TID = 6


def main(out_dir):
    report = cc.Report("rx_four_addr")
    words = cc.info_words(out_dir)
    mac = tf.addr_hex(cc.info_value(words, "mac"))
    peer = tf.addr_hex(cc.info_value(words, "peer"))
    mpdus = kc.sent(out_dir)
    cpls = cc.rx_completions(out_dir)
    buffers = cc.rx_buffers(out_dir)
    want = cm.Counters()

    # The session MPDUs go through the recipient model, the single one is delivered as it drains,
    # and group data with To DS and From DS set carries no BSSID and is dropped
    recipient = bq.Recipient(ssn=0)
    expected = []
    for m in mpdus:
        if m["label"] == "session":
            if recipient.commit(m["sn"]) == bq.STORE:
                recipient.drain_result(m["sn"])
        elif m["label"] == "single":
            expected.append((m, 0, None))
    released = [r.sn for r in recipient.take_released() if r.status == bq.RXS_OK]
    session = [m for m in mpdus if m["label"] == "session"]
    expected = [(m, 1, TID) for sn in released for m in session if m["sn"] == sn] + expected
    got = [(c["in_session"], c["sn"]) for c in cpls]
    model = [(in_session, m["sn"]) for m, in_session, _ in expected]
    if sorted(got) != sorted(model):
        report.error(f"completions (in_session, SN) {got}, model {model}")
    by_key = {(c["in_session"], c["sn"]): c for c in cpls}
    for m, in_session, tid in expected:
        cpl = by_key.get((in_session, m["sn"]))
        if cpl is None:
            continue
        kc.compare_completion(report, cpl, m, bq.RXS_OK, STATION, tid, in_session, buffers, False)
        want.station(STATION, "RX_MPDUS")
        want.station(STATION, "RX_OCTETS", len(m["plain"]))
    session_order = [c["sn"] for c in cpls if c["in_session"]]
    if session_order != released:
        report.error(f"session completions in SN order {session_order}, model {released}")

    # Responses: a block ack for the A-MPDU, an ACK for the single MPDU, nothing for group data
    ssn, bitmap = recipient.bitmap()
    responses = [p for p in tf.tx_psdus(out_dir) if p.sifs_start]
    kinds = [p.data[0] for p in responses]
    if kinds != [fr.FC_BA, fr.FC_ACK]:
        report.error(f"responses {[hex(k) for k in kinds]}, model block ack then ACK")
    elif responses[0].data != fr.block_ack(peer, mac, TID, 0, 0x3F):
        report.error(f"block ack {responses[0].data.hex()}, model SSN 0 bitmap 3f to the peer")
    report.note(f"recipient model ends at SSN {ssn} bitmap {bitmap:016x}, released {released}")
    want.add("CNT_BA_SENT")
    want.add("CNT_ACK_SENT")
    kc.compare_counters(report, out_dir, want.values,
                        {"CNT_BA_SENT", "CNT_ACK_SENT", "CNT_BAD_FCS", "CNT_DUPLICATE", "CNT_NO_BUFFER",
                         cm.station_key(STATION, "RX_MPDUS"), cm.station_key(STATION, "RX_OCTETS")})
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
