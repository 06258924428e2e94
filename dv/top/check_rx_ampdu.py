#!/usr/bin/env python3
"""Check the receive A-MPDU test against the reference model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import baseq as bq  # noqa: E402
from model import frames as fr  # noqa: E402
from model import pcap  # noqa: E402
from model import tbfiles as tf  # noqa: E402

BASIC_RATES = 0x15
TID = 6


def main(out_dir):
    errors = []
    info = open(os.path.join(out_dir, "tb_info.txt")).read().split()
    mac = tf.addr_hex(info[info.index("mac") + 1])
    peer = tf.addr_hex(info[info.index("peer") + 1])

    # Rebuild the peer's A-MPDU with the model
    print("check: peer A-MPDU against the model")
    rate, data, mpdus = tf.rx_psdus(out_dir)[0]
    frames = [fr.mpdu(fr.qos_data_header(mac, peer, peer, sn, TID),
                      bytes((seed + k) & 0xFF for k in range(body_len)))
              for _, sn, body_len, seed, _ in mpdus]
    want = fr.vht_psdu(frames, at.psdu_padded(rate, len(fr.ampdu(frames))))
    if data != want:
        errors.append("testbench A-MPDU differs from the model")

    # Block ack from the recipient model
    print("check: block ack")
    rx = bq.Recipient(ssn=mpdus[0][1])
    for _, sn, _, _, _ in mpdus:
        rx.commit(sn)
    ssn, bitmap = rx.bitmap()
    sent = tf.tx_psdus(out_dir)
    if not sent:
        errors.append("no block ack sent")
    else:
        ba = sent[0]
        want_ba = fr.block_ack(peer, mac, TID, ssn, bitmap, duration=0)
        if ba.data != want_ba:
            errors.append(f"block ack {ba.data.hex()} differs from the model {want_ba.hex()}")
        want_rate = at.Rate(fmt=at.FMT_NON_HT, mcs=at.response_rate(rate, BASIC_RATES))
        if ba.rate != want_rate:
            errors.append(f"block ack rate {ba.rate}, want {want_rate}")
        if not ba.sifs_start:
            errors.append("block ack without sifs_start")
        path = os.path.join(out_dir, "block_ack.pcap")
        pcap.write(path, [ba.data])
        row = pcap.dissect_frames(path)[0]
        if not (pcap.fcs_good(row) and row["wlan.fc.type_subtype"] == "0x0019"
                and int(row["wlan.fixed.ssc.sequence"]) == ssn):
            errors.append(f"tshark does not see the expected block ack: {row}")
    latencies = [int(f[2]) for kind, f in tf.phy_events(out_dir) if kind == "TXREQ" and f[1] == "1"]
    if not latencies or latencies[0] > 640:
        errors.append(f"block ack TXSTART latency {latencies}, bound 640")

    # Completions in SN order
    print("check: receive completions")
    _, ring = tf.region(out_dir, "rx_cpl.txt")
    got = [tf.field(e, 63, 52) for e in tf.entries(ring)]
    want_sns = [sn for _, sn, _, _, _ in mpdus]
    if got != want_sns:
        errors.append(f"completion SNs {got}, want {want_sns}")

    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_rx_ampdu")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
