"""Event counters predicted from what the testbench sent"""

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


def predict_tx(counters, station, batches):
    """Transmit counters of a run made of batches. Each batch is a dict with
    the MSDU lengths sent in one A-MPDU ("lengths"), the index of an MSDU
    whose buffer read fails ("fetch_error"), the number of responses the PHY
    model lost for it ("lost"), and MSDUs sent with a bad FCS once ("bad")."""
    for batch in batches:
        tid = batch["tid"]
        for index, length in enumerate(batch["lengths"]):
            if index == batch.get("fetch_error"):
                counters.station(station, "TX_DROPS")
                counters.add("CNT_DMA_ERR")
                continue
            counters.station(station, "TX_MPDUS")
            counters.station(station, "TX_OCTETS", QOS_HEADER_LEN + length + FCS_LEN)
            retries = batch.get("lost", 0) + (1 if index in batch.get("bad", ()) else 0)
            counters.station(station, "TX_RETRIES", retries)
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
