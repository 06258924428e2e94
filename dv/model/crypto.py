"""CCMP-128 and GCMP-256 reference for protected MPDUs

Builds the AAD, nonce and security header of an MPDU and calls
cryptography's AESCCM and AESGCM, so a payload the block encrypts or decrypts
can be checked against an independent implementation.
"""

import struct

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


def aad(header):
    """AAD of a data MPDU header (HT Control left out)."""
    fc0, fc1 = header[0], header[1]
    qos = fc0 == fr.FC_QOS_DATA
    fc0_masked = fc0 & ~0x70 if (fc0 >> 2) & 3 == 2 else fc0
    fc1_masked = (fc1 & ~0x38) | 0x40
    if qos:
        fc1_masked &= ~0x80
    out = bytes([fc0_masked, fc1_masked]) + header[4:22]
    (sc,) = struct.unpack("<H", header[22:24])
    out += struct.pack("<H", sc & 0x000F)
    if fc1 & fr.FLAG_TO_DS and fc1 & fr.FLAG_FROM_DS:
        out += header[24:30]
    if qos:
        qos_offset = 30 if fc1 & fr.FLAG_TO_DS and fc1 & fr.FLAG_FROM_DS else 24
        out += bytes([header[qos_offset] & 0x0F, 0])
    return out


def nonce(cipher, header, pn):
    a2 = header[10:16]
    pn_be = pn.to_bytes(6, "big")
    if cipher == CCMP_128:
        priority = header[24] & 0x0F if header[0] == fr.FC_QOS_DATA else 0
        return bytes([priority]) + a2 + pn_be
    return a2 + pn_be


def _engine(cipher, key):
    if len(key) != KEY_LEN[cipher]:
        raise ValueError(f"{cipher} takes a {KEY_LEN[cipher]}-octet key")
    if cipher == CCMP_128:
        return AESCCM(key, tag_length=MIC_LEN[cipher])
    return AESGCM(key)


def protect(cipher, key, header, body, pn, key_id=0):
    """Protected MPDU without FCS: header with Protected set, security
    header, encrypted body and MIC."""
    header = bytearray(header)
    header[1] |= fr.FLAG_PROTECTED
    header = bytes(header)
    sealed = _engine(cipher, key).encrypt(nonce(cipher, header, pn), bytes(body), aad(header))
    return header + security_header(pn, key_id) + sealed


def unprotect(cipher, key, frame, header_len):
    """(pn, key_id, body) of a protected MPDU without FCS. Raises
    cryptography's InvalidTag on a MIC failure."""
    header = frame[:header_len]
    pn, key_id = parse_security_header(frame[header_len:header_len + SECURITY_HEADER_LEN])
    sealed = frame[header_len + SECURITY_HEADER_LEN:]
    body = _engine(cipher, key).decrypt(nonce(cipher, header, pn), bytes(sealed), aad(header))
    return pn, key_id, body


def overhead(cipher):
    """Octets a protected MPDU adds: security header and MIC."""
    return SECURITY_HEADER_LEN + MIC_LEN[cipher]
