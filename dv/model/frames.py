"""802.11 frames, A-MSDU and A-MPDU reference model

Byte strings are in air order. Multi-octet fields of the MAC header are little
endian, except the A-MSDU subframe length, which is big endian.
"""

from dataclasses import dataclass, field
import struct
import zlib

DELIM_SIGNATURE = 0x4E
DELIM_LEN = 4
FCS_LEN = 4

# Frame control, first octet (protocol version 0)
FC_MGMT = 0x00
FC_DATA = 0x08
FC_QOS_DATA = 0x88
FC_RTS = 0xB4
FC_CTS = 0xC4
FC_ACK = 0xD4
FC_BA = 0x94
FC_BAR = 0x84
FC_CF_END = 0xE4

# Frame control, second octet
FLAG_TO_DS = 0x01
FLAG_FROM_DS = 0x02
FLAG_RETRY = 0x08
FLAG_PROTECTED = 0x40
FLAG_ORDER = 0x80

# QoS control ack policy
ACK_NORMAL = 0
ACK_NO_ACK = 1
ACK_BLOCK = 3

QOS_AMSDU_PRESENT = 0x80

# HT Control field of the VHT variant with nothing requested
HT_CONTROL_VHT = 0x00000001

# Delimiter length encoding: the interface specification puts the 14-bit
# length in bits 15:2 as one field. The split form keeps bits 13:12 in bits
# 3:2 and bits 11:0 in bits 15:4.
DELIM_SPLIT_LENGTH = False

BROADCAST = b"\xff" * 6


def mac(addr):
    """Address as 6 octets, from 'aa:bb:..', an int (octet 0 in bits 7:0) or bytes."""
    if isinstance(addr, (bytes, bytearray)):
        return bytes(addr)
    if isinstance(addr, int):
        return addr.to_bytes(6, "little")
    return bytes(int(x, 16) for x in addr.split(":"))


def mac_int(addr):
    """Address as the 48-bit field of clm_pkg, first octet in bits 7:0."""
    return int.from_bytes(mac(addr), "little")


def mac_str(addr):
    return ":".join(f"{b:02x}" for b in mac(addr))


def is_group(addr):
    return bool(mac(addr)[0] & 1)


def fcs(data):
    """CRC-32 of the frame, as the 4 FCS octets."""
    return struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


def add_fcs(data):
    return bytes(data) + fcs(data)


def fcs_ok(mpdu):
    return len(mpdu) >= FCS_LEN and fcs(mpdu[:-FCS_LEN]) == mpdu[-FCS_LEN:]


def seq_ctrl(sn, frag=0):
    return ((sn & 0xFFF) << 4) | (frag & 0xF)


def frame_control(first, flags=0):
    return bytes([first, flags])


# MAC headers

def qos_data_header(ra, ta, addr3, sn, tid, duration=0, ack_policy=ACK_NORMAL,
                    amsdu=False, retry=False, ht_control=False, protected=False,
                    to_ds=False, from_ds=True):
    """QoS data header: 26 octets, or 30 with an HT Control field."""
    flags = ((FLAG_TO_DS if to_ds else 0) | (FLAG_FROM_DS if from_ds else 0)
             | (FLAG_RETRY if retry else 0) | (FLAG_PROTECTED if protected else 0)
             | (FLAG_ORDER if ht_control else 0))
    qos = (tid & 0xF) | (ack_policy & 3) << 5 | (QOS_AMSDU_PRESENT if amsdu else 0)
    hdr = (frame_control(FC_QOS_DATA, flags) + struct.pack("<H", duration) + mac(ra) + mac(ta)
           + mac(addr3) + struct.pack("<H", seq_ctrl(sn)) + struct.pack("<H", qos))
    if ht_control:
        hdr += struct.pack("<I", HT_CONTROL_VHT)
    return hdr


def data_header(ra, ta, addr3, sn, duration=0, retry=False, to_ds=False, from_ds=True):
    """Data header without QoS: 24 octets."""
    flags = ((FLAG_TO_DS if to_ds else 0) | (FLAG_FROM_DS if from_ds else 0)
             | (FLAG_RETRY if retry else 0))
    return (frame_control(FC_DATA, flags) + struct.pack("<H", duration) + mac(ra) + mac(ta)
            + mac(addr3) + struct.pack("<H", seq_ctrl(sn)))


def mgmt_header(subtype, ra, ta, bssid, sn, duration=0, retry=False):
    """Management header: 24 octets."""
    return (frame_control(FC_MGMT | (subtype & 0xF) << 4, FLAG_RETRY if retry else 0)
            + struct.pack("<H", duration) + mac(ra) + mac(ta) + mac(bssid)
            + struct.pack("<H", seq_ctrl(sn)))


def rts(ra, ta, duration):
    return add_fcs(frame_control(FC_RTS) + struct.pack("<H", duration) + mac(ra) + mac(ta))


def cts(ra, duration):
    return add_fcs(frame_control(FC_CTS) + struct.pack("<H", duration) + mac(ra))


def ack(ra, duration=0):
    return add_fcs(frame_control(FC_ACK) + struct.pack("<H", duration) + mac(ra))


def cf_end(ra, bssid):
    return add_fcs(frame_control(FC_CF_END) + struct.pack("<H", 0) + mac(ra) + mac(bssid))


def ba_control(tid, compressed=True, no_ack=False):
    return (int(no_ack) | (int(compressed) << 2) | (tid & 0xF) << 12)


def block_ack(ra, ta, tid, ssn, bitmap, duration=0):
    """Compressed block ack, 32 octets with FCS."""
    body = (struct.pack("<H", ba_control(tid)) + struct.pack("<H", seq_ctrl(ssn))
            + struct.pack("<Q", bitmap & (2**64 - 1)))
    return add_fcs(frame_control(FC_BA) + struct.pack("<H", duration) + mac(ra) + mac(ta) + body)


def block_ack_req(ra, ta, tid, ssn, duration=0):
    """Compressed BlockAckReq, 24 octets with FCS."""
    body = struct.pack("<H", ba_control(tid)) + struct.pack("<H", seq_ctrl(ssn))
    return add_fcs(frame_control(FC_BAR) + struct.pack("<H", duration) + mac(ra) + mac(ta) + body)


# A-MSDU

def amsdu_subframe(da, sa, msdu, last):
    """Subframe header, MSDU and padding to 4 octets unless it is the last."""
    sub = mac(da) + mac(sa) + struct.pack(">H", len(msdu)) + bytes(msdu)
    if not last:
        sub += bytes(-len(sub) % 4)
    return sub


def amsdu(subframes):
    """Join (da, sa, msdu) triples into an A-MSDU, the last left unpadded."""
    out = b""
    for i, (da, sa, msdu) in enumerate(subframes):
        out += amsdu_subframe(da, sa, msdu, i == len(subframes) - 1)
    return out


def parse_amsdu(body):
    """Split an A-MSDU into (da, sa, msdu) triples."""
    out = []
    pos = 0
    while pos + 14 <= len(body):
        da, sa = body[pos:pos + 6], body[pos + 6:pos + 12]
        (length,) = struct.unpack(">H", body[pos + 12:pos + 14])
        out.append((da, sa, body[pos + 14:pos + 14 + length]))
        pos += 14 + length
        pos += -pos % 4
    return out


def mpdu(header, body):
    """MAC header, body and FCS."""
    return add_fcs(bytes(header) + bytes(body))


# MPDU delimiter

def crc8(value16):
    """Delimiter CRC-8 over bits 15:0 (bit 0 first), x^8+x^2+x+1, preset to
    ones and complemented, with CRC bit 7 placed in delimiter bit 16."""
    reg = 0xFF
    for i in range(16):
        feedback = ((value16 >> i) & 1) ^ (reg >> 7)
        reg = (reg << 1) & 0xFF
        if feedback:
            reg ^= 0x07
    reg ^= 0xFF
    return int(f"{reg:08b}"[::-1], 2)


def delimiter_word(length, eof=False, split=None):
    split = DELIM_SPLIT_LENGTH if split is None else split
    if split:
        low16 = int(eof) | ((length >> 12) & 3) << 2 | (length & 0xFFF) << 4
    else:
        low16 = int(eof) | (length & 0x3FFF) << 2
    return low16 | crc8(low16) << 16 | DELIM_SIGNATURE << 24


def delimiter(length, eof=False, split=None):
    return struct.pack("<I", delimiter_word(length, eof, split))


def delimiter_length(word, split=None):
    split = DELIM_SPLIT_LENGTH if split is None else split
    if split:
        return ((word >> 4) & 0xFFF) | ((word >> 2) & 3) << 12
    return (word >> 2) & 0x3FFF


def delimiter_good(word):
    return (word >> 24) == DELIM_SIGNATURE and ((word >> 16) & 0xFF) == crc8(word & 0xFFFF)


ZERO_DELIMITER = delimiter(0, False)
EOF_DELIMITER = delimiter(0, True)


def ampdu_subframe(mpdu_bytes, eof=False):
    """Delimiter, MPDU and padding to 4 octets."""
    sub = delimiter(len(mpdu_bytes), eof) + bytes(mpdu_bytes)
    return sub + bytes(-len(sub) % 4)


def late_subframe(mpdu_len):
    """Zero-length delimiters in place of an MPDU that was not ready."""
    count = (DELIM_LEN + mpdu_len + (-mpdu_len % 4)) // DELIM_LEN
    return ZERO_DELIMITER * count


def ampdu(mpdus, late=()):
    """A-MPDU of MPDUs, every subframe padded; indices in late go out as
    zero-length delimiters of the same length. A single MPDU gets EOF set."""
    single = len(mpdus) == 1
    out = b""
    for i, m in enumerate(mpdus):
        out += late_subframe(len(m)) if i in late else ampdu_subframe(m, eof=single)
    return out


def eof_pad(apep, psdu_len):
    """EOF padding from the end of the A-MPDU to the PSDU length."""
    room = psdu_len - apep
    if room < 0:
        raise ValueError("A-MPDU longer than the PSDU")
    return EOF_DELIMITER * (room // 4) + bytes(room % 4)


def vht_psdu(mpdus, psdu_len=None, late=()):
    """VHT PSDU: the A-MPDU and EOF padding up to psdu_len."""
    body = ampdu(mpdus, late)
    if psdu_len is None:
        return body
    return body + eof_pad(len(body), psdu_len)


def peek_header_sane(data, own_addrs=None):
    """Sanity check behind a delimiter candidate: version 0, an aggregatable
    type (data, QoS data, management, BlockAckReq, block ack) and an RA this
    block accepts."""
    if len(data) < 10:
        return False
    first = data[0]
    if first & 3:
        return False
    ftype = (first >> 2) & 3
    subtype = first >> 4
    if ftype == 3:
        return False
    if ftype == 1 and subtype not in (8, 9):
        return False
    if own_addrs is not None:
        ra = bytes(data[4:10])
        if ra not in [mac(a) for a in own_addrs] and not is_group(ra):
            return False
    return True


@dataclass
class Parsed:
    """One MPDU found in a PSDU."""

    offset: int
    length: int
    eof: bool
    data: bytes
    fcs_ok: bool
    resynced: bool = False


@dataclass
class ParseResult:
    mpdus: list = field(default_factory=list)
    bad_delimiters: int = 0
    zero_delimiters: int = 0
    eof_delimiters: int = 0
    resyncs: list = field(default_factory=list)


def parse_psdu(psdu, max_mpdu=11454, own_addrs=None):
    """Walk the delimiters of a VHT PSDU on 4-octet boundaries. After a bad
    delimiter every later boundary is a candidate, and one is taken only when
    the header behind it passes the sanity check."""
    out = ParseResult()
    pos = 0
    hunting = False
    while pos + DELIM_LEN <= len(psdu):
        (word,) = struct.unpack("<I", psdu[pos:pos + DELIM_LEN])
        length = delimiter_length(word)
        eof = bool(word & 1)
        rest = len(psdu) - pos - DELIM_LEN
        good = delimiter_good(word) and length <= max_mpdu and length <= rest
        if good and hunting and length:
            good = peek_header_sane(psdu[pos + DELIM_LEN:pos + DELIM_LEN + 10], own_addrs)
        if not good:
            if not hunting:
                out.bad_delimiters += 1
            hunting = True
            pos += DELIM_LEN
            continue
        if length == 0:
            if eof:
                out.eof_delimiters += 1
            else:
                out.zero_delimiters += 1
            pos += DELIM_LEN
            continue
        data = bytes(psdu[pos + DELIM_LEN:pos + DELIM_LEN + length])
        if hunting:
            out.resyncs.append(pos)
        out.mpdus.append(Parsed(pos, length, eof, data, fcs_ok(data), hunting))
        hunting = False
        pos += DELIM_LEN + length
        pos += -pos % 4
    return out


@dataclass
class Header:
    """Fields of a parsed MAC header."""

    fc0: int
    flags: int
    duration: int
    ra: bytes
    ta: bytes = b""
    addr3: bytes = b""
    sn: int = 0
    tid: int = 0
    ack_policy: int = 0
    amsdu: bool = False
    header_len: int = 10

    @property
    def ftype(self):
        return (self.fc0 >> 2) & 3

    @property
    def subtype(self):
        return self.fc0 >> 4

    @property
    def retry(self):
        return bool(self.flags & FLAG_RETRY)


def parse_header(frame):
    """Parse the MAC header of an MPDU (FCS included or not)."""
    fc0, flags = frame[0], frame[1]
    (duration,) = struct.unpack("<H", frame[2:4])
    hdr = Header(fc0, flags, duration, bytes(frame[4:10]))
    ftype = (fc0 >> 2) & 3
    if ftype == 1:
        if fc0 in (FC_RTS, FC_BA, FC_BAR, FC_CF_END):
            hdr.ta = bytes(frame[10:16])
            hdr.header_len = 16
        if fc0 in (FC_BA, FC_BAR):
            (ctl, ssc) = struct.unpack("<HH", frame[16:20])
            hdr.tid = ctl >> 12
            hdr.sn = ssc >> 4
        return hdr
    hdr.ta = bytes(frame[10:16])
    hdr.addr3 = bytes(frame[16:22])
    (sc,) = struct.unpack("<H", frame[22:24])
    hdr.sn = sc >> 4
    hdr.header_len = 24
    if fc0 == FC_QOS_DATA:
        (qos,) = struct.unpack("<H", frame[24:26])
        hdr.tid = qos & 0xF
        hdr.ack_policy = (qos >> 5) & 3
        hdr.amsdu = bool(qos & QOS_AMSDU_PRESENT)
        hdr.header_len = 26
    if flags & FLAG_ORDER and ftype == 2:
        hdr.header_len += 4
    return hdr


def block_ack_fields(frame):
    """(ra, ta, tid, ssn, bitmap) of a compressed block ack."""
    if len(frame) != 32 or frame[0] != FC_BA:
        raise ValueError("not a compressed block ack")
    (ctl, ssc, bitmap) = struct.unpack("<HHQ", frame[16:28])
    return bytes(frame[4:10]), bytes(frame[10:16]), ctl >> 12, ssc >> 4, bitmap


def worked_example_mpdu(sn=0, last_padded=False, ra="02:00:00:00:00:02",
                        ta="02:00:00:00:00:01", msdus=5):
    """An MPDU of the first worked example: 30-octet header, five A-MSDU
    subframes of 1,500-octet MSDUs."""
    hdr = qos_data_header(ra, ta, ta, sn, tid=0, amsdu=msdus > 1, ht_control=True)
    payloads = [bytes([(sn + i) & 0xFF]) * 1500 for i in range(msdus)]
    if msdus == 1:
        return mpdu(hdr, payloads[0])
    subs = [(ra, ta, p) for p in payloads]
    body = amsdu(subs)
    if last_padded:
        body += bytes(-len(body) % 4)
    return mpdu(hdr, body)


def pack_beats(data, width=8):
    """Split a byte string into little-endian integer beats (first octet in
    bits 7:0) and the byte count of the last beat."""
    beats = []
    for pos in range(0, len(data), width):
        chunk = data[pos:pos + width]
        beats.append(int.from_bytes(chunk, "little"))
    return beats, (len(data) - 1) % width + 1 if data else 0
