#!/usr/bin/env python3
"""Check of rx_slot_refused and rx_slot_refused_stall against the reorder
model, with the drain held while a completion waits for the receive
completion ring or host memory takes no write"""

from collections import deque
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import baseq as bq  # noqa: E402
from model import frames as fr  # noqa: E402
from model import pcap  # noqa: E402
from model import rxcheck  # noqa: E402
from model import tbfiles as tf  # noqa: E402

# Counter order of the testbench's counters line
COUNTERS = ["CNT_BAD_FCS", "CNT_BAD_DELIM", "CNT_PHY_ERR", "CNT_NO_BUFFER", "CNT_DUPLICATE",
            "CNT_RETRY", "CNT_DROP", "CNT_ACK_SENT", "CNT_CTS_SENT", "CNT_BA_SENT",
            "CNT_CTS_NAV", "CNT_LATE_START", "RX_MPDUS", "RX_OCTETS"]


def peer_steps(out_dir):
    """The peer's PPDUs and the host's steps, in order: ("PSDU", rate, data,
    mpdus), ("BAR", ssn), ("CONSUME", index), ("INDEX", buffer, completion),
    ("STALL",) and ("RESUME",)."""
    out = []
    mpdus = []
    with open(os.path.join(out_dir, "rx_psdu.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "MPDU":
                mpdus.append(tuple(int(p) for p in parts[1:]))
            elif parts[0] == "PSDU":
                out.append(("PSDU", at.Rate.unpack(int(parts[1], 16)), bytes.fromhex(parts[3]),
                            mpdus))
                mpdus = []
            elif parts[0] == "BAR":
                out.append(("BAR", int(parts[1])))
            elif parts[0] in ("CONSUME", "INDEX", "STALL", "RESUME"):
                out.append((parts[0],) + tuple(int(p) for p in parts[1:]))
    return out


class SlowHost:
    """Recipient model, drain and completion ring. A stored MPDU is drained,
    and takes its host buffer, only while no completion waits for the ring
    and host memory takes writes."""

    def __init__(self, ssn, ring_size):
        self.rx = bq.Recipient(ssn=ssn, emit_holes=False)
        self.ring_size = ring_size
        self.pending = deque()
        self.waiting = deque()
        self.written = []
        self.consumed = 0
        self.buffers_taken = 0
        self.stalled = False

    def pump(self):
        moved = True
        while moved:
            moved = False
            self.waiting.extend(self.rx.take_released())
            while self.waiting and len(self.written) - self.consumed < self.ring_size:
                self.written.append(self.waiting.popleft())
                moved = True
            if self.pending and not self.waiting and not self.stalled:
                self.rx.drain_result(self.pending.popleft())
                self.buffers_taken += 1
                moved = True


def check(out_dir, name):
    errors = []
    words = open(os.path.join(out_dir, "tb_info.txt")).read().split()
    mac = tf.addr_hex(words[words.index("mac") + 1])
    peer = tf.addr_hex(words[words.index("peer") + 1])
    ring_size = int(words[words.index("cpl_size") + 1])
    host = SlowHost(int(words[words.index("ssn") + 1]), ring_size)
    events = tf.phy_events(out_dir)
    rxends = [(int(f[0]), int(f[1]), int(f[3]) if len(f) > 3 else int(f[2]))
              for kind, f in events if kind == "RXEND"]
    starts = [(int(f[0]), at.Rate.unpack(int(f[1], 16)), int(f[2]))
              for kind, f in events if kind == "RXSTART"]
    latencies = {int(f[0]): int(f[2]) for kind, f in events if kind == "TXREQ" and f[1] == "1"}
    sent = tf.tx_psdus(out_dir)
    stored_in = {}
    last_copy = {}
    refused = []
    responses_due = 0
    index_reads = []

    # Replay the peer and the host through the model
    end_index = 0
    for step in peer_steps(out_dir):
        if step[0] == "CONSUME":
            host.consumed = step[1]
            host.pump()
            continue
        if step[0] in ("STALL", "RESUME"):
            host.stalled = step[0] == "STALL"
            host.pump()
            continue
        if step[0] == "INDEX":
            index_reads.append((step[1], step[2], host.buffers_taken, len(host.written)))
            continue
        rxend, code, delivered = rxends[end_index]
        start = starts[end_index] if end_index < len(starts) else None
        end_index += 1
        if step[0] == "PSDU":
            _, rate, data, mpdus = step
            if data != rxcheck.rebuild(rate, [m + (0,) * (5 - len(m)) for m in mpdus], mac, peer):
                errors.append(f"peer PSDU at {rxend} differs from the model")
            for mpdu in fr.parse_psdu(data[:delivered], own_addrs=[mac]).mpdus:
                if not mpdu.fcs_ok:
                    continue
                hdr = fr.parse_header(mpdu.data)
                if hdr.ra != mac or hdr.fc0 != fr.FC_QOS_DATA:
                    continue
                answer = host.rx.commit(hdr.sn)
                if answer == bq.STORE:
                    host.pending.append(hdr.sn)
                    stored_in[hdr.sn] = start
                    last_copy[hdr.sn] = mpdu.data
                elif answer == bq.REFUSE:
                    refused.append((rxend, hdr.sn))
            host.pump()
        else:
            rate = at.nonht(24)
            host.rx.block_ack_req(step[1])
            host.pump()
        responses_due += 1

        # The block ack that followed this reception
        responses = [p for p in sent if rxend < p.preamble_cycle <= rxend + at.SIFS_CYC + 64]
        if not responses:
            errors.append(f"no block ack after the reception ending at {rxend}")
            continue
        ssn, bitmap = host.rx.bitmap()
        want = fr.block_ack(peer, mac, rxcheck.TID, ssn, bitmap, duration=0)
        if responses[0].data != want:
            try:
                _, _, tid, got_ssn, got_bitmap = fr.block_ack_fields(responses[0].data)
                errors.append(f"block ack after {rxend}: SSN {got_ssn} bitmap {got_bitmap:016x} "
                              f"TID {tid}, model SSN {ssn} bitmap {bitmap:016x}")
            except ValueError:
                errors.append(f"response after {rxend} is not a block ack")
        want_rate = at.Rate(fmt=at.FMT_NON_HT, mcs=at.response_rate(rate, rxcheck.BASIC_RATES))
        if responses[0].rate != want_rate:
            errors.append(f"block ack rate {responses[0].rate}, model {want_rate}")
        latency = latencies.get(responses[0].request_cycle)
        if latency is None or latency > rxcheck.RESPONSE_BOUND:
            errors.append(f"block ack TXSTART latency {latency}, bound {rxcheck.RESPONSE_BOUND}")
    if len(sent) != responses_due:
        errors.append(f"{len(sent)} PSDUs sent, {responses_due} block acks due")
    if sent:
        path = os.path.join(out_dir, "responses.pcap")
        pcap.write(path, [p.data for p in sent])
        bad = [r for r in pcap.dissect_frames(path) if not pcap.fcs_good(r)]
        if bad:
            errors.append(f"tshark finds {len(bad)} responses with a bad FCS")

    # The stimulus must still reach the refusal it is written for
    if not refused:
        errors.append("the model refuses no MPDU, so the test no longer reaches a held slot")
    for rxend, sn in refused:
        print(f"check: SN {sn} refused in the reception ending at {rxend}")

    # Both passes of the completion ring, in ring order
    entries = []
    for dump, phase in (("rx_cpl_first.txt", 1), ("rx_cpl_second.txt", 0)):
        if phase == 0 and not os.path.exists(os.path.join(out_dir, dump)):
            continue
        _, ring = tf.region(out_dir, dump)
        entries += [e for e in tf.entries(ring) if tf.field(e, 39, 39) == phase]
    got = [(tf.field(e, 63, 52), tf.field(e, 35, 32)) for e in entries]
    want = [(r.sn, r.status) for r in host.written]
    if got != want:
        errors.append(f"completions {got}, model {want}")
    delivered = [sn for sn, status in got if status == bq.RXS_OK]
    if len(set(delivered)) != len(delivered):
        errors.append(f"an SN is delivered twice: {delivered}")
    # Mark the second pass as the first, so the PPDU field check takes every entry
    errors += rxcheck.check_ppdu_fields([e | (1 << 39) for e in entries], stored_in)

    # Every completion has its own buffer, and the buffer holds the copy that was stored
    buffers = [tf.field(e, 15, 0) for e in entries]
    if sorted(buffers) != list(range(host.buffers_taken)):
        errors.append(f"buffers {buffers}, model takes buffers 0 to {host.buffers_taken - 1}")
    for e in entries:
        sn, length, buffer = tf.field(e, 63, 52), tf.field(e, 29, 16), tf.field(e, 15, 0)
        frame = last_copy.get(sn)
        if frame is None:
            continue
        if length != len(frame) - fr.FCS_LEN:
            errors.append(f"SN {sn} length {length}, sent {len(frame) - fr.FCS_LEN}")
        dump = f"rx_buf{buffer}.txt"
        if os.path.exists(os.path.join(out_dir, dump)):
            _, data = tf.region(out_dir, dump)
            if data[:len(frame)] != frame:
                errors.append(f"buffer {buffer} does not hold SN {sn} as stored")

    # Ring indices at each host read
    for got_buffer, got_cpl, want_buffer, want_cpl in index_reads:
        print(f"check: buffer ring index {got_buffer} (model {want_buffer}), "
              f"completion ring index {got_cpl} (model {want_cpl})")
        if got_buffer != want_buffer:
            errors.append(f"buffer ring index {got_buffer}, model {want_buffer}")
        if got_cpl != want_cpl:
            errors.append(f"completion ring index {got_cpl}, model {want_cpl}")

    # A refusal counts nowhere. Only the block acks and the deliveries count.
    first = words.index("counters") + 1
    counters = dict(zip(COUNTERS, (int(v) for v in words[first:first + len(COUNTERS)])))
    want_counters = {name: 0 for name in COUNTERS}
    want_counters["CNT_BA_SENT"] = responses_due
    want_counters["RX_MPDUS"] = len(delivered)
    want_counters["RX_OCTETS"] = sum(len(last_copy[sn]) - fr.FCS_LEN for sn in delivered
                                     if sn in last_copy)
    for counter in COUNTERS:
        if counters[counter] != want_counters[counter]:
            errors.append(f"{counter} {counters[counter]}, model {want_counters[counter]}")
    print(f"check: {len(delivered)} delivered, {len(refused)} refused, "
          f"{host.buffers_taken} buffers taken, {len(sent)} block acks")

    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_{name}")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(check(sys.argv[1], "rx_slot_refused"))
