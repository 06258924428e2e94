"""CCMP-128 and GCMP-256 reference for protected MPDUs

Builds the AAD, nonce and security header of an MPDU and calls
cryptography's AESCCM and AESGCM, so a payload the block encrypts or decrypts
can be checked against an independent implementation. KeyCache models the key
slots' generations, transmit PNs and receive replay counters.
"""

import struct

from cryptography.exceptions import InvalidTag
from cryptography.hazmat.primitives.ciphers.aead import AESCCM, AESGCM

from . import frames as fr

CCMP_128 = "ccmp128"
GCMP_256 = "gcmp256"
MIC_LEN = {CCMP_128: 8, GCMP_256: 16}
KEY_LEN = {CCMP_128: 16, GCMP_256: 32}
SECURITY_HEADER_LEN = 8


def security_header(pn, key_id):
    """PN0, PN1, reserved, key ID octet with Ext IV set, PN2 to PN5."""
    pn_bytes = pn.to_bytes(6, "little")
    return bytes([pn_bytes[0], pn_bytes[1], 0, 0x20 | (key_id & 3) << 6]) + pn_bytes[2:]


def parse_security_header(data):
    pn = int.from_bytes(bytes([data[0], data[1]]) + data[4:8], "little")
    return pn, data[3] >> 6


def is_qos(header):
    """QoS data subtype of a data frame."""
    return header[0] & 0x8C == 0x88


def four_address(header):
    return header[1] & fr.FLAG_TO_DS and header[1] & fr.FLAG_FROM_DS


def qos_offset(header):
    return 30 if four_address(header) else 24


def header_len(header):
    """MAC header octets of a data MPDU, HT Control included."""
    length = 24 + (6 if four_address(header) else 0)
    if is_qos(header):
        length += 2 + (4 if header[1] & fr.FLAG_ORDER else 0)
    return length


def aad(header, spp=False):
    """AAD of a data MPDU header (HT Control left out). The A-MSDU Present
    bit of QoS Control is kept only for SPP A-MSDU, as the standard requires."""
    fc0, fc1 = header[0], header[1]
    qos = is_qos(header)
    fc0_masked = fc0 & ~0x70 if (fc0 >> 2) & 3 == 2 else fc0
    fc1_masked = (fc1 & ~0x38) | 0x40
    if qos:
        fc1_masked &= ~0x80
    out = bytes([fc0_masked, fc1_masked]) + header[4:22]
    (sc,) = struct.unpack("<H", header[22:24])
    out += struct.pack("<H", sc & 0x000F)
    if four_address(header):
        out += header[24:30]
    if qos:
        out += bytes([header[qos_offset(header)] & (0x8F if spp else 0x0F), 0])
    return out


def nonce(cipher, header, pn):
    a2 = header[10:16]
    pn_be = pn.to_bytes(6, "big")
    if cipher == CCMP_128:
        priority = header[qos_offset(header)] & 0x0F if is_qos(header) else 0
        return bytes([priority]) + a2 + pn_be
    return a2 + pn_be


def _engine(cipher, key):
    if len(key) != KEY_LEN[cipher]:
        raise ValueError(f"{cipher} takes a {KEY_LEN[cipher]}-octet key")
    if cipher == CCMP_128:
        return AESCCM(key, tag_length=MIC_LEN[cipher])
    return AESGCM(key)


def protect(cipher, key, header, body, pn, key_id=0, spp=False):
    """Protected MPDU without FCS: header with Protected set, security
    header, encrypted body and MIC."""
    header = bytearray(header)
    header[1] |= fr.FLAG_PROTECTED
    header = bytes(header)
    sealed = _engine(cipher, key).encrypt(nonce(cipher, header, pn), bytes(body), aad(header, spp))
    return header + security_header(pn, key_id) + sealed


def unprotect(cipher, key, frame, header_len, spp=False):
    """(pn, key_id, body) of a protected MPDU without FCS. Raises
    cryptography's InvalidTag on a MIC failure."""
    header = frame[:header_len]
    pn, key_id = parse_security_header(frame[header_len:header_len + SECURITY_HEADER_LEN])
    sealed = frame[header_len + SECURITY_HEADER_LEN:]
    body = _engine(cipher, key).decrypt(nonce(cipher, header, pn), bytes(sealed), aad(header, spp))
    return pn, key_id, body


def overhead(cipher):
    """Octets a protected MPDU adds: security header and MIC."""
    return SECURITY_HEADER_LEN + MIC_LEN[cipher]


# Key cache of the crypto unit
REPLAY_PASS = 0
REPLAY_REPLAY = 1
REPLAY_KEY_OLD = 2
GEN_MOD = 256
GEN_READ_MOD = 16
PN_MOD = 1 << 48


class KeyCache:
    """Key slots with their generation, transmit PN and receive replay
    counters, as the interface specification states them."""

    def __init__(self, slots):
        self.slots = slots
        self.valid = [False] * slots
        self.gen = [0] * slots
        self.cipher = [CCMP_128] * slots
        self.key = [bytes(32)] * slots
        self.spp = [False] * slots
        self.tx_pn = [0] * slots
        self.written = [False] * slots
        self.replay_counter = {}

    def write(self, slot, cipher, key, tx_pn, spp=False, valid=True):
        """Whole slot write: the generation steps and the slot's replay
        counters restart at zero."""
        if slot >= self.slots:
            return
        self.valid[slot] = valid
        self.gen[slot] = (self.gen[slot] + 1) % GEN_MOD
        self.cipher[slot] = cipher
        self.key[slot] = key
        self.spp[slot] = spp
        self.tx_pn[slot] = tx_pn
        self.written[slot] = True
        for tid in range(16):
            self.replay_counter[(slot, tid)] = 0

    def state(self, slot):
        """Slot state as the table window reads it back: (written since
        reset, valid, cipher, SPP A-MSDU flag, generation bits 3:0, next
        transmit PN).
        PN, cipher and flag of a slot never written are undefined, and the key
        is never read."""
        return (self.written[slot], self.valid[slot], self.cipher[slot], self.spp[slot],
                self.gen[slot] % GEN_READ_MOD, self.tx_pn[slot])

    def take_pn(self, slot):
        """(valid, generation, PN); the slot's PN steps when it is valid."""
        if slot >= self.slots or not self.valid[slot]:
            return False, self.gen[slot] if slot < self.slots else 0, None
        pn = self.tx_pn[slot]
        self.tx_pn[slot] = (pn + 1) % PN_MOD
        return True, self.gen[slot], pn

    def replay(self, slot, tid, gen, pn):
        """Replay check; the counter moves only on a pass."""
        if slot >= self.slots or not self.valid[slot] or self.gen[slot] != gen:
            return REPLAY_KEY_OLD
        if pn > self.replay_counter[(slot, tid)]:
            self.replay_counter[(slot, tid)] = pn
            return REPLAY_PASS
        return REPLAY_REPLAY


# Key slots of the key table
def pairwise_slot(station, key_id):
    return 2 * station + key_id


def group_slot(stations, key_id):
    return 2 * stations + key_id


CIPHER_CODE = {0: CCMP_128, 1: GCMP_256}


class KeyWrite:
    """One key slot write as a test made it, at a clock cycle."""

    def __init__(self, cycle, slot, cipher, key, tx_pn, spp, valid):
        self.cycle = cycle
        self.slot = slot
        self.cipher = cipher
        self.key = key
        self.tx_pn = tx_pn
        self.spp = spp
        self.valid = valid

    def __repr__(self):
        return f"slot {self.slot} write at cycle {self.cycle}"


def read_key_writes(path):
    """KEY lines of a testbench file: cycle, slot, cipher code, key octets
    (octet 0 first), first transmit PN, SPP flag and valid flag."""
    writes = []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts or parts[0] != "KEY":
                continue
            cipher = CIPHER_CODE[int(parts[3])]
            key = bytes.fromhex(parts[4])[:KEY_LEN[cipher]]
            writes.append(KeyWrite(int(parts[1]), int(parts[2]), cipher, key, int(parts[5]),
                                   parts[6] == "1", parts[7] == "1"))
    return writes


class Opened:
    """A protected MPDU opened with the reference implementation."""

    def __init__(self, pn, key_id, body, write, current):
        self.pn = pn
        self.key_id = key_id
        self.body = body
        self.write = write
        self.current = current


def open_mpdu(writes, slot, mpdu, header_length, cycle):
    """Decrypt an MPDU (FCS included) with the key that slot held at cycle.
    When that fails, every older key of the slot is tried, so the caller can
    tell a replaced key from a corrupt MIC. Returns None if no key opens it."""
    frame = bytes(mpdu[:-fr.FCS_LEN])
    history = [w for w in writes if w.slot == slot and w.cycle <= cycle]
    for index, write in enumerate(reversed(history)):
        if not write.valid:
            continue
        try:
            pn, key_id, body = unprotect(write.cipher, write.key, frame, header_length, write.spp)
        except InvalidTag:
            continue
        return Opened(pn, key_id, body, write, index == 0)
    return None


# Peer side: seal the MPDUs a test sends
SEAL_CORRUPT_MIC = 1
SEAL_PLAIN = 2


def seal_records(in_path, out_path):
    """Read KEY (cipher code, key octets, SPP flag) and SEAL (PN, key ID,
    flags, MPDU octets without FCS) lines. Write each sealed MPDU with its FCS
    as a length and that many octets, one per token."""
    cipher, key, spp = CCMP_128, bytes(16), False
    sealed = []
    with open(in_path) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "KEY":
                cipher = CIPHER_CODE[int(parts[1])]
                key = bytes.fromhex(parts[2])[:KEY_LEN[cipher]]
                spp = parts[3] == "1"
            elif parts[0] == "SEAL":
                pn, key_id, flags = int(parts[1]), int(parts[2]), int(parts[3])
                plain = bytes.fromhex(parts[4])
                length = header_len(plain)
                if flags & SEAL_PLAIN:
                    frame = plain
                else:
                    frame = bytearray(protect(cipher, key, plain[:length], plain[length:], pn,
                                              key_id, spp))
                    if flags & SEAL_CORRUPT_MIC:
                        frame[-1] ^= 0x01
                    frame = bytes(frame)
                sealed.append(fr.add_fcs(frame))
    with open(out_path, "w") as f:
        for frame in sealed:
            f.write(f"{len(frame)}\n")
            f.write(" ".join(f"{b:02x}" for b in frame) + "\n")
    return len(sealed)
