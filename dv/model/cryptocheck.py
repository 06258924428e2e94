"""Checks of protected traffic from top-level crypto runs

Every protected MPDU the block sends is opened with the reference model and
Python cryptography, and what the peer sent is sealed the same way, so no
expected value comes from the design.
"""

import os

from . import airtime as at
from . import crypto
from . import frames as fr
from . import pcap
from . import tbfiles as tf

KEYS_FILE = "crypto_keys.txt"
PEER_FILE = "crypto_peer_sent.txt"

TXS_OK = 0
TXS_KEY_REPLACED = 4
TXS_GROUP_SENT = 7

RXS_OK = 0
RXS_MIC = 2
RXS_REPLAY = 3

# Key ID the station entry selects when the test leaves it at reset
TX_KEY_ID = 0


class Report:
    """Errors and progress lines of one check."""

    def __init__(self, name):
        self.name = name
        self.errors = []

    def error(self, text):
        self.errors.append(text)

    def note(self, text):
        print(f"{self.name}: {text}")

    def finish(self):
        for e in self.errors:
            print(f"{self.name}: ERROR {e}")
        print(f"{'FAIL' if self.errors else 'PASS'} check_{self.name}")
        return 1 if self.errors else 0


def info_words(out_dir):
    """tb_info.txt as one list of words."""
    return open(os.path.join(out_dir, "tb_info.txt")).read().split()


def info_value(words, key, default=None):
    if key not in words:
        if default is None:
            raise KeyError(f"tb_info.txt names no {key}")
        return default
    return words[words.index(key) + 1]


def key_writes(out_dir):
    path = os.path.join(out_dir, KEYS_FILE)
    if not os.path.exists(path):
        raise FileNotFoundError(f"the testbench wrote no {KEYS_FILE}")
    return crypto.read_key_writes(path)


def psdu_mpdus(psdu):
    """(offset, MPDU) pairs with a good FCS: the subframes of a VHT PSDU or
    the one frame of a non-HT PSDU."""
    if psdu.rate.fmt == at.FMT_NON_HT:
        return [(0, psdu.data)] if fr.fcs_ok(psdu.data) else []
    parsed = fr.parse_psdu(psdu.data)
    return [(m.offset, m.data) for m in parsed.mpdus if m.fcs_ok]


def zero_delimiters(psdu):
    if psdu.rate.fmt == at.FMT_NON_HT:
        return 0
    return fr.parse_psdu(psdu.data).zero_delimiters


class Sent:
    """One data MPDU the block sent, opened."""

    def __init__(self, psdu, offset, hdr, mpdu, opened):
        self.psdu = psdu
        self.offset = offset
        self.hdr = hdr
        self.mpdu = mpdu
        self.opened = opened

    @property
    def where(self):
        return f"PSDU {self.psdu.index} octet {self.offset} (SN {self.hdr.sn})"


def sent_data(out_dir, report, writes, slot_of, ra=None):
    """Every data MPDU with a good FCS the block sent, opened with the key
    its slot held when the PSDU was requested. slot_of(hdr, key_id) names
    the slot. A pcap of them is dissected by tshark, whose PN and key ID must
    agree with the model's."""
    out = []
    for psdu in tf.tx_psdus(out_dir):
        for offset, mpdu in psdu_mpdus(psdu):
            hdr = fr.parse_header(mpdu)
            if hdr.ftype != 2 or (ra is not None and hdr.ra != ra):
                continue
            opened = None
            if not hdr.flags & fr.FLAG_PROTECTED:
                report.error(f"PSDU {psdu.index} octet {offset} (SN {hdr.sn}): Protected clear")
            else:
                sec = mpdu[hdr.header_len:hdr.header_len + crypto.SECURITY_HEADER_LEN]
                pn, key_id = crypto.parse_security_header(sec)
                if sec[2] != 0 or sec[3] & 0x3F != 0x20:
                    report.error(f"PSDU {psdu.index} octet {offset} (SN {hdr.sn}): security "
                                 f"header {sec.hex()} lacks Ext IV or has reserved bits set")
                opened = crypto.open_mpdu(writes, slot_of(hdr, key_id), mpdu, hdr.header_len,
                                          psdu.request_cycle)
                if opened is None:
                    report.error(f"PSDU {psdu.index} octet {offset} (SN {hdr.sn}, PN {pn}, key ID "
                                 f"{key_id}): no key of its slot opens it, MIC wrong")
            out.append(Sent(psdu, offset, hdr, mpdu, opened))
    if out:
        dissect(out_dir, report, out)
    return out


def dissect(out_dir, report, sent):
    """tshark reads Protected, key ID and PN of every MPDU."""
    path = os.path.join(out_dir, "crypto_tx.pcap")
    pcap.write(path, [s.mpdu for s in sent])
    rows = pcap.dissect(path, pcap.MPDU_FIELDS + ["wlan.fc.protected", "wlan.wep.key",
                                                  "wlan.ccmp.extiv"])
    if len(rows) != len(sent):
        report.error(f"tshark dissected {len(rows)} frames of {len(sent)}")
    for row, s in zip(rows, sent):
        if not pcap.fcs_good(row):
            report.error(f"{s.where}: tshark finds a bad FCS")
        if s.opened is None:
            continue
        extiv = row.get("wlan.ccmp.extiv", "")
        key = row.get("wlan.wep.key", "")
        if row.get("wlan.fc.protected") not in ("1", "True") or extiv == "" or key == "":
            report.error(f"{s.where}: tshark sees no protected frame ({row.get('wlan.fc.protected')}, "
                         f"{extiv!r}, {key!r})")
            continue
        if int(extiv, 0) != s.opened.pn or int(key, 0) != s.opened.key_id:
            report.error(f"{s.where}: tshark reads PN {extiv} key ID {key}, model PN "
                         f"{s.opened.pn} key ID {s.opened.key_id}")
    report.note(f"tshark dissected {len(rows)} protected MPDUs")


def msdus_of(sent, mac, peer, report):
    """MSDUs of an opened MPDU, A-MSDU subframes checked for DA and SA."""
    body = sent.opened.body
    if not sent.hdr.amsdu:
        return [body]
    out = []
    for da, sa, msdu in fr.parse_amsdu(body):
        if da != peer or sa != mac:
            report.error(f"{sent.where}: A-MSDU subframe DA {da.hex()} SA {sa.hex()}")
        out.append(msdu)
    return out


def tx_completions(out_dir):
    _, ring = tf.region(out_dir, "tx_cpl.txt")
    return [{"cookie": tf.field(e, 31, 0), "sn": tf.field(e, 43, 32), "status": tf.field(e, 47, 44),
             "retries": tf.field(e, 51, 48), "ring": tf.field(e, 60, 52), "msdus": tf.field(e, 79, 64)}
            for e in tf.entries(ring) if tf.field(e, 63, 63)]


def sn_order(ssn):
    return lambda sn: (sn - ssn) % 4096


def by_sn(sent):
    out = {}
    for s in sent:
        out.setdefault(s.hdr.sn, []).append(s)
    return out


def check_same_pn(report, sends):
    """Every transmission of one SN carries its first PN, Retry set after the first."""
    first = sends[0]
    for again in sends[1:]:
        if again.opened.pn != first.opened.pn:
            report.error(f"{again.where}: retry carries PN {again.opened.pn}, first PN "
                         f"{first.opened.pn} in PSDU {first.psdu.index}")
        if not again.hdr.retry:
            report.error(f"{again.where}: retry with Retry clear")
        if again.opened.body != first.opened.body:
            report.error(f"{again.where}: retry body differs from the first transmission")


def check_tx(out_dir, name):
    return tx_report(out_dir, name, True).finish()


def tx_report(out_dir, name, want_retry):
    """A-MPDUs of A-MSDUs to one peer: every MPDU opens under the station's
    key with the key ID of its entry, the MSDUs come back in order, PNs are
    consecutive from the slot's first PN in SN order, and a retry carries its
    first PN."""
    report = Report(name)
    words = info_words(out_dir)
    station = int(info_value(words, "station"))
    info, msdus = tf.tx_msdus(out_dir)
    mac, peer = tf.addr_hex(info["mac"]), tf.addr_hex(info["peer"])
    ssn = int(info["ssn"])
    writes = key_writes(out_dir)
    slot = crypto.pairwise_slot(station, TX_KEY_ID)
    first_pn = [w for w in writes if w.slot == slot][0].tx_pn
    sent = [s for s in sent_data(out_dir, report, writes,
                                 lambda hdr, key_id: crypto.pairwise_slot(station, key_id), peer)
            if s.opened is not None]
    for s in sent:
        if s.opened.key_id != TX_KEY_ID:
            report.error(f"{s.where}: key ID {s.opened.key_id}, station entry {TX_KEY_ID}")

    # MSDUs in SN order
    sends = by_sn(sent)
    order = sorted(sends, key=sn_order(ssn))
    got = []
    for sn in order:
        got += msdus_of(sends[sn][0], mac, peer, report)
    want = [body for _, _, _, body in msdus]
    if got != want:
        first = next((k for k in range(min(len(got), len(want))) if got[k] != want[k]),
                     min(len(got), len(want)))
        report.error(f"{len(got)} MSDUs opened, {len(want)} queued, first difference at MSDU {first}")
    amsdus = sum(1 for sn in order if sends[sn][0].hdr.amsdu)
    report.note(f"{len(order)} MPDUs ({amsdus} A-MSDUs) carry {len(got)} MSDUs, "
                f"{len(sent) - len(order)} retransmissions")

    # PNs consecutive in SN order, retries on their first PN
    for k, sn in enumerate(order):
        pn = sends[sn][0].opened.pn
        if pn != first_pn + k:
            report.error(f"SN {sn}: PN {pn}, model {first_pn + k} (PN {first_pn} onward in SN order)")
        check_same_pn(report, sends[sn])
    retried = [sn for sn in order if len(sends[sn]) > 1]
    if want_retry and not retried:
        report.error("no MPDU was sent twice, so no retry PN was checked")
    if order:
        report.note(f"PNs {sends[order[0]][0].opened.pn} to {sends[order[-1]][0].opened.pn}, "
                    f"{len(retried)} SNs sent more than once")

    # Completions
    cpls = tx_completions(out_dir)
    if sum(c["msdus"] for c in cpls) != len(msdus) or len(cpls) != len(order):
        report.error(f"{len(cpls)} completions for {sum(c['msdus'] for c in cpls)} MSDUs, "
                     f"model {len(order)} for {len(msdus)}")
    for c in cpls:
        if c["status"] != TXS_OK:
            report.error(f"completion of SN {c['sn']}: status {c['status']}, model {TXS_OK}")
    report.sent = sent
    report.msdus_opened = len(got)
    return report


# Peer flag of the testbench: FCS spoiled after sealing
PEER_BAD_FCS = 256

RXS_NO_KEY = 8
RXS_UNPROTECTED = 9


def peer_mpdus(out_dir):
    """What the peer sent, in order: dicts of SN, PN, key ID, flags and the
    plain MPDU (header and body, no FCS) rebuilt from the testbench pattern."""
    words = info_words(out_dir)
    mac = tf.addr_hex(info_value(words, "mac"))
    peer = tf.addr_hex(info_value(words, "peer"))
    out = []
    with open(os.path.join(out_dir, PEER_FILE)) as f:
        for line in f:
            parts = line.split()
            if not parts or parts[0] != "MPDU":
                continue
            sn, pn, key_id, flags, plain_len, tid, group = (int(p) for p in parts[1:8])
            if group:
                header = fr.qos_data_header(fr.BROADCAST, peer, mac, sn, tid,
                                            ack_policy=fr.ACK_NO_ACK, from_ds=False)
            else:
                header = fr.qos_data_header(mac, peer, peer, sn, tid)
            body = bytes((sn * 7 + i) & 0xFF for i in range(plain_len - len(header)))
            out.append({"sn": sn, "pn": pn, "key_id": key_id, "flags": flags, "tid": tid,
                        "header": header, "body": body})
    return out


def rx_completions(out_dir):
    _, ring = tf.region(out_dir, "rx_cpl.txt")
    return [{"buf": tf.field(e, 15, 0), "length": tf.field(e, 29, 16), "status": tf.field(e, 35, 32),
             "in_session": tf.field(e, 36, 36), "station": tf.field(e, 46, 40),
             "tid": tf.field(e, 51, 48), "sn": tf.field(e, 63, 52)}
            for e in tf.entries(ring) if tf.field(e, 39, 39)]


def rx_buffers(out_dir):
    out = {}
    with open(os.path.join(out_dir, "rx_buffers.txt")) as f:
        for line in f:
            parts = line.split()
            if len(parts) >= 2 and parts[0] == "BUF":
                out[int(parts[1])] = bytes.fromhex(parts[2]) if len(parts) > 2 else b""
    return out


def delivered_form(mpdu):
    """Host buffer of a delivered MPDU and its completion length: a decrypted
    MPDU keeps its header as received (Protected set) and is followed by the
    plaintext only, an unprotected one is written whole with its FCS."""
    header = bytearray(mpdu["header"])
    if mpdu["flags"] & crypto.SEAL_PLAIN:
        frame = bytes(header) + mpdu["body"]
        return fr.add_fcs(frame), len(frame)
    header[1] |= fr.FLAG_PROTECTED
    frame = bytes(header) + mpdu["body"]
    return frame, len(frame)


def check_rx(out_dir, name, statuses, station, tid):
    """Completions of a receive session in SN order with the statuses given
    (SN to status, RXS_OK for the rest), each delivered buffer holding the
    plaintext the peer sealed."""
    report = Report(name)
    sent = peer_mpdus(out_dir)
    ssn = int(info_value(info_words(out_dir), "ssn"))
    last = {}
    for m in sent:
        if not m["flags"] & PEER_BAD_FCS:
            last[m["sn"]] = m
    want = sorted(last, key=sn_order(ssn))
    cpls = rx_completions(out_dir)
    buffers = rx_buffers(out_dir)
    got = [c["sn"] for c in cpls]
    if got != want:
        report.error(f"completions for SNs {got}, model {want} (SN order)")
    counts = {}
    for c in cpls:
        m = last.get(c["sn"])
        if m is None:
            continue
        status = statuses.get(c["sn"], RXS_OK)
        counts[c["status"]] = counts.get(c["status"], 0) + 1
        if c["status"] != status:
            report.error(f"SN {c['sn']}: status {c['status']}, model {status}")
        if (c["in_session"], c["station"], c["tid"]) != (1, station, tid):
            report.error(f"SN {c['sn']}: in_session {c['in_session']} station {c['station']} "
                         f"TID {c['tid']}, model 1 {station} {tid}")
        if status != RXS_OK or c["status"] != RXS_OK:
            continue
        data, length = delivered_form(m)
        if c["length"] != length:
            report.error(f"SN {c['sn']}: length {c['length']}, model {length}")
        held = buffers.get(c["buf"], b"")
        if held[:len(data)] != data:
            first = next((k for k in range(min(len(held), len(data))) if held[k] != data[k]),
                         min(len(held), len(data)))
            report.error(f"SN {c['sn']}: buffer {c['buf']} differs from the model at octet {first} "
                         f"of {len(data)}")
    report.note(f"{len(cpls)} completions, statuses {dict(sorted(counts.items()))}")
    return report


def ring_msdus(out_dir):
    """Queued MSDU bodies per transmit ring, in ring order."""
    out = {}
    with open(os.path.join(out_dir, "tx_msdus.txt")) as f:
        for line in f:
            parts = line.split()
            if len(parts) >= 6 and parts[0] == "MSDU":
                out.setdefault(int(parts[5]), []).append((int(parts[3], 16), bytes.fromhex(parts[4])))
    return out


def check_pn_run(report, what, sends, first_pn):
    """First transmissions in SN order take consecutive PNs from first_pn."""
    for k, s in enumerate(sends):
        if s.opened.pn != first_pn + k:
            report.error(f"{s.where}: PN {s.opened.pn}, model {first_pn + k} ({what}, PNs from "
                         f"{first_pn} in SN order)")


def check_key_replace(out_dir, name):
    """Pairwise key of key ID 0 replaced while SNs 2 and 5 wait for retry
    and later SNs are staged: nothing goes out under the old key after the
    write, the retries complete with TXS_KEY_REPLACED and are not sent again,
    and the never-sent SNs take fresh PNs in SN order."""
    report = Report(name)
    words = info_words(out_dir)
    station = int(info_value(words, "station"))
    rekey = int(info_value(words, "rekey"))
    info, msdus = tf.tx_msdus(out_dir)
    ssn = int(info["ssn"])
    writes = key_writes(out_dir)
    slot = crypto.pairwise_slot(station, TX_KEY_ID)
    old, new = [w for w in writes if w.slot == slot][:2]
    sent = [s for s in sent_data(out_dir, report, writes,
                                 lambda hdr, key_id: crypto.pairwise_slot(station, key_id),
                                 tf.addr_hex(info["peer"]))
            if s.opened is not None]
    before = [s for s in sent if s.psdu.request_cycle < rekey]
    after = [s for s in sent if s.psdu.request_cycle >= rekey]
    dropped = sorted(int(f[1]) for kind, f in tf.phy_events(out_dir) if kind == "PEER_DROP")
    report.note(f"{len(before)} MPDUs before the rekey at cycle {rekey}, {len(after)} after, "
                f"the peer lost SNs {dropped}")

    # Nothing under the old key after the write
    for s in after:
        if not s.opened.current:
            report.error(f"{s.where}: sent under the replaced key after the rekey (PN {s.opened.pn})")

    # Retries of MPDUs on air before the rekey are not sent again
    on_air = {s.hdr.sn for s in before}
    for s in after:
        if s.hdr.sn in on_air:
            report.error(f"{s.where}: on air under the old key and sent again after the rekey")

    # PNs under each key in SN order
    first_old = {}
    for s in before:
        first_old.setdefault(s.hdr.sn, s)
    check_pn_run(report, "old key", [first_old[sn] for sn in sorted(first_old, key=sn_order(ssn))],
                 old.tx_pn)
    first_new = {}
    for s in after:
        if s.hdr.sn not in on_air:
            first_new.setdefault(s.hdr.sn, s)
    new_order = sorted(first_new, key=sn_order(ssn))
    check_pn_run(report, "new key", [first_new[sn] for sn in new_order], new.tx_pn)
    in_send_order = sorted(first_new.values(), key=lambda s: (s.psdu.index, s.offset))
    for a, b in zip(in_send_order, in_send_order[1:]):
        if (b.hdr.sn - ssn) % 4096 < (a.hdr.sn - ssn) % 4096 and b.opened.pn > a.opened.pn:
            report.error(f"{a.where}: took PN {a.opened.pn} ahead of lower SN {b.hdr.sn} "
                         f"(PN {b.opened.pn})")
    for sn, sends in by_sn(sent).items():
        check_same_pn(report, [s for s in sends if s.opened.write is sends[0].opened.write])
    zeros = sum(zero_delimiters(p) for p in tf.tx_psdus(out_dir) if p.request_cycle >= rekey)
    report.note(f"SNs {new_order} took PNs {[first_new[sn].opened.pn for sn in new_order]} under "
                f"the new key, {zeros} zero-length delimiters after the rekey")

    # Bodies and completions
    bodies = {(ssn + i) % 4096: body for i, (_, _, _, body) in enumerate(msdus)}
    for s in sent:
        if s.opened.body != bodies.get(s.hdr.sn):
            report.error(f"{s.where}: body differs from MSDU {s.hdr.sn}")
    cpls = tx_completions(out_dir)
    replaced = sorted(sn for sn in on_air if sn in dropped)
    seen = {}
    for c in cpls:
        seen.setdefault(c["sn"], []).append(c["status"])
    for sn in bodies:
        want = [TXS_KEY_REPLACED] if sn in replaced else [TXS_OK]
        if seen.get(sn) != want:
            report.error(f"SN {sn}: completions {seen.get(sn)}, model {want}")
    report.note(f"completions: {sum(1 for c in cpls if c['status'] == TXS_KEY_REPLACED)} "
                f"key replaced, {sum(1 for c in cpls if c['status'] == TXS_OK)} acknowledged")
    return report.finish()


def check_group(out_dir, name):
    """Group frames of two category rings under one group key: each opens
    under the group slot with its key ID, PNs come from the slot once each
    and rise in send order within each TID, bodies in ring order."""
    report = Report(name)
    words = info_words(out_dir)
    stations = int(info_value(words, "stations"))
    key_id = int(info_value(words, "group_key_id"))
    writes = key_writes(out_dir)
    slot = crypto.group_slot(stations, key_id)
    first_pn = [w for w in writes if w.slot == slot][0].tx_pn
    rings = ring_msdus(out_dir)
    sent = [s for s in sent_data(out_dir, report, writes,
                                 lambda hdr, kid: crypto.group_slot(stations, kid), fr.BROADCAST)
            if s.opened is not None]
    total = sum(len(v) for v in rings.values())
    for s in sent:
        if s.opened.key_id != key_id:
            report.error(f"{s.where}: key ID {s.opened.key_id}, descriptor {key_id}")
    pns = sorted(s.opened.pn for s in sent)
    if pns != list(range(first_pn, first_pn + total)):
        report.error(f"PNs {pns}, model {first_pn} to {first_pn + total - 1} once each")

    # Per TID: ring order and rising PNs
    ring_of_tid = {0: 1, 6: 3}
    for tid, ring in ring_of_tid.items():
        frames = sorted((s for s in sent if s.hdr.tid == tid), key=lambda s: (s.psdu.index, s.offset))
        bodies = [s.opened.body for s in frames]
        if bodies != [b for _, b in rings.get(ring, [])]:
            report.error(f"TID {tid}: {len(bodies)} bodies sent, ring {ring} queued "
                         f"{len(rings.get(ring, []))}, not equal in order")
        for a, b in zip(frames, frames[1:]):
            if b.opened.pn <= a.opened.pn:
                report.error(f"{b.where}: TID {tid} PN {b.opened.pn} after PN {a.opened.pn}")
        report.note(f"TID {tid}: PNs in send order {[s.opened.pn for s in frames]}")

    # Completions
    cpls = tx_completions(out_dir)
    if len(cpls) != total:
        report.error(f"{len(cpls)} completions, {total} frames queued")
    for c in cpls:
        if c["status"] != TXS_GROUP_SENT:
            report.error(f"completion {c['cookie']:08x}: status {c['status']}, model {TXS_GROUP_SENT}")
    return report.finish()


def check_tx_peak(out_dir, name, msdu_len):
    """Peak-rate transmit with CCMP: every MPDU opened, no zero-length
    delimiter, and the MSDU rate on air."""
    report = tx_report(out_dir, name, False)
    data = [p for p in tf.tx_psdus(out_dir) if p.rate.fmt == at.FMT_VHT and len(p.data) > 64]
    if not data:
        report.error("no data PPDU")
        return report.finish()
    for p in data:
        zeros = zero_delimiters(p)
        if zeros:
            report.error(f"PSDU {p.index} carries {zeros} zero-length delimiters")
    rate = data[0].rate
    phy_mbps = at.ndbps(rate) * at.CYC_PER_US / at.symbol_cycles(rate)
    air = sum(at.ppdu_cycles(p.rate, p.psdu_length) for p in data)
    span = data[-1].end_cycle - data[0].preamble_cycle
    bits = 8 * msdu_len * report.msdus_opened
    report.note(f"{len(data)} data PPDUs, {report.msdus_opened} MSDUs opened")
    report.note(f"MSDU rate while on air {bits / (air / at.CYC_PER_US):.1f} Mb/s, over the run "
                f"{bits / (span / at.CYC_PER_US):.1f} Mb/s, PHY rate {phy_mbps:.1f} Mb/s")
    return report.finish()


def check_key_switch(out_dir, name):
    """The station moves from key ID 0 to a new key in key ID 1 while SNs
    wait for retry: nothing is lost, each SN keeps the PN and key ID of its
    first transmission, and each key's PNs are consecutive in SN order."""
    report = Report(name)
    words = info_words(out_dir)
    station = int(info_value(words, "station"))
    info, msdus = tf.tx_msdus(out_dir)
    ssn = int(info["ssn"])
    writes = key_writes(out_dir)
    sent = [s for s in sent_data(out_dir, report, writes,
                                 lambda hdr, key_id: crypto.pairwise_slot(station, key_id),
                                 tf.addr_hex(info["peer"]))
            if s.opened is not None]
    sends = by_sn(sent)
    for sn, runs in sends.items():
        if len({s.opened.key_id for s in runs}) != 1:
            report.error(f"SN {sn} sent under key IDs {[s.opened.key_id for s in runs]}")
        check_same_pn(report, runs)
    for key_id in (0, 1):
        write = [w for w in writes if w.slot == crypto.pairwise_slot(station, key_id)][0]
        firsts = [sends[sn][0] for sn in sorted(sends, key=sn_order(ssn))
                  if sends[sn][0].opened.key_id == key_id]
        check_pn_run(report, f"key ID {key_id}", firsts, write.tx_pn)
        report.note(f"key ID {key_id}: SNs {[s.hdr.sn for s in firsts]}")
    bodies = {(ssn + i) % 4096: body for i, (_, _, _, body) in enumerate(msdus)}
    for s in sent:
        if s.opened.body != bodies.get(s.hdr.sn):
            report.error(f"{s.where}: body differs from MSDU {s.hdr.sn}")
    cpls = tx_completions(out_dir)
    got = sorted((c["sn"], c["status"]) for c in cpls)
    want = sorted((sn, TXS_OK) for sn in bodies)
    if got != want:
        report.error(f"completions {got}, model every SN once with TXS_OK")
    return report.finish()


def check_rx_group(out_dir, name, statuses):
    """Group frames outside any session, completed in arrival order with the
    statuses given (SN to status, RXS_OK for the rest). One replay counter per
    group slot and TID lets interleaved TIDs pass."""
    report = Report(name)
    sent = peer_mpdus(out_dir)
    cpls = rx_completions(out_dir)
    buffers = rx_buffers(out_dir)
    if [c["sn"] for c in cpls] != [m["sn"] for m in sent]:
        report.error(f"completions for SNs {[c['sn'] for c in cpls]}, model "
                     f"{[m['sn'] for m in sent]} (arrival order)")
    for c, m in zip(cpls, sent):
        status = statuses.get(m["sn"], RXS_OK)
        if c["status"] != status or c["in_session"] or c["tid"] != m["tid"]:
            report.error(f"SN {c['sn']} (TID {m['tid']}, PN {m['pn']}): status {c['status']} "
                         f"in_session {c['in_session']} TID {c['tid']}, model {status} 0 {m['tid']}")
            continue
        if status != RXS_OK:
            continue
        data, length = delivered_form(m)
        held = buffers.get(c["buf"], b"")
        if c["length"] != length or held[:len(data)] != data:
            report.error(f"SN {c['sn']}: length {c['length']} (model {length}) or buffer "
                         f"{c['buf']} differs from the model")
    report.note(f"{len(cpls)} completions, statuses {[c['status'] for c in cpls]}")
    return report.finish()


def fresh_pns(ssn, never_sent, first_pn):
    """PN each never-sent SN takes under a new key: SN order from the key's
    first PN, so no SN takes one before a lower never-sent SN has (R-3)."""
    order = sorted(never_sent, key=sn_order(ssn))
    return {sn: first_pn + k for k, sn in enumerate(order)}


def check_fresh_order(report, ssn, sent, rekey, first_pn):
    """First transmissions after a key write carry the model's fresh PNs, and
    none goes out before a lower SN that was still owed a PN."""
    first = {}
    for s in sent:
        if s.psdu.request_cycle >= rekey and s.opened is not None:
            first.setdefault(s.hdr.sn, s)
    want = fresh_pns(ssn, first.keys(), first_pn)
    for sn, s in first.items():
        if s.opened.pn != want[sn]:
            report.error(f"{s.where}: PN {s.opened.pn}, model {want[sn]} (R-3 order from "
                         f"PN {first_pn})")
    in_send_order = sorted(first.values(), key=lambda s: (s.psdu.index, s.offset))
    for k, s in enumerate(in_send_order):
        lower = [t for t in in_send_order[k + 1:]
                 if (t.hdr.sn - ssn) % 4096 < (s.hdr.sn - ssn) % 4096]
        if lower:
            report.error(f"{s.where}: sent under the new key ahead of lower SN {lower[0].hdr.sn}")
    return want


def rekey_phases(out_dir):
    """(first PSDU, write cycle) of each phase, from the info file."""
    words = info_words(out_dir)
    out = []
    for k, word in enumerate(words):
        if word == "phase":
            out.append((int(info_value(words[k:], "first_psdu")),
                        int(info_value(words[k:], "rekey"))))
    return out


def slot_state(slot_writes):
    """A function giving the latest write of the slot at or before a cycle, or None."""
    def state_at(cycle):
        held = [w for w in slot_writes if w.cycle <= cycle]
        return held[-1] if held else None
    return state_at


def check_slot_mpdu(report, where, psdu, mpdu, hdr, state, writes, slot, bodies):
    """One data MPDU against the slot state at its request. Returns (True, None) for a plain
    MPDU, else (False, the opened MPDU), or (False, None) when that state does not open it."""
    if not hdr.flags & fr.FLAG_PROTECTED:
        if state is not None and state.valid:
            report.error(f"{where}: sent plain while the slot was valid")
        if bytes(mpdu[hdr.header_len:-fr.FCS_LEN]) != bodies.get(hdr.sn):
            report.error(f"{where}: plain body differs from MSDU {hdr.sn}")
        return True, None
    opened = crypto.open_mpdu(writes, slot, mpdu, hdr.header_len, psdu.request_cycle)
    if opened is None or opened.write is not state:
        report.error(f"{where}: the key the slot held at the request does not open it")
        return False, None
    if opened.body != bodies.get(hdr.sn):
        report.error(f"{where}: body differs from MSDU {hdr.sn}")
    return False, opened


def check_key_plain(out_dir, name):
    """A key written to an empty slot while a plain A-MPDU is on air: MPDUs sent
    before the write are plain, every later one is protected under the new key
    with PNs in SN order, and every MSDU completes once as acknowledged."""
    report = Report(name)
    words = info_words(out_dir)
    station = int(info_value(words, "station"))
    rekey = int(info_value(words, "rekey"))
    info, msdus = tf.tx_msdus(out_dir)
    ssn = int(info["ssn"])
    peer = tf.addr_hex(info["peer"])
    writes = key_writes(out_dir)
    slot = crypto.pairwise_slot(station, TX_KEY_ID)
    new = [w for w in writes if w.slot == slot][0]
    bodies = {(ssn + i) % 4096: body for i, (_, _, _, body) in enumerate(msdus)}

    # Open every data MPDU: plain before the write, protected after it
    sent = []
    plain = []
    for psdu in tf.tx_psdus(out_dir):
        for offset, mpdu in psdu_mpdus(psdu):
            hdr = fr.parse_header(mpdu)
            if hdr.ftype != 2 or hdr.ra != peer:
                continue
            where = f"PSDU {psdu.index} octet {offset} (SN {hdr.sn})"
            if not hdr.flags & fr.FLAG_PROTECTED:
                if psdu.request_cycle >= rekey:
                    report.error(f"{where}: sent plain after the key write")
                if bytes(mpdu[hdr.header_len:-fr.FCS_LEN]) != bodies.get(hdr.sn):
                    report.error(f"{where}: plain body differs from MSDU {hdr.sn}")
                plain.append(hdr.sn)
                continue
            opened = crypto.open_mpdu(writes, slot, mpdu, hdr.header_len, psdu.request_cycle)
            if opened is None or psdu.request_cycle < rekey:
                report.error(f"{where}: protected but no key of the slot opens it then")
                continue
            if opened.body != bodies.get(hdr.sn):
                report.error(f"{where}: body differs from MSDU {hdr.sn}")
            sent.append(Sent(psdu, offset, hdr, mpdu, opened))
    if sent:
        dissect(out_dir, report, sent)

    # Fresh PNs in SN order, a retry on its first PN
    want = check_fresh_order(report, ssn, sent, rekey, new.tx_pn)
    for sn, sends in by_sn(sent).items():
        check_same_pn(report, sends)
    for sn in want:
        if sn in plain:
            report.error(f"SN {sn}: sent plain and then protected")
    missing = sorted(set(bodies) - set(plain) - set(want), key=sn_order(ssn))
    if missing:
        report.error(f"SNs {missing} never reached the peer")
    report.note(f"SNs {sorted(set(plain), key=sn_order(ssn))} sent plain before the write, SNs "
                f"{sorted(want, key=sn_order(ssn))} protected with PNs "
                f"{[want[sn] for sn in sorted(want, key=sn_order(ssn))]}")

    # Completions
    seen = {}
    for c in tx_completions(out_dir):
        seen.setdefault(c["sn"], []).append(c["status"])
    for sn in bodies:
        if seen.get(sn) != [TXS_OK]:
            report.error(f"SN {sn}: completions {seen.get(sn)}, model {[TXS_OK]}")
    return report.finish()


# Octets past the PHY position at the end of a key write within which a
# subframe may still start as sent; past them every subframe is zero-length
REKEY_MARGIN = 64


def check_rekey_psdu(out_dir, name):
    """The A-MPDU on air at a key write: only MPDUs that had started by then
    may go out whole, every later one goes out as zero-length delimiters and
    the declared length holds."""
    from . import trafficcheck as tc
    report = Report(name + "_psdu")
    words = info_words(out_dir)
    index = int(info_value(words, "rekey_psdu"))
    before = int(info_value(words, "rekey_octet_before"))
    after = int(info_value(words, "rekey_octet_after"))
    psdus = [p for p in tf.tx_psdus(out_dir) if p.index == index]
    if not psdus:
        report.error(f"no PSDU {index} recorded")
        return report.finish()
    psdu = psdus[0]
    tc.check_psdu(psdu, report)
    items, _ = tc.walk_vht(psdu, report)
    sent = [i[1] for i in items if i[0] == "mpdu"]
    late = [(i[1], i[2]) for i in items if i[0] == "late"]
    for offset in sent:
        if offset >= after + REKEY_MARGIN:
            report.error(f"PSDU {index}: MPDU at octet {offset} started after the key write "
                         f"(octets {before} to {after}) and went out whole")
    for offset, count in late:
        if offset + 4 * count <= before:
            report.error(f"PSDU {index}: zero-length delimiters at octets {offset} to "
                         f"{offset + 4 * count}, before the key write")
        elif offset < before:
            report.error(f"PSDU {index}: zero-length delimiters from octet {offset}, across the "
                         f"key write at octet {before}")
    if not [r for r in late if r[0] + 4 * r[1] > before]:
        report.error(f"PSDU {index}: no zero-length delimiters after the key write at octets "
                     f"{before} to {after}")
    report.note(f"key written while PSDU {index} was at octets {before} to {after}; MPDUs sent "
                f"at octets {sent}; zero-length runs at {late}")
    return report.finish()
