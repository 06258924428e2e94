#!/usr/bin/env python3
"""Check mixed traffic: transmit sessions against the peer's reorder model,
receive sessions against the block's, one key rewrite and a silent peer"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import baseq as bq  # noqa: E402
from model import crypto  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402
from model import trafficcheck as tc  # noqa: E402
from model.cryptocheck import Report  # noqa: E402

NAME = "stress_mix"
BASIC_RATES = 0x15
RESPONSE_BOUND = 640
TXS_OK = 0
TXS_RETRY_LIMIT = 1
TXS_KEY_REPLACED = 4
PROTECTED_STATION = 2
STATUS_NAMES = {0: "OK", 1: "RETRY_LIMIT", 2: "LIFETIME", 3: "FETCH_ERROR", 4: "KEY_REPLACED",
                5: "ECC", 6: "TOO_LONG", 7: "GROUP_SENT"}


class Quiet:
    """Report stand-in for a second walk of a PSDU already checked."""

    def error(self, text):
        pass


def read_log(out_dir):
    info, sessions, marks = {}, {}, {}
    with open(os.path.join(out_dir, "stress.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "INFO":
                info = dict(zip(parts[1::2], parts[2::2]))
            elif parts[0] == "SESSION":
                ring, station, tid, ssn = (int(p) for p in parts[1:5])
                sessions[ring] = {"station": station, "tid": tid, "ssn": ssn}
            elif parts[0] in ("REKEY_START", "REKEY", "DROPOUT", "RETURN", "END"):
                marks[parts[0]] = int(parts[1])
    return info, sessions, marks


def tx_completions(out_dir):
    out = []
    with open(os.path.join(out_dir, "mix_tx_cpl.txt")) as f:
        for line in f:
            parts = line.split()
            if len(parts) != 4 or parts[0] != "CPL":
                continue
            e = int(parts[3], 16)
            out.append({"cycle": int(parts[1]), "slot": int(parts[2]), "cookie": tf.field(e, 31, 0),
                        "sn": tf.field(e, 43, 32), "status": tf.field(e, 47, 44),
                        "retries": tf.field(e, 51, 48), "ring": tf.field(e, 60, 52),
                        "msdus": tf.field(e, 79, 64)})
    return out


def peer_records(out_dir):
    """What the test's peers sent, in order: ["SETUP", station, tid, ssn, valid],
    ["PPDU", station, tid, rate, data, rxend] and ["BAR", station, tid, ssn, data, rxend]."""
    out = []
    with open(os.path.join(out_dir, "mix_rx.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "SETUP":
                out.append(["SETUP", int(parts[2]), int(parts[3]), int(parts[4]), parts[5] == "1"])
            elif parts[0] == "PPDU":
                out.append(["PPDU", int(parts[2]), int(parts[1]), at.Rate.unpack(int(parts[3], 16)),
                            bytes.fromhex(parts[4]), None])
            elif parts[0] == "BAR":
                out.append(["BAR", int(parts[2]), int(parts[1]), int(parts[3]),
                            bytes.fromhex(parts[4]), None])
            elif parts[0] == "END":
                out[-1][5] = int(parts[1])
    return out


class Setup:
    """One setup of a receive session, from its table write to the next."""

    def __init__(self, number, station, tid, ssn):
        self.number = number
        self.station = station
        self.tid = tid
        self.recipient = bq.Recipient(ssn=ssn)
        self.released = []
        self.flushed = set()
        self.ended = False

    def collect(self):
        for r in self.recipient.take_released():
            if r.status == bq.RXS_OK:
                self.released.append(r.sn)
            elif r.status == bq.RXS_FLUSHED:
                self.flushed.add(r.sn)


class Transmission:
    def __init__(self, psdu, offset, hdr, ring, first, count, opened):
        self.psdu = psdu
        self.offset = offset
        self.hdr = hdr
        self.ring = ring
        self.first = first
        self.count = count
        self.opened = opened

    @property
    def where(self):
        return f"PSDU {self.psdu.index} octet {self.offset} (ring {self.ring} SN {self.hdr.sn})"


def air_data(report, psdus, info, sessions, queued, writes, key_slot, rekey_window):
    """Every data MPDU the block sent, opened and named by its MSDUs. A PSDU
    requested while the key write was in progress may carry either key, so
    it is opened as of the end of the write."""
    addr = {tf.addr_hex(info["peer"]): 1, tf.addr_hex(info["peer2"]): 2}
    mac = tf.addr_hex(info["mac"])
    ring_of = {(s["station"], s["tid"]): ring for ring, s in sessions.items()}
    sent = {}
    by_place = {}
    for psdu in psdus:
        tc.check_psdu(psdu, report)
        if psdu.rate.fmt == at.FMT_NON_HT:
            continue
        items, _ = tc.walk_vht(psdu, Quiet())
        for item in items:
            if item[0] != "mpdu" or not fr.fcs_ok(item[2]):
                continue
            offset, mpdu = item[1] + fr.DELIM_LEN, item[2]
            hdr = fr.parse_header(mpdu)
            where = f"PSDU {psdu.index} octet {offset} (SN {hdr.sn})"
            if hdr.ftype != 2:
                continue
            station = addr.get(hdr.ra)
            ring = ring_of.get((station, hdr.tid))
            if ring is None:
                report.error(f"{where}: RA {hdr.ra.hex()} TID {hdr.tid} names no session")
                continue
            if hdr.ta != mac:
                report.error(f"{where}: TA {hdr.ta.hex()}")
            protected = bool(hdr.flags & fr.FLAG_PROTECTED)
            opened = None
            if station == PROTECTED_STATION:
                if not protected:
                    report.error(f"{where}: sent plain to the station with a pairwise key")
                    continue
                when = psdu.request_cycle
                if rekey_window[0] <= when <= rekey_window[1]:
                    when = rekey_window[1]
                opened = crypto.open_mpdu(writes, key_slot, mpdu, hdr.header_len, when)
                if opened is not None and when != psdu.request_cycle:
                    opened.current = True
                if opened is None:
                    report.error(f"{where}: no key of slot {key_slot} opens it")
                    continue
                if not opened.current:
                    report.error(f"{where}: sealed under a key replaced before its PSDU was "
                                 f"requested (PN {opened.pn})")
                body = opened.body
            else:
                if protected:
                    report.error(f"{where}: Protected set for a station without a key")
                    continue
                body = mpdu[hdr.header_len:-fr.FCS_LEN]
            msdus = [m for _, _, m in fr.parse_amsdu(body)] if hdr.amsdu else [body]
            indices = []
            for msdu in msdus:
                m = queued.get(int.from_bytes(msdu[:4], "little"))
                if m is None or m["body"] != msdu or m["ring"] != ring:
                    report.error(f"{where}: an MSDU of {len(msdu)} octets matches no MSDU queued "
                                 f"on ring {ring}")
                    indices = None
                    break
                indices.append(m["index"])
            if not indices:
                continue
            if indices != list(range(indices[0], indices[0] + len(indices))):
                report.error(f"{where}: MSDUs {indices} are not consecutive")
            t = Transmission(psdu, offset, hdr, ring, indices[0], len(indices), opened)
            sent.setdefault((ring, hdr.sn), []).append(t)
            by_place[(psdu.index, offset)] = t
    return sent, by_place


def check_transmissions(report, sent, marks):
    """One MPDU per SN, Retry after the first time on air, PNs per key."""
    rekey = marks.get("REKEY")
    for (ring, sn), sends in sorted(sent.items()):
        first = sends[0]
        for s in sends:
            if (s.first, s.count) != (first.first, first.count):
                report.error(f"{s.where}: carries MSDUs {s.first} to {s.first + s.count - 1}, "
                             f"{first.where} carried {first.first} to "
                             f"{first.first + first.count - 1}")
        if first.hdr.retry:
            report.error(f"{first.where}: Retry set on the first transmission")
        for s in sends[1:]:
            if not s.hdr.retry:
                report.error(f"{s.where}: Retry clear, the SN was on air in PSDU "
                             f"{first.psdu.index}")
        if first.opened is None:
            continue
        by_key = {}
        for s in sends:
            by_key.setdefault(id(s.opened.write), []).append(s)
        for group in by_key.values():
            for s in group[1:]:
                if s.opened.pn != group[0].opened.pn or s.opened.body != group[0].opened.body:
                    report.error(f"{s.where}: PN {s.opened.pn}, first sent with PN "
                                 f"{group[0].opened.pn} in PSDU {group[0].psdu.index}")
        if rekey is not None:
            old = [s for s in sends if s.psdu.request_cycle < rekey]
            new = [s for s in sends if s.psdu.request_cycle >= rekey]
            if old and new:
                report.error(f"{new[0].where}: sent under the new key after {old[-1].where} "
                             f"was on air under the old one")


def check_pn_order(report, sent, sessions):
    """PNs rise with SN within a session under one key, and no PN is used twice."""
    seen = {}
    for (ring, sn), sends in sent.items():
        for s in sends:
            if s.opened is None:
                continue
            key = id(s.opened.write)
            other = seen.setdefault((key, s.opened.pn), (ring, sn))
            if other != (ring, sn):
                report.error(f"{s.where}: PN {s.opened.pn} also carried ring {other[0]} SN "
                             f"{other[1]}")
    rings = {ring for ring, _ in sent}
    for ring in rings:
        ssn = sessions[ring]["ssn"]
        firsts = {}
        for (r, sn), sends in sent.items():
            if r != ring or sends[0].opened is None:
                continue
            for s in sends:
                firsts.setdefault(id(s.opened.write), {}).setdefault(sn, s)
        for per_key in firsts.values():
            order = sorted(per_key, key=lambda sn: (sn - ssn) % 4096)
            for a, b in zip(order, order[1:]):
                if per_key[b].opened.pn <= per_key[a].opened.pn:
                    report.error(f"ring {ring}: SN {b} has PN {per_key[b].opened.pn}, not above "
                                 f"SN {a}'s {per_key[a].opened.pn} under the same key")


def peer_model(report, events, sessions, by_place):
    """Replay what each peer scored through the recipient model. Returns the
    MSDU indices released per ring, what the peer held at the end, the SNs
    it received and the SNs its responses reported."""
    ring_of = {(s["station"], s["tid"]): ring for ring, s in sessions.items()}
    peers = {ring: bq.Recipient(ssn=s["ssn"]) for ring, s in sessions.items()}
    released = {ring: [] for ring in sessions}
    received = set()
    acked = set()
    lost = {int(f[0]) for k, f in events if k == "RESP_LOST"}
    in_psdu = {}
    for kind, f in events:
        if kind == "PEER_RX":
            index, offset, tid, sn, second = (int(v) for v in f)
            ring = ring_of.get((second + 1, tid))
            t = by_place.get((index, offset))
            if ring is None or t is None or t.ring != ring:
                report.error(f"peer scored PSDU {index} octet {offset} (TID {tid} SN {sn}), "
                             f"which is no data MPDU of a session on air")
                continue
            received.add((ring, sn))
            in_psdu.setdefault(index, []).append((ring, sn))
            if peers[ring].commit(sn, t) == bq.STORE:
                peers[ring].drain_result(sn)
        elif kind == "PEER_BAR":
            index, tid, ssn, second = (int(v) for v in f)
            ring = ring_of.get((second + 1, tid))
            if ring is not None:
                peers[ring].block_ack_req(ssn)
        elif kind == "PEER_BA":
            index, tid, ssn, second = int(f[0]), int(f[1]), int(f[2]), int(f[4])
            bitmap = int(f[3], 16)
            ring = ring_of.get((second + 1, tid))
            if ring is not None and index not in lost:
                for k in range(64):
                    if bitmap >> k & 1:
                        acked.add((ring, (ssn + k) % 4096))
        elif kind == "PEER_ACK":
            index = int(f[0])
            if index not in lost:
                for key in in_psdu.get(index, []):
                    acked.add(key)
        else:
            continue
        for ring, peer in peers.items():
            for r in peer.take_released():
                if r.status == bq.RXS_OK:
                    released[ring].extend(range(r.cookie.first, r.cookie.first + r.cookie.count))
    held = {}
    for ring, peer in peers.items():
        peer.teardown()
        held[ring] = []
        for r in peer.take_released():
            if r.status == bq.RXS_OK:
                held[ring].extend(range(r.cookie.first, r.cookie.first + r.cookie.count))
    return released, held, received, acked


def check_tx(report, out_dir, info, sessions, marks, psdus, events):
    queued = tc.queued_msdus(out_dir)
    writes = crypto.read_key_writes(os.path.join(out_dir, "crypto_keys.txt"))
    key_slot = int(info["key_slot"])
    cpls = tx_completions(out_dir)
    window = (marks.get("REKEY_START", -1), marks.get("REKEY", -1))
    sent, by_place = air_data(report, psdus, info, sessions, queued, writes, key_slot, window)
    check_transmissions(report, sent, marks)
    check_pn_order(report, sent, sessions)
    released, held, received, acked = peer_model(report, events, sessions, by_place)
    rekey = marks.get("REKEY", 0)

    # Completions partition each ring in SN order, one MPDU per SN
    per_ring = {ring: [m for m in queued.values() if m["ring"] == ring] for ring in sessions}
    statuses = {}
    for ring, s in sessions.items():
        msdus = {m["index"]: m for m in per_ring[ring]}
        mine = [c for c in cpls if c["ring"] == ring]
        by_sn = {}
        for c in mine:
            if c["sn"] in by_sn:
                report.error(f"ring {ring} SN {c['sn']} completed twice (slots "
                             f"{by_sn[c['sn']]['slot']} and {c['slot']})")
            by_sn[c["sn"]] = c
        index = 0
        sn = s["ssn"]
        covered = {}
        while index < len(msdus):
            c = by_sn.pop(sn, None)
            if c is None:
                report.error(f"ring {ring}: no completion for SN {sn}, which MSDU {index} would "
                             f"take; {len(msdus) - index} MSDUs unaccounted")
                break
            first = msdus[index]
            cookie = int.from_bytes(first["body"][:4], "little")
            if c["cookie"] != cookie or c["msdus"] < 1:
                report.error(f"ring {ring} SN {sn}: cookie {c['cookie']:08x} msdus {c['msdus']}, "
                             f"model cookie {cookie:08x} of MSDU {index}")
                break
            air = sent.get((ring, sn))
            if air and (air[0].first, air[0].count) != (index, c["msdus"]):
                report.error(f"ring {ring} SN {sn}: completion covers MSDUs {index} to "
                             f"{index + c['msdus'] - 1}, on air it carried {air[0].first} to "
                             f"{air[0].first + air[0].count - 1}")
            for k in range(index, index + c["msdus"]):
                covered[k] = c
            statuses[(ring, sn)] = c
            index += c["msdus"]
            sn = (sn + 1) % 4096
        if index > len(msdus):
            report.error(f"ring {ring}: completions cover {index} MSDUs, {len(msdus)} queued")
        for extra in by_sn.values():
            report.error(f"ring {ring}: completion SN {extra['sn']} past the ring's MSDUs")

        # Delivered once and in order at the peer
        got = released[ring] + held[ring]
        if len(set(got)) != len(got):
            dup = sorted({k for k in got if got.count(k) > 1})
            report.error(f"ring {ring}: peer delivered MSDUs {dup[:10]} more than once")
        if got != sorted(got):
            bad = next(i for i in range(1, len(got)) if got[i] < got[i - 1])
            report.error(f"ring {ring}: peer delivered MSDU {got[bad]} after {got[bad - 1]}")
        delivered = set(got)
        ok = dropped = late_ok = 0
        for k, c in sorted(covered.items()):
            name = STATUS_NAMES.get(c["status"], str(c["status"]))
            allowed = {TXS_OK, TXS_RETRY_LIMIT}
            if s["station"] == PROTECTED_STATION:
                allowed.add(TXS_KEY_REPLACED)
            if c["status"] not in allowed:
                report.error(f"ring {ring} MSDU {k} (SN {c['sn']}): status {name}")
            elif c["status"] == TXS_OK:
                ok += 1
                if k not in delivered:
                    report.error(f"ring {ring} MSDU {k} (SN {c['sn']}): completed OK, never "
                                 f"delivered at the peer")
                if (ring, c["sn"]) not in acked:
                    report.error(f"ring {ring} MSDU {k} (SN {c['sn']}): completed OK, no "
                                 f"response the block received reported it")
            else:
                dropped += 1
                if k in delivered:
                    late_ok += 1
        for k in delivered - set(covered):
            report.error(f"ring {ring}: MSDU {k} delivered at the peer without a completion")

        # A key-replaced MPDU was on air under the old key and never after
        for (r, sn), c in statuses.items():
            if r != ring or c["status"] != TXS_KEY_REPLACED:
                continue
            air = sent.get((ring, sn), [])
            if not any(t.psdu.request_cycle < rekey for t in air):
                report.error(f"ring {ring} SN {sn}: TXS_KEY_REPLACED, never on air before the "
                             f"key write at {rekey}")
        report.note(f"ring {ring} (station {s['station']} TID {s['tid']}): {len(msdus)} MSDUs, "
                    f"{ok} acknowledged, {dropped} dropped ({late_ok} of them delivered all the "
                    f"same), {len(released[ring])} released by the peer, {len(held[ring])} held "
                    f"at the end")
    replaced = sum(1 for c in cpls if c["status"] == TXS_KEY_REPLACED)
    report.note(f"{len(cpls)} transmit completions, {replaced} key replaced, "
                f"{len(sent)} SNs on air, {sum(len(v) for v in sent.values())} transmissions")


def check_rx(report, out_dir, info, psdus, events):
    """Replay the peers' PPDUs, BlockAckReqs and session writes through the
    reorder model: every response and every receive completion."""
    mac = tf.addr_hex(info["mac"])
    addrs = {int(k[3:]): tf.addr_hex(v) for k, v in info.items() if k.startswith("sta")}
    records = peer_records(out_dir)
    latencies = {int(f[0]): int(f[2]) for k, f in events if k == "TXREQ" and f[1] == "1"}
    live = {}
    setups = []
    stored = {}
    ppdus = 0
    for record in records:
        if record[0] == "SETUP":
            _, station, tid, ssn, valid = record
            old = live.pop((station, tid), None)
            if old is not None:
                old.recipient.teardown()
                old.collect()
                old.ended = True
            if valid:
                live[(station, tid)] = Setup(len(setups), station, tid, ssn)
                setups.append(live[(station, tid)])
            continue
        kind, station, tid, value, data, rxend = record
        ppdus += 1
        where = f"peer {kind} of station {station} TID {tid} ending at {rxend}"
        if rxend is None:
            report.error(f"{where}: no receive end logged")
            continue
        setup = live.get((station, tid))
        if setup is None:
            report.error(f"{where}: sent outside a session")
            continue
        rx = setup.recipient
        peer = addrs[station]
        response_due = None
        if kind == "PPDU":
            rate = value
            parsed = fr.parse_psdu(data, max_mpdu=3895, own_addrs=[mac])
            single = len(parsed.mpdus) == 1 and parsed.mpdus[0].eof
            for m in parsed.mpdus:
                if not m.fcs_ok:
                    continue
                hdr = fr.parse_header(m.data)
                if hdr.ra != mac or hdr.fc0 != fr.FC_QOS_DATA or hdr.tid != tid or hdr.ta != peer:
                    continue
                answer = rx.commit(hdr.sn, m.data)
                if answer == bq.STORE:
                    rx.drain_result(hdr.sn)
                    stored[(station, tid, hdr.sn)] = (setup, m.data)
                if single:
                    if answer in (bq.STORE, bq.DUPLICATE):
                        response_due = "ACK"
                else:
                    response_due = "BA"
        else:
            rate = at.nonht(24)
            rx.block_ack_req(value)
            response_due = "BA"
        setup.collect()
        responses = [p for p in psdus if rxend < p.preamble_cycle <= rxend + at.SIFS_CYC + 64]
        if response_due is None:
            if responses:
                report.error(f"{where}: unexpected response {responses[0].data.hex()}")
            continue
        if not responses:
            report.error(f"{where}: no {response_due}")
            continue
        got = responses[0]
        ssn, bitmap = rx.bitmap()
        want = fr.ack(peer, duration=0) if response_due == "ACK" else \
            fr.block_ack(peer, mac, tid, ssn, bitmap, duration=0)
        if got.data != want:
            try:
                got_ra, _, got_tid, got_ssn, got_bitmap = fr.block_ack_fields(got.data)
                report.error(f"{where}: block ack RA {got_ra.hex()} TID {got_tid} SSN {got_ssn} "
                             f"bitmap {got_bitmap:016x}, model {response_due} TID {tid} SSN "
                             f"{ssn} bitmap {bitmap:016x}")
            except ValueError:
                report.error(f"{where}: response {got.data.hex()}, model {want.hex()}")
        want_rate = at.Rate(fmt=at.FMT_NON_HT, mcs=at.response_rate(rate, BASIC_RATES))
        if got.rate != want_rate:
            report.error(f"{where}: response rate {got.rate}, model {want_rate}")
        latency = latencies.get(got.request_cycle)
        if latency is None or latency > RESPONSE_BOUND:
            report.error(f"{where}: response TXSTART latency {latency}, bound {RESPONSE_BOUND}")
    for setup in live.values():
        setup.collect()

    # Completions in the model's release order, buffers as the peers sent them
    _, ring = tf.region(out_dir, "rx_cpl.txt")
    buffers = {}
    path = os.path.join(out_dir, "mix_rx_buf.txt")
    if os.path.exists(path):
        with open(path) as f:
            for line in f:
                parts = line.split()
                if len(parts) == 3 and parts[0] == "BUF":
                    buffers[int(parts[1])] = bytes.fromhex(parts[2])
    delivered = {setup.number: [] for setup in setups}
    late_flushed = {setup.number: set() for setup in setups}
    seen = set()
    count = 0
    for slot, e in enumerate(tf.entries(ring)):
        if not tf.field(e, 39, 39):
            continue
        count += 1
        station, tid, sn = tf.field(e, 46, 40), tf.field(e, 51, 48), tf.field(e, 63, 52)
        status = tf.field(e, 35, 32)
        where = f"receive completion {slot} (station {station} TID {tid} SN {sn})"
        if not tf.field(e, 36, 36) or not tf.field(e, 47, 47):
            report.error(f"{where}: in_session {tf.field(e, 36, 36)} station_known "
                         f"{tf.field(e, 47, 47)}")
        key = (station, tid, sn)
        if key in seen and status != bq.RXS_FLUSHED:
            report.error(f"{where}: completed twice")
        seen.add(key)
        entry = stored.get(key)
        if status == bq.RXS_FLUSHED:
            if entry is not None and entry[0].ended:
                late_flushed[entry[0].number].add(sn)
            elif not any(s.station == station and s.tid == tid and sn in s.flushed
                         for s in setups):
                report.error(f"{where}: RXS_FLUSHED, the model passed no such hole")
            continue
        if entry is None:
            report.error(f"{where}: status {status}, the model stored no such MPDU")
            continue
        setup, frame = entry
        if status != bq.RXS_OK:
            report.error(f"{where}: status {status}")
            continue
        delivered[setup.number].append(sn)
        if tf.field(e, 29, 16) != len(frame) - fr.FCS_LEN:
            report.error(f"{where}: length {tf.field(e, 29, 16)}, MPDU {len(frame) - fr.FCS_LEN}")
        if buffers.get(slot) != frame:
            report.error(f"{where}: host buffer differs from the MPDU the peer sent")
    for setup in setups:
        want = [sn for sn in setup.released if sn not in late_flushed[setup.number]]
        got = delivered[setup.number]
        if got != want:
            first = next((i for i in range(min(len(got), len(want))) if got[i] != want[i]),
                         min(len(got), len(want)))
            report.error(f"setup {setup.number} (station {setup.station} TID {setup.tid}): "
                         f"delivered SNs differ from the model at position {first}: got "
                         f"{got[first:first + 8]}, model {want[first:first + 8]} ({len(got)} "
                         f"against {len(want)})")
        report.note(f"receive setup {setup.number} (station {setup.station} TID {setup.tid}"
                    f"{', ended' if setup.ended else ''}): {len(got)} delivered, model "
                    f"{len(setup.released)}, {len(setup.flushed)} holes passed, "
                    f"{len(late_flushed[setup.number])} flushed at the teardown")
    report.note(f"{ppdus} peer PPDUs and BlockAckReqs, {count} receive completions")


def main(out_dir):
    report = Report(NAME)
    try:
        info, sessions, marks = read_log(out_dir)
        psdus = tf.tx_psdus(out_dir)
        events = tf.phy_events(out_dir)
    except (OSError, ValueError, KeyError, IndexError) as exc:
        report.error(f"cannot read the run's files: {exc}")
        return report.finish()
    if "END" not in marks:
        report.error("the test did not reach its end")
    for mark in ("REKEY", "DROPOUT", "RETURN"):
        if mark in marks:
            report.note(f"{mark.lower()} at cycle {marks[mark]}")
    try:
        check_tx(report, out_dir, info, sessions, marks, psdus, events)
    except (OSError, ValueError, KeyError, IndexError) as exc:
        report.error(f"transmit check failed to run: {exc!r}")
    try:
        check_rx(report, out_dir, info, psdus, events)
    except (OSError, ValueError, KeyError, IndexError) as exc:
        report.error(f"receive check failed to run: {exc!r}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
