"""Octets on air against the host buffers of the MPDUs

The testbench fills the host memory around every transmit buffer with
nonzero octets. Every MPDU on air must then be exactly the MAC header of the
interface specification, the octets of its buffers in order (in A-MSDU
subframes with the descriptors' DA and SA, padded with zeros), and the FCS.
A protected MPDU is sealed with the reference model and cryptography and
compared whole, and its plaintext is opened and compared as well.
"""

import os
import sys

from cryptography.exceptions import InvalidTag

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import crypto  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402
from model.cryptocheck import Report, info_value, info_words, tx_completions  # noqa: E402

TXS_OK = 0
BLOCK_ACK_LEN = 32
ACK_LEN = 14
CTRL_FRAMES = (fr.FC_BAR, fr.FC_RTS)
FIRST_SESSION_RING = 4
KEY_ID = 0
HT_CONTROL_LEN = 4


class Msdu:
    """One MSDU the testbench queued, in ring order."""

    def __init__(self, index, parts):
        self.index = index
        self.ring = int(parts[1])
        self.cookie = int(parts[2], 16)
        self.da = tf.addr_hex(parts[3])
        self.sa = tf.addr_hex(parts[4])
        self.descs = int(parts[5])
        self.ht_control = parts[6] == "1"
        self.body = bytes.fromhex(parts[7])


def read_msdus(out_dir):
    out = []
    with open(os.path.join(out_dir, "tail_msdus.txt")) as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == "MSDU":
                out.append(Msdu(len(out), parts))
    return out


def duration_rate(basic_rates):
    """Rate index the Duration is timed at: the highest basic rate up to 24 Mb/s."""
    rates = [i for i in range(5) if basic_rates >> i & 1]
    return max(rates) if rates else 0


def plan_from_completions(report, msdus, cpls):
    """SN to the MSDUs of its MPDU, from each completion's cookie and descriptor count."""
    by_cookie = {m.cookie: m.index for m in msdus}
    plan = {}
    covered = []
    for c in cpls:
        if c["status"] != TXS_OK:
            report.error(f"completion of cookie {c['cookie']:08x} SN {c['sn']}: status "
                         f"{c['status']}, model {TXS_OK}")
        if c["cookie"] not in by_cookie:
            report.error(f"completion with cookie {c['cookie']:08x} names no queued MSDU")
            continue
        index = by_cookie[c["cookie"]]
        descs = 0
        members = []
        while descs < c["msdus"] and index < len(msdus):
            members.append(index)
            descs += msdus[index].descs
            index += 1
        if descs != c["msdus"]:
            report.error(f"completion of cookie {c['cookie']:08x}: {c['msdus']} descriptors do not "
                         f"end on an MSDU")
        if c["sn"] in plan:
            report.error(f"two completions carry SN {c['sn']}")
        plan[c["sn"]] = members
        covered += members
    if sorted(covered) != list(range(len(msdus))):
        report.error(f"completions cover MSDUs {sorted(covered)}, model each of 0 to "
                     f"{len(msdus) - 1} once")
    return plan


def subframes(psdu, report):
    """MPDUs of a PSDU. A VHT PSDU is walked delimiter by delimiter, and every
    padding octet and the EOF padding must be zero."""
    data = psdu.data
    if psdu.rate.fmt == at.FMT_NON_HT:
        return [(0, data)]
    out = []
    pos = 0
    eof_padding = False
    while pos + fr.DELIM_LEN <= len(data):
        word = int.from_bytes(data[pos:pos + fr.DELIM_LEN], "little")
        if not fr.delimiter_good(word) or word & 2:
            report.error(f"PSDU {psdu.index} octet {pos}: delimiter {word:08x} is not good")
            return out
        length = fr.delimiter_length(word)
        if length == 0:
            if word & 1:
                eof_padding = True
            elif eof_padding:
                report.error(f"PSDU {psdu.index} octet {pos}: zero-length delimiter without EOF "
                             f"inside the EOF padding")
            pos += fr.DELIM_LEN
            continue
        if eof_padding:
            report.error(f"PSDU {psdu.index} octet {pos}: MPDU after the EOF padding began")
        if pos + fr.DELIM_LEN + length > len(data):
            report.error(f"PSDU {psdu.index} octet {pos}: MPDU of {length} octets runs past the PSDU")
            return out
        out.append((pos + fr.DELIM_LEN, data[pos + fr.DELIM_LEN:pos + fr.DELIM_LEN + length]))
        pos += fr.DELIM_LEN + length
        pad = -pos % 4
        if any(data[pos:pos + pad]):
            report.error(f"PSDU {psdu.index} octet {pos}: subframe padding {data[pos:pos + pad].hex()}"
                         f" is not zero")
        pos += pad
    if any(data[pos:]):
        report.error(f"PSDU {psdu.index} octet {pos}: EOF padding {data[pos:].hex()} is not zero")
    return out


def first_difference(got, want):
    for k in range(min(len(got), len(want))):
        if got[k] != want[k]:
            return k
    return min(len(got), len(want))


def region_of(offset, header_len, protected, total):
    if offset < header_len:
        return "MAC header"
    if protected and offset < header_len + crypto.SECURITY_HEADER_LEN:
        return "security header"
    if offset >= total - fr.FCS_LEN:
        return "FCS"
    return "body"


def check(out_dir, name):
    report = Report(name)
    words = info_words(out_dir)
    mac = tf.addr_hex(info_value(words, "mac"))
    bssid = tf.addr_hex(info_value(words, "bssid"))
    peer = tf.addr_hex(info_value(words, "peer"))
    ring = int(info_value(words, "ring"))
    tid = int(info_value(words, "tid"))
    ssn = int(info_value(words, "ssn", "0"))
    basic_rates = int(info_value(words, "basic_rates"))
    msdus = read_msdus(out_dir)
    keys_path = os.path.join(out_dir, "crypto_keys.txt")
    writes = crypto.read_key_writes(keys_path) if os.path.exists(keys_path) else []
    key = writes[-1] if writes else None
    plan = plan_from_completions(report, msdus, tx_completions(out_dir))
    report.note(f"{len(msdus)} MSDUs on ring {ring} in {len(plan)} MPDUs, "
                f"{'protected with ' + key.cipher if key else 'unprotected'}")

    rate_index = duration_rate(basic_rates)
    seen = set()
    checked = 0
    octets = 0
    for psdu in tf.tx_psdus(out_dir):
        session_ppdu = psdu.rate.fmt == at.FMT_VHT and ring >= FIRST_SESSION_RING
        response = BLOCK_ACK_LEN if session_ppdu else ACK_LEN
        duration = at.ceil_us(at.SIFS_CYC + at.ctrl_cycles(rate_index, response))
        sent_here = set()
        for offset, mpdu in subframes(psdu, report):
            where = f"PSDU {psdu.index} octet {offset}"
            if not fr.fcs_ok(mpdu):
                report.error(f"{where}: bad FCS over {len(mpdu)} octets, first octets "
                             f"{mpdu[:4].hex()}")
            if mpdu[0] in CTRL_FRAMES:
                continue
            hdr = fr.parse_header(mpdu)
            if mpdu[0] != fr.FC_QOS_DATA or hdr.sn not in plan:
                report.error(f"{where}: frame control {mpdu[:2].hex()} SN {hdr.sn}, model QoS data "
                             f"of a completed SN")
                if hdr.sn in plan:
                    sent_here.add(hdr.sn)
                continue
            members = [msdus[i] for i in plan[hdr.sn]]
            amsdu = hdr.amsdu
            if not amsdu and len(members) > 1:
                report.error(f"{where} SN {hdr.sn}: {len(members)} MSDUs without A-MSDU Present")
            if amsdu:
                body = fr.amsdu([(m.da, m.sa, m.body) for m in members])
            else:
                body = members[0].body
            header = fr.qos_data_header(peer, mac, bssid if amsdu else members[0].sa, hdr.sn, tid,
                                        duration=duration, amsdu=amsdu, retry=hdr.sn in seen,
                                        ht_control=members[0].ht_control)

            # The block sends HT Control as four zero octets
            if members[0].ht_control:
                header = header[:-HT_CONTROL_LEN] + bytes(HT_CONTROL_LEN)
            if key is not None:
                pn = key.tx_pn + (hdr.sn - ssn) % 4096
                want = fr.add_fcs(crypto.protect(key.cipher, key.key, header, body, pn, KEY_ID,
                                                 key.spp))
                try:
                    _, _, plain = crypto.unprotect(key.cipher, key.key, mpdu[:-fr.FCS_LEN],
                                                   hdr.header_len, key.spp)
                    if plain != body:
                        k = first_difference(plain, body)
                        report.error(f"{where} SN {hdr.sn}: plaintext differs from the buffers at "
                                     f"octet {k} of {len(body)}")
                except InvalidTag:
                    report.error(f"{where} SN {hdr.sn}: MIC wrong, does not open under the key")
            else:
                want = fr.mpdu(header, body)
            if mpdu != want:
                k = first_difference(mpdu, want)
                region = region_of(k, len(header), key is not None, len(want))
                report.error(f"{where} SN {hdr.sn}: {len(mpdu)} octets, model {len(want)}, first "
                             f"difference at octet {k} ({region}): {mpdu[k:k + 8].hex()} where "
                             f"the model has {want[k:k + 8].hex()}")
            checked += 1
            octets += len(mpdu)
            sent_here.add(hdr.sn)
        seen |= sent_here

    missing = sorted(set(plan) - seen)
    if missing:
        report.error(f"SNs {missing} completed but never went on air whole")
    report.note(f"{checked} MPDU transmissions, {octets} octets compared with the model")
    return report.finish()


def main(name):
    return check(sys.argv[1], name)
