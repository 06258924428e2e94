"""Receive completions, host buffers and ACKs of single non-HT MPDUs from the peer"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402
from model.cryptocheck import Report, info_value, info_words  # noqa: E402

BODY_LEN = 90
RXS_OK = 0


def sent_frames(out_dir, report):
    """What the peer sent, each checked against the frame model: (sn, retry, octets)."""
    words = info_words(out_dir)
    mac = tf.addr_hex(info_value(words, "mac"))
    peer = tf.addr_hex(info_value(words, "peer"))
    tid = int(info_value(words, "tid"))
    out = []
    with open(os.path.join(out_dir, "take_frames.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts or parts[0] != "FRAME":
                continue
            sn, retry, data = int(parts[1]), parts[2] == "1", bytes.fromhex(parts[3])
            header = fr.qos_data_header(mac, peer, mac, sn, tid, retry=retry, to_ds=True,
                                        from_ds=False)
            want = fr.mpdu(header, bytes((sn * 7 + i) & 0xFF for i in range(BODY_LEN)))
            if data != want:
                report.error(f"frame of SN {sn} as sent differs from the frame model")
            out.append((sn, retry, data))
    return out


def completions(out_dir):
    _, ring = tf.region(out_dir, "rx_cpl.txt")
    return [{"buf": tf.field(e, 15, 0), "length": tf.field(e, 29, 16),
             "status": tf.field(e, 35, 32), "in_session": tf.field(e, 36, 36),
             "station": tf.field(e, 46, 40), "known": tf.field(e, 47, 47),
             "tid": tf.field(e, 51, 48), "sn": tf.field(e, 63, 52)}
            for e in tf.entries(ring) if tf.field(e, 39, 39)]


def receive_ends(out_dir):
    return [int(fields[0]) for kind, fields in tf.phy_events(out_dir) if kind == "RXEND"]


def check(out_dir, name, acked, delivered):
    """acked: indexes of the peer's frames that get an ACK. delivered: indexes
    of the frames completed RXS_OK, in completion order."""
    report = Report(name)
    words = info_words(out_dir)
    peer = tf.addr_hex(info_value(words, "peer"))
    station = int(info_value(words, "station"))
    tid = int(info_value(words, "tid"))
    frames = sent_frames(out_dir, report)
    ends = receive_ends(out_dir)
    if len(ends) != len(frames):
        report.error(f"{len(ends)} receptions for {len(frames)} frames sent")

    # One ACK SIFS after each acknowledged frame, none after the others
    psdus = tf.tx_psdus(out_dir)
    want_starts = [ends[k] + at.SIFS_CYC for k in acked if k < len(ends)]
    got_starts = [p.preamble_cycle for p in psdus]
    if got_starts != want_starts:
        report.error(f"block PPDUs start at {got_starts}, model ACKs at {want_starts} (frames {acked})")
    for p in psdus:
        if p.data != fr.ack(peer):
            report.error(f"PSDU {p.index} is {p.data.hex()}, model ACK {fr.ack(peer).hex()}")

    # Completions and host buffers
    cpls = completions(out_dir)
    got = [c["sn"] for c in cpls]
    want = [frames[k][0] for k in delivered]
    if got != want:
        report.error(f"receive completions for SNs {got}, model {want}")
    for c, k in zip(cpls, delivered):
        data = frames[k][2]
        fields = (c["status"], c["in_session"], c["known"], c["station"], c["tid"], c["length"])
        model = (RXS_OK, 0, 1, station, tid, len(data) - fr.FCS_LEN)
        if fields != model:
            report.error(f"completion of SN {c['sn']}: (status, in_session, station_known, station, "
                         f"tid, length) {fields}, model {model}")
        path = os.path.join(out_dir, f"rx_buf{c['buf']}.txt")
        if not os.path.exists(path):
            report.error(f"completion of SN {c['sn']} names buffer {c['buf']}, not dumped")
            continue
        _, held = tf.region(out_dir, f"rx_buf{c['buf']}.txt")
        if held[:len(data)] != data:
            report.error(f"buffer {c['buf']} of SN {c['sn']} differs from the frame sent")
    report.note(f"{len(frames)} frames sent, {len(psdus)} ACKs, {len(cpls)} completions")
    return report.finish()
