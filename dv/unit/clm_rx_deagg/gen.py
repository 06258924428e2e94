#!/usr/bin/env python3
"""Write receive deaggregator stimuli and expected results."""

import json
import os
import random
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

import baseq  # noqa: E402
import frames as fr  # noqa: E402

OWN = "02:00:00:00:00:01"
OTHER = "02:00:00:00:00:77"
BSSID = "02:00:00:00:00:15"
STATIONS = {1: "02:00:00:00:00:11", 2: "02:00:00:00:00:12", 5: "02:00:00:00:00:15",
            6: "02:00:00:00:00:16"}
# Largest MPDU of each station, as max_mpdu_e (0: 3,895, 1: 7,991, 2: 11,454 octets)
STATION_MAX = {1: 2, 2: 2, 5: 2, 6: 0}
MAX_MPDU_OCTETS = [3895, 7991, 11454]
SESSIONS = {0: (1, 0, 100), 3: (2, 5, 4000)}

FMT_NON_HT = 0
FMT_VHT = 2
RXEND_OK = 0
RXEND_CARRIER_LOST = 2
RXEND_DECODE_ERR = 4

RXF = {"data": 0, "qos": 1, "mgmt": 2, "rts": 3, "cts": 4, "ack": 5, "ba": 6, "bar": 7,
       "cf_end": 8, "other": 9}
ANSWER_CODE = {baseq.STORE: 0, baseq.DUPLICATE: 1, baseq.OLD: 2, baseq.REFUSE: 3}
REQ_OFFER, REQ_COMMIT, REQ_BAR = 0, 1, 2
NON_QOS_TID = 15


def bss_of(hdr):
    """BSSID field picked by To DS and From DS, None for four addresses."""
    ds = hdr.flags & (fr.FLAG_TO_DS | fr.FLAG_FROM_DS)
    if ds == 0:
        return hdr.addr3
    if ds == fr.FLAG_TO_DS:
        return hdr.ra
    if ds == fr.FLAG_FROM_DS:
        return hdr.ta
    return None


def frame_kind(hdr):
    if hdr.ftype == 2:
        return "qos" if hdr.subtype & 8 else "data"
    if hdr.ftype == 0:
        return "mgmt"
    if hdr.ftype == 1:
        return {11: "rts", 12: "cts", 13: "ack", 9: "ba", 8: "bar", 14: "cf_end",
                15: "cf_end"}.get(hdr.subtype, "other")
    return "other"


class Reference:
    """Expected behaviour of the deaggregator, from the frame rules."""

    def __init__(self):
        self.accept_group = False
        self.sta_by_addr = {fr.mac(a): i for i, a in STATIONS.items()}
        self.sess_by_key = {(s, t): i for i, (s, t, _) in SESSIONS.items()}
        self.recipients = {i: baseq.Recipient(ssn) for i, (_, _, ssn) in SESSIONS.items()}
        self.dup_cache = {}
        self.drained = {0}
        self.exp = {k: [] for k in ("rsv", "req", "close", "data", "ctrl", "nav", "rxend",
                                    "req_per_ppdu", "sta")}
        self.events = {k: 0 for k in ("bad_delim", "bad_fcs", "cut", "no_space", "duplicate",
                                      "refused", "stored", "phy_error", "other_bss")}
        self.answers = []
        # Setup count that the reorder engine reports for each session
        self.gens = {0: 5, 3: 14}

    def mpdu(self, data, complete, staged, single, summary, vht=False, arrived=None):
        length = len(data)
        self.exp["rsv"].append(length) if staged else None
        good = complete and fr.fcs_ok(data)
        if not complete:
            self.events["cut"] += 1
        elif not good:
            self.events["bad_fcs"] += 1
        hdr = fr.parse_header(data)
        kind = frame_kind(hdr)
        # Only data and management frames take a buffer, so only they count,
        # and only once Frame Control has arrived to give the type
        typed = complete or (arrived is not None and arrived >= 4)
        if not staged and typed and kind in ("data", "qos", "mgmt"):
            self.events["no_space"] += 1
        to_us = hdr.ra == fr.mac(OWN)
        group = fr.is_group(hdr.ra)
        station = self.sta_by_addr.get(hdr.ta) if kind not in ("cts", "ack") else None
        # An aggregated MPDU longer than its station allows counts as a bad delimiter
        if good and vht and station is not None and length > MAX_MPDU_OCTETS[STATION_MAX[station]]:
            good = False
            self.events["bad_delim"] += 1
        tid = hdr.tid if kind in ("qos", "ba", "bar") else NON_QOS_TID
        qos = kind == "qos"
        session = None
        if station is not None and (qos or kind == "bar"):
            session = self.sess_by_key.get((station, tid))
        sc = struct.unpack("<H", data[22:24])[0] if len(data) >= 24 else 0
        if good and station is not None:
            self.exp["sta"].append([station, length])
        # Group data is taken only from the own BSS, group management from any
        bss_ok = kind == "mgmt" or bss_of(hdr) == fr.mac(BSSID)
        storable = kind in ("data", "qos", "mgmt") and (
            to_us or (group and self.accept_group and bss_ok))
        if good and group and self.accept_group and kind in ("data", "qos") and not bss_ok:
            self.events["other_bss"] += 1
        # A session MPDU without staging space or a host buffer is not committed
        in_session = good and storable and to_us and qos and session is not None
        commit = in_session and staged
        bar = good and to_us and kind == "bar" and session is not None
        plain = good and storable and not in_session
        # The offer waits for the word holding QoS Control, and a cut MPDU
        # delivers only its whole words
        offered = len(data) > 24 if complete else (arrived or 0) >= 32
        if qos and to_us and session is not None and offered:
            self.exp["req"].append([REQ_OFFER, session, hdr.sn])
        answer = None
        if commit:
            self.exp["req"].append([REQ_COMMIT, session, hdr.sn])
            answer = self.recipients[session].commit(hdr.sn)
            self.answers.append(ANSWER_CODE[answer] + 4 * self.gens[session])
            if answer == baseq.STORE and session in self.drained:
                self.recipients[session].drain_result(hdr.sn)
        if bar:
            self.exp["req"].append([REQ_BAR, session, hdr.sn])
            self.recipients[session].block_ack_req(hdr.sn)
        # Only a kept MPDU is recorded, so the retry of one dropped for want of
        # space is new, and a retry that finds no space is only counted as such
        duplicate = False
        if plain and to_us and station is not None and staged:
            # QoS data by TID, data without QoS and management in slots of their own
            key = (station, "qos", tid) if qos else (station, kind)
            duplicate = hdr.retry and self.dup_cache.get(key) == sc
            if not duplicate:
                self.dup_cache[key] = sc
        store = staged and ((commit and answer == baseq.STORE) or (plain and not duplicate))
        if (plain and duplicate) or (commit and answer in (baseq.DUPLICATE, baseq.OLD)):
            self.events["duplicate"] += 1
        if commit and answer == baseq.REFUSE:
            self.events["refused"] += 1
        if store:
            self.events["stored"] += 1
        if staged:
            close = {"skip": int(not store), "length": length}
            if store:
                close.update(in_session=int(commit), session=session if commit else None,
                             session_gen=self.gens[session] if commit else 0,
                             station=station, tid=tid, sn=hdr.sn)
                self.exp["data"].append(data.hex())
            self.exp["close"].append(close)
        if good and to_us and kind in ("cts", "ack", "ba"):
            ctrl = {"frame": RXF[kind], "ta": fr.mac_int(hdr.ta) if hdr.ta else 0}
            if kind == "ba":
                ctrl.update(tid=hdr.tid, ssn=hdr.sn, bitmap=fr.block_ack_fields(data)[4])
            self.exp["ctrl"].append(ctrl)
        if good and ((not to_us and hdr.duration < 0x8000) or kind == "cf_end"):
            self.exp["nav"].append([hdr.duration if hdr.duration < 0x8000 else 0,
                                    int(kind == "rts"), int(kind == "cf_end")])
        # Receive-end summary
        if good:
            summary["any_good"] = 1
            # A session MPDU is acknowledged only when stored or a duplicate
            acked = staged and ((commit and answer in (baseq.STORE, baseq.DUPLICATE)) or plain)
            if to_us and single and hdr.ack_policy == 0 and acked:
                summary.update(ack=1, duration=hdr.duration, ta=fr.mac_int(hdr.ta))
            if commit and not single and hdr.ack_policy == 0:
                summary.update(ba=1, duration=hdr.duration, ta=fr.mac_int(hdr.ta), sess_hit=1,
                               session=session, tid=tid)
            if to_us and kind == "rts":
                summary.update(rts=1, duration=hdr.duration, ta=fr.mac_int(hdr.ta))
            if bar:
                summary.update(bar=1, duration=hdr.duration, ta=fr.mac_int(hdr.ta), sess_hit=1,
                               session=session, tid=tid, bar_ssn=hdr.sn)


def bad_delimiters_seen(psdu, received, max_mpdu):
    """Bad delimiters that start a resync within the received octets."""
    count = 0
    pos = 0
    hunting = False
    while pos + 4 <= min(len(psdu), received):
        (word,) = struct.unpack("<I", psdu[pos:pos + 4])
        length = fr.delimiter_length(word)
        good = (fr.delimiter_good(word) and length <= max_mpdu
                and length <= len(psdu) - pos - 4)
        if good and hunting and length:
            good = fr.peek_header_sane(psdu[pos + 4:pos + 14], [OWN])
        if not good:
            count += 0 if hunting else 1
            hunting = True
            pos += 4
        elif length == 0:
            pos += 4
        else:
            hunting = False
            pos += 4 + length + (-length % 4)
    return count


class Writer:
    def __init__(self, ref, rng):
        self.ref = ref
        self.rng = rng
        self.lines = []
        self.name = ""

    def emit(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def ppdu(self, name, fmt, psdu, cut_beats=None, error=RXEND_OK, space=(1, 1), gaps=True,
             first_after_reset=False, max_mpdu=11454):
        """Drive one PPDU and add its expected results."""
        requests = len(self.ref.exp["req"])
        self.emit("NOTE", name)
        if not first_after_reset:
            self.emit("SPACE", *space)
        self.emit("RXSTART", fmt, len(psdu))
        beats, _ = fr.pack_beats(psdu)
        delivered = len(beats) if cut_beats is None else cut_beats
        for beat in beats[:delivered]:
            if gaps and self.rng.random() < 0.2:
                self.emit("GAP", self.rng.randint(1, 3))
            self.emit("BEAT", f"{beat:016x}")
        self.emit("RXEND", error)
        self.emit("IDLE", 60)
        received = min(len(psdu), delivered * 8)
        staged = space[0] and space[1]
        summary = {"vht": int(fmt == FMT_VHT), "any_good": 0, "ack": 0, "ba": 0, "rts": 0,
                   "bar": 0, "sess_hit": 0}
        if fmt == FMT_NON_HT:
            mpdus = [(0, len(psdu), True)]
        else:
            parsed = fr.parse_psdu(psdu, max_mpdu=max_mpdu, own_addrs=[OWN])
            self.ref.events["bad_delim"] += bad_delimiters_seen(psdu, received, max_mpdu)
            mpdus = [(p.offset + 4, p.length, p.eof) for p in parsed.mpdus]
        for start, length, eof in mpdus:
            complete = start + length <= received
            if start > received:
                # The scan never reached this delimiter
                continue
            self.ref.mpdu(psdu[start:start + length], complete, staged, eof, summary,
                          vht=fmt == FMT_VHT, arrived=received - start)
        if error != RXEND_OK:
            self.ref.events["phy_error"] += 1
        summary["error"] = int(error != RXEND_OK or not summary["any_good"])
        self.ref.exp["rxend"].append(summary)
        self.ref.exp["req_per_ppdu"].append(len(self.ref.exp["req"]) - requests)

    def ppdu_ignored(self, name, fmt, psdu, enable_at=None):
        """Drive one PPDU that starts while the receiver is disabled.

        The PPDU leaves no trace, also when the receiver is enabled again at
        beat enable_at, in the middle of it."""
        self.emit("NOTE", name)
        self.emit("SPACE", 1, 1)
        self.emit("RXEN", 0)
        self.emit("RXSTART", fmt, len(psdu))
        for i, beat in enumerate(fr.pack_beats(psdu)[0]):
            if i == enable_at:
                self.emit("RXEN", 1)
            self.emit("BEAT", f"{beat:016x}")
        self.emit("RXEND", RXEND_OK)
        self.emit("IDLE", 60)
        self.emit("RXEN", 1)

    def ppdu_disabled_during(self, name, fmt, psdu, disable_at):
        """Drive one PPDU whose receiver is disabled at beat disable_at.

        The PPDU started while enabled, so it is received whole."""
        self.emit("NOTE", name)
        self.emit("SPACE", 1, 1)
        self.emit("RXSTART", fmt, len(psdu))
        beats = fr.pack_beats(psdu)[0]
        for i, beat in enumerate(beats):
            if i == disable_at:
                self.emit("RXEN", 0)
            self.emit("BEAT", f"{beat:016x}")
        self.emit("RXEND", RXEND_OK)
        self.emit("IDLE", 60)
        self.emit("RXEN", 1)
        summary = {"vht": int(fmt == FMT_VHT), "any_good": 0, "ack": 0, "ba": 0, "rts": 0,
                   "bar": 0, "sess_hit": 0}
        requests = len(self.ref.exp["req"])
        assert fmt == FMT_NON_HT
        self.ref.mpdu(psdu, True, True, True, summary)
        summary["error"] = int(not summary["any_good"])
        self.ref.exp["rxend"].append(summary)
        self.ref.exp["req_per_ppdu"].append(len(self.ref.exp["req"]) - requests)

    def reset_in_ppdu(self, name, fmt, psdu, beats):
        """Start a PPDU and reset the block after a few beats."""
        self.emit("NOTE", name)
        self.emit("SPACE", 1, 1)
        self.emit("RXSTART", fmt, len(psdu))
        for beat in fr.pack_beats(psdu)[0][:beats]:
            self.emit("BEAT", f"{beat:016x}")
        self.emit("RESET")
        self.ref.dup_cache = {}
        self.ref.sta_by_addr = {}
        self.ref.sess_by_key = {}

    def tables(self):
        """Write the station and session tables."""
        for idx, addr in STATIONS.items():
            self.emit("STA", idx, 1, f"{fr.mac_int(addr):012x}", STATION_MAX[idx])
        for idx, (sta, tid, _) in SESSIONS.items():
            self.emit("SESS", idx, 1, sta, tid)
        self.ref.sta_by_addr = {fr.mac(a): i for i, a in STATIONS.items()}
        self.ref.sess_by_key = {(st, t): i for i, (st, t, _) in SESSIONS.items()}


def qos_mpdu(sta, sn, tid=0, size=100, ack_policy=0, retry=False, ra=OWN, body=None,
             duration=44):
    hdr = fr.qos_data_header(ra, STATIONS.get(sta, sta), OWN, sn, tid, duration=duration,
                             ack_policy=ack_policy, retry=retry)
    if body is None:
        body = bytes((sn * 7 + i) & 0xFF for i in range(size))
    return fr.mpdu(hdr, body)


def data_mpdu(sta, sn, size=60, retry=False, ra=OWN, duration=44):
    ta = STATIONS.get(sta, sta)
    hdr = fr.data_header(ra, ta, OWN, sn, duration=duration, retry=retry)
    return fr.mpdu(hdr, bytes((sn + i) & 0xFF for i in range(size)))


def corrupt(data, index):
    data = bytearray(data)
    data[index] ^= 0x5A
    return bytes(data)


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = random.Random(7)
    ref = Reference()
    w = Writer(ref, rng)

    # Configure address, stations and sessions
    w.emit("CFG", f"{fr.mac_int(OWN):012x}", 0, f"{fr.mac_int(BSSID):012x}")
    w.tables()

    # Plain A-MPDU in one session
    mp = [qos_mpdu(1, 100 + i, size=60 + 13 * i) for i in range(4)]
    w.ppdu("ampdu_good", FMT_VHT, fr.vht_psdu(mp, len(fr.ampdu(mp)) + 11))

    # Bad FCS and a bad delimiter with resync
    mp = [qos_mpdu(1, 104 + i, size=80 + i) for i in range(5)]
    mp[1] = corrupt(mp[1], 40)
    body = bytearray(fr.ampdu(mp))
    off = len(fr.ampdu_subframe(mp[0])) + len(fr.ampdu_subframe(mp[1]))
    body[off + 2] ^= 0x01
    w.ppdu("bad_fcs_bad_delim", FMT_VHT, bytes(body))

    # A delimiter and a signature inside a payload ahead of a resync
    fake = fr.delimiter(40) + bytes(8) + fr.delimiter(16)
    payload = bytes(16) + fake + bytes(20) + bytes([0x4E] * 8)
    mp = [qos_mpdu(1, 110, body=bytes(2) + payload), qos_mpdu(1, 111, size=50),
          qos_mpdu(1, 112, size=70)]
    body = bytearray(fr.ampdu(mp))
    body[0] ^= 0x80
    w.ppdu("signature_in_payload", FMT_VHT, bytes(body))

    # Zero-length delimiters between MPDUs and EOF padding
    mp = [qos_mpdu(1, 113 + i, size=41 + i) for i in range(3)]
    body = (fr.ampdu_subframe(mp[0]) + fr.ZERO_DELIMITER * 3 + fr.ampdu_subframe(mp[1])
            + fr.ZERO_DELIMITER + fr.ampdu_subframe(mp[2]))
    body += fr.eof_pad(len(body), len(body) + 4 * 5 + 3)
    w.ppdu("zero_and_eof", FMT_VHT, body)

    # PHY error in mid-MPDU
    mp = [qos_mpdu(1, 116 + i, size=200) for i in range(3)]
    psdu = fr.vht_psdu(mp)
    w.ppdu("phy_error_mid", FMT_VHT, psdu, cut_beats=(len(fr.ampdu_subframe(mp[0])) + 120) // 8,
           error=RXEND_DECODE_ERR)

    # Staging full, then no host buffer
    mp = [qos_mpdu(1, 119 + i, size=64) for i in range(2)]
    w.ppdu("staging_full", FMT_VHT, fr.vht_psdu(mp), space=(0, 1))
    mp = [qos_mpdu(1, 121 + i, size=64) for i in range(2)]
    w.ppdu("no_host_buffer", FMT_VHT, fr.vht_psdu(mp), space=(1, 0))

    # Non-HT frames addressed elsewhere and control frames
    w.ppdu("data_elsewhere", FMT_NON_HT, data_mpdu(5, 7, ra=OTHER, duration=300))
    w.ppdu("rts_to_us", FMT_NON_HT, fr.rts(OWN, STATIONS[2], 500))
    w.ppdu("rts_elsewhere", FMT_NON_HT, fr.rts(OTHER, STATIONS[2], 600))
    w.ppdu("cts_to_us", FMT_NON_HT, fr.cts(OWN, 200))
    w.ppdu("ack_to_us", FMT_NON_HT, fr.ack(OWN))
    w.ppdu("ba_to_us", FMT_NON_HT, fr.block_ack(OWN, STATIONS[2], 5, 3000,
                                                 0xF0F0_1234_8765_00FF))
    w.ppdu("bar_to_us", FMT_NON_HT, fr.block_ack_req(OWN, STATIONS[2], 5, 4010, duration=60))
    w.ppdu("cf_end", FMT_NON_HT, fr.cf_end(fr.BROADCAST, OWN))

    # Control frames and a data frame while no host buffer is free
    w.ppdu("ack_no_buffer", FMT_NON_HT, fr.ack(OWN), space=(1, 0))
    w.ppdu("ba_no_buffer", FMT_NON_HT, fr.block_ack(OWN, STATIONS[2], 5, 3000,
                                                     0x0000_0000_0000_0001), space=(1, 0))
    w.ppdu("bar_no_staging", FMT_NON_HT, fr.block_ack_req(OWN, STATIONS[2], 5, 4010,
                                                          duration=60), space=(0, 1))
    w.ppdu("data_no_buffer", FMT_NON_HT, data_mpdu(5, 8, duration=0), space=(1, 0))

    # Group frames with and without acceptance
    w.ppdu("group_refused", FMT_NON_HT, data_mpdu(5, 9, ra=fr.BROADCAST, duration=0))
    w.emit("CFG", f"{fr.mac_int(OWN):012x}", 1, f"{fr.mac_int(BSSID):012x}")
    ref.accept_group = True
    w.ppdu("group_accepted", FMT_NON_HT, data_mpdu(5, 10, ra=fr.BROADCAST, duration=0))

    # Group data of another BSS is dropped and counted, in every address form
    w.ppdu("group_other_bss", FMT_NON_HT, data_mpdu(6, 11, ra=fr.BROADCAST, duration=0))
    hdr = fr.data_header(fr.BROADCAST, STATIONS[5], OTHER, 12, to_ds=False, from_ds=False)
    w.ppdu("group_other_bss_addr3", FMT_NON_HT, fr.mpdu(hdr, bytes(40)))
    hdr = fr.data_header(fr.BROADCAST, STATIONS[6], BSSID, 13, to_ds=False, from_ds=False)
    w.ppdu("group_own_bss_addr3", FMT_NON_HT, fr.mpdu(hdr, bytes(40)))
    hdr = fr.data_header(fr.BROADCAST, STATIONS[5], BSSID, 14, to_ds=True, from_ds=True)
    w.ppdu("group_four_addresses", FMT_NON_HT, fr.mpdu(hdr, bytes(40)))
    mp = [qos_mpdu(6, 60 + i, tid=1, ra=fr.BROADCAST, ack_policy=1) for i in range(2)]
    w.ppdu("group_ampdu_other_bss", FMT_VHT, fr.vht_psdu(mp))

    # Duplicates outside sessions
    w.ppdu("single_data", FMT_NON_HT, data_mpdu(5, 20))
    w.ppdu("single_data_retry", FMT_NON_HT, data_mpdu(5, 20, retry=True))
    w.ppdu("single_data_next", FMT_NON_HT, data_mpdu(5, 21, retry=True))
    w.ppdu("qos_no_session", FMT_NON_HT, qos_mpdu(5, 30, tid=6))
    w.ppdu("qos_no_session_retry", FMT_NON_HT, qos_mpdu(5, 30, tid=6, retry=True))

    # Data without QoS, management and QoS TID 15 keep separate duplicate records
    w.ppdu("data_sn_50", FMT_NON_HT, data_mpdu(5, 50))
    mgmt = fr.mpdu(fr.mgmt_header(13, OWN, STATIONS[5], STATIONS[5], 50, retry=True), bytes(24))
    w.ppdu("mgmt_retry_sn_50", FMT_NON_HT, mgmt)
    w.ppdu("mgmt_retry_again", FMT_NON_HT, mgmt)
    w.ppdu("qos_tid15_sn_50", FMT_NON_HT, qos_mpdu(5, 50, tid=15, retry=True))
    w.ppdu("data_retry_sn_50", FMT_NON_HT, data_mpdu(5, 50, retry=True))

    # A retry of MPDUs dropped for want of a host buffer or staging space is
    # stored and acknowledged, and a retry of a kept one without a buffer is
    # dropped without an ACK and still matches later
    w.ppdu("qos_no_buffer", FMT_NON_HT, qos_mpdu(5, 3294, tid=3), space=(1, 0))
    w.ppdu("qos_no_buffer_again", FMT_NON_HT, qos_mpdu(5, 3294, tid=3, retry=True),
           space=(1, 0))
    w.ppdu("qos_retry_kept", FMT_NON_HT, qos_mpdu(5, 3294, tid=3, retry=True))
    w.ppdu("qos_retry_duplicate", FMT_NON_HT, qos_mpdu(5, 3294, tid=3, retry=True))
    w.ppdu("qos_retry_no_buffer", FMT_NON_HT, qos_mpdu(5, 3294, tid=3, retry=True),
           space=(1, 0))
    w.ppdu("qos_retry_duplicate_again", FMT_NON_HT, qos_mpdu(5, 3294, tid=3, retry=True))
    w.ppdu("qos_next", FMT_NON_HT, qos_mpdu(5, 3295, tid=3))
    w.ppdu("data_no_staging", FMT_NON_HT, data_mpdu(5, 77), space=(0, 1))
    w.ppdu("data_retry_kept", FMT_NON_HT, data_mpdu(5, 77, retry=True))
    mp = [qos_mpdu(5, 900 + i, tid=4, ack_policy=0) for i in range(2)]
    w.ppdu("ampdu_no_buffer", FMT_VHT, fr.vht_psdu(mp), space=(1, 0))
    w.ppdu("vht_single_retry_kept", FMT_VHT,
           fr.vht_psdu([qos_mpdu(5, 901, tid=4, retry=True)]))

    # Nothing is taken while the receiver is disabled, and the enable acts
    # only at a PPDU start
    w.ppdu_ignored("rx_disabled_qos", FMT_NON_HT, qos_mpdu(5, 3400, tid=2))
    w.ppdu_ignored("rx_disabled_rts", FMT_NON_HT, fr.rts(OWN, STATIONS[2], 500))
    w.ppdu_ignored("rx_disabled_elsewhere", FMT_NON_HT, data_mpdu(5, 7, ra=OTHER, duration=300))
    mp = [qos_mpdu(1, 126 + i, size=120) for i in range(3)]
    w.ppdu_ignored("rx_disabled_ampdu", FMT_VHT, fr.vht_psdu(mp))
    w.ppdu_ignored("rx_enabled_mid_ppdu", FMT_NON_HT, qos_mpdu(5, 3401, tid=2, size=200),
                   enable_at=3)
    w.ppdu_disabled_during("rx_disabled_mid_ppdu", FMT_NON_HT,
                           qos_mpdu(5, 3402, tid=2, size=200), disable_at=3)
    w.ppdu("rx_enabled_again", FMT_NON_HT, qos_mpdu(5, 3400, tid=2, retry=True))

    # Reorder answers other than store
    mp = [qos_mpdu(1, 120), qos_mpdu(1, 124), qos_mpdu(1, 124, retry=True)]
    w.ppdu("duplicate_and_old", FMT_VHT, fr.vht_psdu(mp))
    mp = [qos_mpdu(2, 4020 + i, tid=5, size=30) for i in (0, 64)]
    w.ppdu("slot_conflict", FMT_VHT, fr.vht_psdu(mp))

    # Peer limit: once a good MPDU names a 3,895-octet peer, a later longer delimiter is bad
    mp = [qos_mpdu(6, 50, tid=2, size=1000), qos_mpdu(6, 51, tid=2, size=200),
          qos_mpdu(6, 52, tid=2, size=3900), qos_mpdu(6, 53, tid=2, size=200)]
    w.ppdu("peer_limit", FMT_VHT, fr.vht_psdu(mp), max_mpdu=MAX_MPDU_OCTETS[STATION_MAX[6]])

    # Peer limit on the first MPDU, found when its FCS names the station
    mp = [qos_mpdu(6, 60, tid=2, size=3900), qos_mpdu(6, 61, tid=2, size=200)]
    w.ppdu("peer_limit_first", FMT_VHT, fr.vht_psdu(mp))
    mp = [qos_mpdu(6, 62, tid=2, size=3865), qos_mpdu(6, 63, tid=2, size=200)]
    w.ppdu("peer_limit_first_fits", FMT_VHT, fr.vht_psdu(mp))

    # VHT single MPDU with EOF set
    w.ppdu("vht_single", FMT_VHT, fr.vht_psdu([qos_mpdu(1, 125)]) + fr.EOF_DELIMITER * 2)

    # Session MPDUs alone: no ACK for an old SN, an ACK for a duplicate of a held one
    w.ppdu("vht_single_old", FMT_VHT, fr.vht_psdu([qos_mpdu(1, 90)]))
    w.ppdu("non_ht_single_old", FMT_NON_HT, qos_mpdu(1, 4000))
    w.ppdu("vht_single_duplicate", FMT_VHT, fr.vht_psdu([qos_mpdu(1, 125, retry=True)]))

    # Last MPDU ending right at receive end, short MPDUs back to back
    mp = [qos_mpdu(2, (4090 + i) % 4096, tid=5, size=0) for i in range(8)]
    w.ppdu("short_tail", FMT_VHT, fr.vht_psdu(mp), gaps=False)

    # A bad last delimiter, then zero-length delimiters whose units read as a sane header
    mp = [qos_mpdu(2, 2, tid=5, size=60), qos_mpdu(2, 3, tid=5, size=52)]
    body = bytearray(fr.ampdu_subframe(mp[0]) + fr.ampdu_subframe(mp[1]))
    body[len(fr.ampdu_subframe(mp[0])) + 2] ^= 0x01
    body += fr.ZERO_DELIMITER * 2
    body += fr.eof_pad(len(body), len(body) + 4 * 6)
    w.ppdu("resync_zero_length", FMT_VHT, bytes(body))

    # No host buffer and a receive end just after a delimiter, so the cut
    # MPDU has no octet and no type, then one cut after its first word
    for extra in (0, 8):
        mp = [qos_mpdu(1, 121, size=60), qos_mpdu(1, 122, size=60)]
        first = len(fr.ampdu_subframe(mp[0]))
        size = 60
        while (first + 4) % 8:
            size += 1
            mp[0] = qos_mpdu(1, 121, size=size)
            first = len(fr.ampdu_subframe(mp[0]))
        psdu = fr.vht_psdu(mp)
        w.ppdu(f"no_buffer_cut_{extra}", FMT_VHT, psdu, cut_beats=(first + 4 + extra) // 8,
               error=RXEND_CARRIER_LOST, space=(1, 0))

    # Random A-MPDUs with corruption, zero-length delimiters and cuts
    sn = 130
    for n in range(40):
        count = rng.randint(1, 10)
        mp = []
        for _ in range(count):
            mp.append(qos_mpdu(1, sn % 4096, size=rng.randint(0, 1500)))
            sn += 1
        if rng.random() < 0.5:
            i = rng.randrange(count)
            mp[i] = corrupt(mp[i], rng.randrange(len(mp[i])))
        body = b""
        for m in mp:
            body += fr.ZERO_DELIMITER * (rng.random() < 0.2) * rng.randint(1, 3)
            body += fr.ampdu_subframe(m)
        body = bytearray(body)
        if count > 1 and rng.random() < 0.5:
            i = rng.randrange(1, count)
            off = body.find(fr.delimiter(len(mp[i])), 4)
            if off > 0:
                body[off + rng.randrange(4)] ^= 1 << rng.randrange(8)
        psdu = bytes(body) + fr.eof_pad(0, 4 * rng.randint(0, 4) + rng.randint(0, 3))
        cut = None
        error = RXEND_OK
        if rng.random() < 0.1:
            cut = rng.randint(1, (len(psdu) + 7) // 8)
            error = RXEND_CARRIER_LOST
        space = (1, 1) if rng.random() < 0.9 else (rng.randint(0, 1), 0)
        w.ppdu(f"random_{n}", FMT_VHT, psdu, cut_beats=cut, error=error, space=space)

    # Reset in mid-PPDU, a PPDU in the first cycle after it, then traffic again
    mp = [qos_mpdu(1, sn + i, size=200) for i in range(3)]
    w.reset_in_ppdu("reset_mid_ppdu", FMT_VHT, fr.vht_psdu(mp), beats=4)
    w.ppdu("first_after_reset", FMT_NON_HT, fr.rts(OWN, STATIONS[2], 700), first_after_reset=True)
    w.ppdu("data_before_tables", FMT_NON_HT, data_mpdu(5, 40))
    w.tables()
    mp = [qos_mpdu(1, sn + i, size=90) for i in range(3)]
    w.ppdu("ampdu_after_reset", FMT_VHT, fr.vht_psdu(mp))
    w.ppdu("single_after_reset", FMT_NON_HT, data_mpdu(5, 40, retry=True))

    w.lines = [f"ANS {a}" for a in ref.answers] + w.lines
    w.emit("DONE")
    with open(os.path.join(out, "stimulus.txt"), "w") as f:
        f.write("\n".join(w.lines) + "\n")
    expected = dict(ref.exp)
    expected["events"] = ref.events
    with open(os.path.join(out, "expected.json"), "w") as f:
        json.dump(expected, f, indent=1)
    print(f"gen: {len(ref.exp['rxend'])} PPDUs, {len(ref.exp['close'])} staged MPDUs, "
          f"{len(ref.answers)} commits")


if __name__ == "__main__":
    main()
