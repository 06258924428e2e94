"""Event counters predicted from what the testbench sent"""

import os

from . import airtime as at
from . import baseq as bq
from . import frames as fr
from . import tbfiles as tf

QOS_HEADER_LEN = 26
FCS_LEN = 4
AC_NAMES = ("BK", "BE", "VI", "VO")
STATION_COUNTERS = ("TX_MPDUS", "TX_OCTETS", "TX_RETRIES", "TX_DROPS", "BA_MISSED", "RX_MPDUS",
                    "RX_OCTETS")
FLAG_BAD_FCS = 1
FLAG_BAD_DELIM = 2
FLAG_FAKE_DELIM = 4
FAKE_DELIM_OFFSET = 36


def tid_ac(tid):
    """Access category of a TID, as the standard maps user priorities."""
    return {0: 1, 3: 1, 1: 0, 2: 0, 4: 2, 5: 2, 6: 3, 7: 3}[tid & 7]


def station_key(station, name):
    return f"CNT_STA_{name}({station})"


def ac_key(name, ac):
    return f"CNT_{name}({AC_NAMES[ac]})"


class Counters:
    """Expected counts. Counters not named stay at zero."""

    def __init__(self):
        self.values = {}

    def add(self, key, amount=1):
        self.values[key] = self.values.get(key, 0) + amount

    def station(self, station, name, amount=1):
        self.add(station_key(station, name), amount)


def rx_psdu_mpdus(data, mpdus, delivered, mac, tid):
    """Walk one peer PSDU as far as the PHY delivered it. Returns the MPDUs
    taken whole, whether one was cut, and the bad delimiters seen."""
    parsed = fr.parse_psdu(data, own_addrs=[mac])
    whole = []
    cut = False
    stop = delivered
    for mpdu in parsed.mpdus:
        end = mpdu.offset + 4 + mpdu.length
        if end <= delivered:
            whole.append(mpdu)
        elif mpdu.offset + 4 <= delivered:
            cut = True
            stop = mpdu.offset

    # Count the bad delimiters that arrived before the PHY error
    if stop >= len(data):
        bad_delims = parsed.bad_delimiters
    else:
        bad_delims = fr.parse_psdu(data[:stop], own_addrs=[mac]).bad_delimiters
    return whole, cut, bad_delims


def predict_rx(out_dir, counters, station, mac, ssn, tid):
    """Receive counters of a run in which the peer sent QoS data of one
    session: bad FCS, bad delimiters, MPDUs cut by a PHY error, and the
    MPDUs and octets delivered in order."""
    records = tf.rx_records(out_dir)
    ends = [(int(f[1]), int(f[3]) if len(f) > 3 else int(f[2]))
            for kind, f in tf.phy_events(out_dir) if kind == "RXEND"]
    rx = bq.Recipient(ssn=ssn)
    lengths = {}
    index = 0
    for record in records:
        if record[0] != "PSDU":
            if record[0] == "BAR":
                rx.block_ack_req(record[1])
                index += 1
            continue
        _, _, data, mpdus = record
        code, delivered = ends[index]
        index += 1
        whole, cut, bad_delims = rx_psdu_mpdus(data, mpdus, delivered, mac, tid)
        counters.add("CNT_BAD_DELIM", bad_delims)
        if cut:
            counters.add("CNT_PHY_ERR")
        for mpdu in whole:
            if not mpdu.fcs_ok:
                counters.add("CNT_BAD_FCS")
                continue
            hdr = fr.parse_header(mpdu.data)
            if hdr.ra != mac or hdr.fc0 != fr.FC_QOS_DATA:
                continue
            answer = rx.commit(hdr.sn)
            if answer == bq.STORE:
                lengths[hdr.sn] = mpdu.length - FCS_LEN
                rx.drain_result(hdr.sn)
            elif answer in (bq.DUPLICATE, bq.OLD):
                counters.add("CNT_DUPLICATE")
    for release in rx.take_released():
        if release.status == bq.RXS_OK:
            counters.station(station, "RX_MPDUS")
            counters.station(station, "RX_OCTETS", lengths[release.sn])
    return counters


# Long retry limit at reset (RETRY_LIMIT bits 15:8)
LONG_RETRY_LIMIT = 4


def predict_tx(counters, station, batches):
    """Transmit counters of a run made of batches. Each batch is a dict with
    the MSDU lengths sent in one A-MPDU ("lengths"), the index of an MSDU
    whose buffer reads all fail ("fetch_error"), the number of responses the PHY
    model lost for it ("lost"), and MSDUs sent with a bad FCS once ("bad").
    The retries of a completion are its MPDU's transmissions less one. A lost
    response is recovered by the BlockAckReq that follows, with no second
    transmission, and zero-length delimiters are no transmission."""
    for batch in batches:
        tid = batch["tid"]
        for index, length in enumerate(batch["lengths"]):
            if index == batch.get("fetch_error"):
                # Every plan reads the buffer again, fails and counts a retry,
                # until the long retry limit drops the MPDU
                counters.station(station, "TX_DROPS")
                counters.add("CNT_DMA_ERR", LONG_RETRY_LIMIT)
                continue
            counters.station(station, "TX_MPDUS")
            counters.station(station, "TX_OCTETS", QOS_HEADER_LEN + length + FCS_LEN)
            if index in batch.get("bad", ()):
                counters.station(station, "TX_RETRIES")
        counters.station(station, "BA_MISSED", batch.get("lost", 0))
        counters.add(ac_key("RESP_TIMEOUT", tid_ac(tid)), batch.get("lost", 0))
        if batch.get("txops") is not None:
            counters.add(ac_key("TXOP_WON", tid_ac(tid)), batch["txops"])
    return counters


def read_dump(path):
    """Counter values the testbench read back, by register name."""
    values = {}
    with open(path) as f:
        for line in f:
            parts = line.split()
            if len(parts) == 2:
                values[parts[0]] = int(parts[1], 0)
    if not values:
        raise ValueError(f"no counter values in {path}")
    return values


def compare(got, want, names=None):
    """Mismatch messages. Every register in the dump is compared, with zero
    expected where the model predicts no event, unless names limits the set."""
    errors = []
    for key in sorted(got):
        if names is not None and key not in names:
            continue
        expected = want.get(key, 0)
        if got[key] != expected:
            errors.append(f"{key} reads {got[key]}, model {expected}")
    for key in want:
        if key not in got and (names is None or key in names):
            errors.append(f"{key} was not read back")
    return errors


def predict_rx_single(out_dir, counters, station, mac):
    """Receive counters of QoS data MPDUs outside any session from a known
    station: each good one addressed to this block is delivered under that
    station and acknowledged."""
    for record in tf.rx_records(out_dir):
        if record[0] != "PSDU":
            continue
        parsed = fr.parse_psdu(record[2], own_addrs=[mac])
        for mpdu in parsed.mpdus:
            if not mpdu.fcs_ok:
                counters.add("CNT_BAD_FCS")
                continue
            hdr = fr.parse_header(mpdu.data)
            if hdr.ra != mac or hdr.fc0 != fr.FC_QOS_DATA:
                continue
            counters.station(station, "RX_MPDUS")
            counters.station(station, "RX_OCTETS", mpdu.length - FCS_LEN)
            counters.add("CNT_ACK_SENT")
    return counters


def air_ppdus(out_dir):
    """Peer PPDUs a test logged in cnt_air.txt, with the octets the PHY
    delivered taken from its receive-end events: (rate, data, delivered,
    rxend_cycle)."""
    delivered_at = {int(f[0]): int(f[3]) for kind, f in tf.phy_events(out_dir)
                    if kind == "RXEND" and len(f) > 3}
    out = []
    with open(os.path.join(out_dir, "cnt_air.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts or parts[0] != "PPDU":
                continue
            rxend = int(parts[4])
            if rxend not in delivered_at:
                raise ValueError(f"no receive end at cycle {rxend}")
            data = bytes.fromhex(parts[5])
            out.append((at.Rate.unpack(int(parts[1], 16)), data,
                        min(delivered_at[rxend], len(data)), rxend))
    return out


def predict_responses(out_dir, counters, station, mac, session_tid, ssn, buffers):
    """Receive and response counters of peer PPDUs to one station with one
    receive session. Each MPDU delivered whole with a good FCS is taken in
    order: a frame to another RA sets the NAV from its Duration, an RTS is
    answered by a CTS unless the NAV is set, a BlockAckReq moves the window,
    and QoS data takes a host buffer when it is stored. One response is
    counted per PPDU, as the response table of the specification gives it."""
    rx = bq.Recipient(ssn=ssn)
    lengths = {}
    last_kept = {}
    free = buffers
    nav_end = -1
    for rate, data, delivered, rxend in air_ppdus(out_dir):
        if rate.fmt == at.FMT_NON_HT:
            whole = []
            if delivered == len(data):
                whole = [fr.Parsed(0, len(data), True, data, fr.fcs_ok(data))]
            cut = not whole
            single = True
            bad_delims = 0
        else:
            whole, cut, bad_delims = rx_psdu_mpdus(data, None, delivered, mac, session_tid)
            parsed = fr.parse_psdu(data, own_addrs=[mac]).mpdus
            single = len(parsed) == 1 and parsed[0].eof
        counters.add("CNT_BAD_DELIM", bad_delims)
        if cut:
            counters.add("CNT_PHY_ERR")
        cts = False
        bar = False
        acked = False
        for mpdu in whole:
            if not mpdu.fcs_ok:
                counters.add("CNT_BAD_FCS")
                continue
            hdr = fr.parse_header(mpdu.data)
            if hdr.ra != mac:
                nav_end = max(nav_end, rxend + hdr.duration * at.CYC_PER_US)
                continue
            if hdr.fc0 == fr.FC_RTS:
                if nav_end > rxend:
                    counters.add("CNT_CTS_NAV")
                else:
                    cts = True
                continue
            if hdr.fc0 == fr.FC_BAR:
                if hdr.tid == session_tid:
                    rx.block_ack_req(hdr.sn)
                    bar = True
                    acked = True
                continue
            if hdr.fc0 != fr.FC_QOS_DATA:
                continue

            # The host buffer is reserved at the delimiter, before the SN is looked at
            if free == 0:
                counters.add("CNT_NO_BUFFER")
                continue
            if hdr.tid == session_tid:
                answer = rx.commit(hdr.sn)
                if answer == bq.STORE:
                    free -= 1
                    lengths[hdr.sn] = mpdu.length - FCS_LEN
                    rx.drain_result(hdr.sn)
                    acked = True
                elif answer in (bq.DUPLICATE, bq.OLD):
                    counters.add("CNT_DUPLICATE")
                    acked = answer == bq.DUPLICATE
            elif hdr.retry and last_kept.get(hdr.tid) == hdr.sn:
                counters.add("CNT_DUPLICATE")
                acked = True
            else:
                last_kept[hdr.tid] = hdr.sn
                free -= 1
                counters.station(station, "RX_MPDUS")
                counters.station(station, "RX_OCTETS", mpdu.length - FCS_LEN)
                acked = True
        if cts:
            counters.add("CNT_CTS_SENT")
        elif acked:
            counters.add("CNT_ACK_SENT" if single and not bar else "CNT_BA_SENT")
    for release in rx.take_released():
        if release.status == bq.RXS_OK:
            counters.station(station, "RX_MPDUS")
            counters.station(station, "RX_OCTETS", lengths[release.sn])
    return counters


def replay_responses(out_dir):
    """Run the peer PPDUs of a response counter test through predict_responses
    with the settings the test wrote to tb_info.txt. Returns the settings as
    integers (mac as bytes), the model's counts and the counters read back."""
    words = open(os.path.join(out_dir, "tb_info.txt")).read().split()
    setup = {key: int(words[words.index(key) + 1]) for key in ("station", "tid", "ssn", "buffers")}
    setup["mac"] = tf.addr_hex(words[words.index("mac") + 1])
    print("check: replaying the peer's PPDUs through the counter model")
    want = predict_responses(out_dir, Counters(), setup["station"], setup["mac"], setup["tid"],
                             setup["ssn"], setup["buffers"]).values
    got = read_dump(os.path.join(out_dir, "counters.txt"))
    return setup, want, got


def tx_air_frames(psdu):
    """(kind, tid, [(tid, sn)]) of one PSDU the block sent: kind is "data",
    "bar", "rts" or "other"."""
    if psdu.rate.fmt == at.FMT_NON_HT:
        fc0 = psdu.data[0] if psdu.data else 0
        if fc0 == fr.FC_BAR:
            return "bar", fr.parse_header(psdu.data).tid, []
        if fc0 == fr.FC_RTS:
            return "rts", None, []
        if fc0 != fr.FC_QOS_DATA:
            return "other", None, []
        hdr = fr.parse_header(psdu.data)
        return "data", hdr.tid, [(hdr.tid, hdr.sn)]
    mpdus = []
    for mpdu in fr.parse_psdu(psdu.data).mpdus:
        if mpdu.data[0] == fr.FC_BAR:
            return "bar", fr.parse_header(mpdu.data).tid, []
        if mpdu.data[0] == fr.FC_QOS_DATA:
            hdr = fr.parse_header(mpdu.data)
            mpdus.append((hdr.tid, hdr.sn))
    if not mpdus:
        return "other", None, []
    return "data", mpdus[0][0], mpdus


def predict_tx_air(out_dir, counters, station, batches):
    """Transmit counters of session traffic to one station, from what went on
    air and whether the peer answered it. A PSDU with sifs_start clear starts
    a TXOP of the category of its first MPDU or BlockAckReq, or of the frame
    after an RTS. A data PSDU or BlockAckReq with no response before the next
    transmit request is a response timeout and a missed exchange, and every
    MPDU in such a data PSDU counts a retry. An answered PSDU is taken as
    acknowledged whole, because the peer model answers every good MPDU. The
    retries of a completion are its MPDU's transmissions less one, where only
    an MPDU on air with its bits is a transmission and zero-length delimiters
    standing in for it are not.

    batches lists the MSDUs queued per session in ring order, as dicts with
    "tid", "lengths" and "outcome" ("ok" or "drop"), and each MSDU takes the
    next SN of its session from 0."""
    psdus = tf.tx_psdus(out_dir)
    answered = []
    for kind, fields in tf.phy_events(out_dir):
        if kind == "TXEND":
            answered.append(False)
        elif kind == "RESPONSE" and answered:
            answered[-1] = True
    if len(answered) < len(psdus):
        raise ValueError(f"{len(psdus)} PSDUs but {len(answered)} transmit ends")
    sends = {}
    for index, psdu in enumerate(psdus):
        kind, tid, mpdus = tx_air_frames(psdu)
        if kind == "data":
            for key in mpdus:
                sends[key] = sends.get(key, 0) + 1
        if not psdu.sifs_start:
            start_tid = tid
            if kind == "rts" and index + 1 < len(psdus):
                start_tid = tx_air_frames(psdus[index + 1])[1]
            if start_tid is not None:
                counters.add(ac_key("TXOP_WON", tid_ac(start_tid)))
        if kind not in ("data", "bar") or answered[index]:
            continue
        counters.add(ac_key("RESP_TIMEOUT", tid_ac(tid)))
        counters.station(station, "BA_MISSED")
        counters.add("CNT_RETRY", len(mpdus))
    next_sn = {}
    for batch in batches:
        tid = batch["tid"]
        for length in batch["lengths"]:
            sn = next_sn.get(tid, 0)
            next_sn[tid] = sn + 1
            # Take retries from the transmissions on air
            retries = min(max(sends.get((tid, sn), 0) - 1, 0), 15)
            counters.station(station, "TX_RETRIES", retries)
            if batch["outcome"] == "ok":
                counters.station(station, "TX_MPDUS")
                counters.station(station, "TX_OCTETS", QOS_HEADER_LEN + length + FCS_LEN)
            else:
                counters.station(station, "TX_DROPS")
                counters.add("CNT_DROP")
    return counters


def read_batches(out_dir, outcomes):
    """Batches of tx_batches.txt, each with the outcome its label maps to."""
    out = []
    with open(os.path.join(out_dir, "tx_batches.txt")) as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == "BATCH":
                out.append({"tid": int(parts[3]), "lengths": [int(p) for p in parts[4:]],
                            "outcome": outcomes[parts[1]]})
    return out
