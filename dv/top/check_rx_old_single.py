#!/usr/bin/env python3
"""Check the rx_old_single test against the reorder model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import baseq as bq  # noqa: E402
from model import frames as fr  # noqa: E402
from model import pcap  # noqa: E402
from model import rxcheck  # noqa: E402
from model import tbfiles as tf  # noqa: E402

ACKED = (bq.STORE, bq.DUPLICATE)


def main(out_dir, name="rx_old_single"):
    errors = []
    info = open(f"{out_dir}/tb_info.txt").read().split()
    max_mpdu = int(info[info.index("max_mpdu") + 1]) if "max_mpdu" in info else 11454
    mac = tf.addr_hex(info[info.index("mac") + 1])
    peer = tf.addr_hex(info[info.index("peer") + 1])
    hole_cycles = int(info[info.index("hole_us") + 1]) * at.CYC_PER_US
    records = tf.rx_records(out_dir)
    events = tf.phy_events(out_dir)
    rxends = [(int(f[0]), int(f[1]), int(f[3]) if len(f) > 3 else int(f[2]))
              for kind, f in events if kind == "RXEND"]
    latencies = {int(f[0]): int(f[2]) for kind, f in events if kind == "TXREQ" and f[1] == "1"}
    sent = tf.tx_psdus(out_dir)
    rx = bq.Recipient(ssn=int(info[info.index("ssn") + 1]))
    if len(rxends) != sum(1 for r in records if r[0] != "WAIT"):
        errors.append(f"{len(rxends)} receive ends for "
                      f"{sum(1 for r in records if r[0] != 'WAIT')} peer PPDUs")
    rxends += [(0, 1, 0)] * len(records)

    # Replay the peer's PPDUs through the recipient model
    end_index = 0
    for record in records:
        if record[0] == "WAIT":
            for _ in range(record[1] // hole_cycles):
                rx.hole_timeout()
            continue
        rxend, code, delivered = rxends[end_index]
        end_index += 1
        want = None
        if record[0] == "PSDU":
            _, rate, data, mpdus = record
            if data != rxcheck.rebuild(rate, mpdus, mac, peer):
                errors.append(f"peer PSDU at {rxend} differs from the model")
            single = len(mpdus) == 1
            for mpdu in fr.parse_psdu(data[:delivered], max_mpdu=max_mpdu, own_addrs=[mac]).mpdus:
                if not mpdu.fcs_ok:
                    continue
                hdr = fr.parse_header(mpdu.data)
                if hdr.ra != mac or hdr.fc0 != fr.FC_QOS_DATA:
                    continue
                answer = rx.commit(hdr.sn)
                if answer == bq.STORE:
                    rx.drain_result(hdr.sn)
                print(f"check: SN {hdr.sn} {'alone' if single else 'in an A-MPDU'}: model {answer}")
                if hdr.ack_policy != fr.ACK_NORMAL:
                    continue
                if single and answer in ACKED:
                    want = fr.ack(peer, duration=0)
                elif not single:
                    want = "ba"
            if want == "ba":
                ssn, bitmap = rx.bitmap()
                want = fr.block_ack(peer, mac, rxcheck.TID, ssn, bitmap, duration=0)
        else:
            rate = at.nonht(24)
            rx.block_ack_req(record[1])
            ssn, bitmap = rx.bitmap()
            want = fr.block_ack(peer, mac, rxcheck.TID, ssn, bitmap, duration=0)
        if code != 0:
            continue

        # Compare the response that followed this reception
        responses = [p for p in sent if rxend < p.preamble_cycle <= rxend + at.SIFS_CYC + 64]
        if want is None:
            if responses:
                errors.append(f"response {responses[0].data.hex()} after the reception ending at "
                              f"{rxend}, model wants none")
            continue
        if not responses:
            errors.append(f"no response after the reception ending at {rxend}")
            continue
        got = responses[0]
        if got.data != want:
            errors.append(f"response after {rxend} is {got.data.hex()}, model {want.hex()}")
        want_rate = at.Rate(fmt=at.FMT_NON_HT, mcs=at.response_rate(rate, rxcheck.BASIC_RATES))
        if got.rate != want_rate:
            errors.append(f"response rate {got.rate}, model {want_rate}")
        latency = latencies.get(got.request_cycle)
        if latency is None or latency > rxcheck.RESPONSE_BOUND:
            errors.append(f"response TXSTART latency {latency}, bound {rxcheck.RESPONSE_BOUND}")

    # Check every response FCS with tshark
    if sent:
        path = f"{out_dir}/responses.pcap"
        pcap.write(path, [p.data for p in sent])
        bad = [r for r in pcap.dissect_frames(path) if not pcap.fcs_good(r)]
        if bad:
            errors.append(f"tshark finds {len(bad)} responses with a bad FCS")

    # Compare the completions with the model's release order
    _, ring = tf.region(out_dir, "rx_cpl.txt")
    got = [(tf.field(e, 63, 52), tf.field(e, 35, 32)) for e in tf.entries(ring) if tf.field(e, 39, 39)]
    released = rx.take_released()
    want_ok = [r.sn for r in released if r.status == bq.RXS_OK]
    flushed = {r.sn for r in released if r.status == bq.RXS_FLUSHED}
    got_ok = [sn for sn, status in got if status == bq.RXS_OK]
    if got_ok != want_ok:
        errors.append(f"delivered SNs {got_ok}, model {want_ok}")
    for sn, status in got:
        if status not in (bq.RXS_OK, bq.RXS_FLUSHED) or (status == bq.RXS_FLUSHED and sn not in flushed):
            errors.append(f"completion SN {sn} status {status} not in the model")
    print(f"check: {len(got_ok)} delivered, {len(flushed)} flushed by the model, "
          f"{len(sent)} responses sent")

    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_{name}")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
