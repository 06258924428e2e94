"""Receive-side check of a top-level run against the reorder model"""

from . import airtime as at
from . import baseq as bq
from . import frames as fr
from . import pcap
from . import tbfiles as tf

TID = 6
BASIC_RATES = 0x15
FLAG_BAD_FCS = 1
FLAG_BAD_DELIM = 2
FLAG_FAKE_DELIM = 4
FAKE_DELIM_OFFSET = 36
FLAG_FAKE_HEADER = 8
FLAG_SIG_FILL = 16
DECOY_RA = bytes.fromhex("020000009999")
RESPONSE_BOUND = 640


def rebuild(rate, mpdus, mac, peer):
    """The peer's PSDU rebuilt from its MPDU list with the model."""
    psdu = b""
    for _, sn, body_len, seed, flags in mpdus:
        frame = bytearray(fr.mpdu(fr.qos_data_header(mac, peer, peer, sn, TID),
                                  bytes((seed + k) & 0xFF for k in range(body_len))))
        if flags & FLAG_FAKE_DELIM:
            frame[FAKE_DELIM_OFFSET:FAKE_DELIM_OFFSET + 4] = fr.delimiter(64)
        start = FAKE_DELIM_OFFSET + 4
        if flags & FLAG_FAKE_HEADER:
            frame[start:start + 10] = bytes([0x88, 0, 0, 0]) + DECOY_RA
            start += 12
        if flags & FLAG_SIG_FILL:
            for k in range(start, len(frame) - 4):
                if k % 4 == 3:
                    frame[k] = fr.DELIM_SIGNATURE
        if flags & (FLAG_FAKE_DELIM | FLAG_FAKE_HEADER | FLAG_SIG_FILL):
            frame = bytearray(fr.add_fcs(bytes(frame[:-4])))
        if flags & FLAG_BAD_FCS:
            frame[-1] ^= 0xFF
        sub = bytearray(fr.ampdu_subframe(bytes(frame), eof=len(mpdus) == 1))
        if flags & FLAG_BAD_DELIM:
            sub[2] ^= 0xFF
        psdu += bytes(sub)
    return psdu + fr.eof_pad(len(psdu), at.psdu_padded(rate, len(psdu)))


def check_ppdu_fields(entries, stored_in):
    """Rate, RSSI and TSF of each delivered session MPDU against the PPDU it
    was stored from. The TSF less the receive-start cycle in microseconds
    must be the same for every completion, to within the one-microsecond
    tick."""
    errors = []
    offsets = []
    for e in entries:
        if not tf.field(e, 39, 39) or tf.field(e, 35, 32) != bq.RXS_OK:
            continue
        sn = tf.field(e, 63, 52)
        start = stored_in.get(sn)
        if start is None:
            errors.append(f"SN {sn}: no receive start known for its PPDU")
            continue
        cycle, rate, rssi = start
        got_rate = at.Rate.unpack(tf.field(e, 77, 64))
        got_rssi = tf.field(e, 87, 80)
        got_rssi -= 256 if got_rssi >= 128 else 0
        if got_rate != rate:
            errors.append(f"SN {sn}: completion rate {got_rate}, PPDU rate {rate}")
        if got_rssi != rssi:
            errors.append(f"SN {sn}: completion RSSI {got_rssi}, PPDU RSSI {rssi}")
        offsets.append((tf.field(e, 127, 96) - cycle // at.CYC_PER_US) % (1 << 32))
    if offsets and max(offsets) - min(offsets) > 1:
        errors.append(f"TSF at the receive start drifts from the PPDU start times by "
                      f"{max(offsets) - min(offsets)} us")
    return errors


def check(out_dir, name):
    errors = []
    info = open(f"{out_dir}/tb_info.txt").read().split()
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
    starts = [(int(f[0]), at.Rate.unpack(int(f[1], 16)), int(f[2]))
              for kind, f in events if kind == "RXSTART"]
    stored_in = {}

    # Replay what the peer sent through the recipient model
    end_index = 0
    for record in records:
        if record[0] == "WAIT":
            left = record[1]
            while left >= hole_cycles:
                rx.hole_timeout()
                left -= hole_cycles
            continue
        rxend, code, delivered = rxends[end_index]
        end_index += 1
        response_due = False
        if record[0] == "PSDU":
            _, rate, data, mpdus = record
            if data != rebuild(rate, mpdus, mac, peer):
                errors.append(f"peer PSDU at {rxend} differs from the model")
            parsed = fr.parse_psdu(data[:delivered], own_addrs=[mac])
            for mpdu in parsed.mpdus:
                if not mpdu.fcs_ok:
                    continue
                hdr = fr.parse_header(mpdu.data)
                if hdr.ra != mac or hdr.fc0 != fr.FC_QOS_DATA:
                    continue
                if rx.commit(hdr.sn) == bq.STORE:
                    rx.drain_result(hdr.sn)
                    stored_in[hdr.sn] = starts[end_index - 1] if end_index <= len(starts) else None
                if hdr.ack_policy == fr.ACK_NORMAL:
                    response_due = True
            response_due = response_due and code == 0
        else:
            rate = at.nonht(24)
            rx.block_ack_req(record[1])
            response_due = True

        # Find the response that followed this reception
        responses = [p for p in sent if rxend < p.preamble_cycle <= rxend + at.SIFS_CYC + 64]
        if code != 0:
            continue
        if response_due and not responses:
            errors.append(f"no block ack after the reception ending at {rxend}")
            continue
        if not response_due and responses:
            errors.append(f"unexpected response after the reception ending at {rxend}")
            continue
        if not responses:
            continue
        ba = responses[0]
        ssn, bitmap = rx.bitmap()
        want = fr.block_ack(peer, mac, TID, ssn, bitmap, duration=0)
        if ba.data != want:
            try:
                _, _, tid, got_ssn, got_bitmap = fr.block_ack_fields(ba.data)
                errors.append(f"block ack after {rxend}: SSN {got_ssn} bitmap {got_bitmap:016x} TID {tid}, "
                              f"model SSN {ssn} bitmap {bitmap:016x}")
            except ValueError:
                errors.append(f"response after {rxend} is not a block ack: {ba.data.hex()}")
        want_rate = at.Rate(fmt=at.FMT_NON_HT, mcs=at.response_rate(rate, BASIC_RATES))
        if ba.rate != want_rate:
            errors.append(f"block ack rate {ba.rate}, model {want_rate}")
        latency = latencies.get(ba.request_cycle)
        if latency is None or latency > RESPONSE_BOUND:
            errors.append(f"block ack TXSTART latency {latency}, bound {RESPONSE_BOUND}")
    if sent:
        path = f"{out_dir}/responses.pcap"
        pcap.write(path, [p.data for p in sent])
        bad = [r for r in pcap.dissect_frames(path) if not pcap.fcs_good(r)]
        if bad:
            errors.append(f"tshark finds {len(bad)} responses with a bad FCS")

    # Completions against the model's release order
    _, ring = tf.region(out_dir, "rx_cpl.txt")
    got = [(tf.field(e, 63, 52), tf.field(e, 35, 32)) for e in tf.entries(ring) if tf.field(e, 39, 39)]
    released = rx.take_released()
    want_ok = [r.sn for r in released if r.status == bq.RXS_OK]
    flushed = {r.sn for r in released if r.status == bq.RXS_FLUSHED}
    got_ok = [sn for sn, status in got if status == bq.RXS_OK]
    errors += check_ppdu_fields(tf.entries(ring), stored_in)
    if got_ok != want_ok:
        errors.append(f"delivered SNs {got_ok}, model {want_ok}")
    for sn, status in got:
        if status not in (bq.RXS_OK, bq.RXS_FLUSHED) or (status == bq.RXS_FLUSHED and sn not in flushed):
            errors.append(f"completion SN {sn} status {status} not in the model")
    print(f"check: {len(got_ok)} delivered, {len(flushed)} flushed by the model")

    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_{name}")
    return 0 if not errors else 1
