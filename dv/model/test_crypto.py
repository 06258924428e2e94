#!/usr/bin/env python3
"""Crypto hook self-test"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from cryptography.exceptions import InvalidTag  # noqa: E402

from model import crypto  # noqa: E402
from model import frames as fr  # noqa: E402

failures = []


def check(name, got, want):
    ok = got == want
    print(f"  {'ok ' if ok else 'BAD'} {name}: got {got}, want {want}")
    if not ok:
        failures.append(name)


def known_answer():
    """CCMP test vector of the IEEE 802.11 standard's annex."""
    print("ccmp128 known answer")
    key = bytes.fromhex("c97c1f67ce371185514a8a19f2bdd52f")
    header = bytes.fromhex("0848c32c0fd2e128a57c5030f1844408abaea5b8fcba8033")
    plain = bytes.fromhex("f8ba1a55d02f85ae967bb62fb6cda8eb7e78a050")
    want = bytes.fromhex("0ce70020769703b5f3d0a2fe9a3dbf2342a643e43246e80c3c04d0197845ce0b16f97623")
    frame = crypto.protect(crypto.CCMP_128, key, header, plain, pn=0xB5039776E70C, key_id=0)
    check("encrypted MPDU", frame[24:].hex(), want.hex())


def main():
    known_answer()
    header = fr.qos_data_header("02:00:00:00:00:02", "02:00:00:00:00:01", "02:00:00:00:00:01", 77,
                                tid=3, retry=True, amsdu=True)
    body = bytes(range(256)) * 3
    for cipher in (crypto.CCMP_128, crypto.GCMP_256):
        print(cipher)
        key = bytes(range(crypto.KEY_LEN[cipher]))
        frame = crypto.protect(cipher, key, header, body, pn=0x0000_1234_5678, key_id=1)
        check("length", len(frame), len(header) + len(body) + crypto.overhead(cipher))
        check("Protected bit", bool(frame[1] & fr.FLAG_PROTECTED), True)
        check("security header", frame[26:34].hex(), "7856006034120000")
        pn, key_id, plain = crypto.unprotect(cipher, key, frame, 26)
        check("round trip", (pn, key_id, plain == body), (0x12345678, 1, True))
        retry_cleared = bytearray(frame)
        retry_cleared[1] &= ~fr.FLAG_RETRY
        check("Retry bit is outside the AAD",
              crypto.unprotect(cipher, key, bytes(retry_cleared), 26)[2] == body, True)
        tampered = bytearray(frame)
        tampered[40] ^= 1
        try:
            crypto.unprotect(cipher, key, bytes(tampered), 26)
            check("MIC failure detected", False, True)
        except InvalidTag:
            check("MIC failure detected", True, True)
        other_sn = bytearray(frame)
        other_sn[23] ^= 0x10
        check("SN is outside the AAD", crypto.unprotect(cipher, key, bytes(other_sn), 26)[2] == body, True)
    if failures:
        print(f"FAIL test_crypto: {len(failures)} checks failed: {', '.join(failures)}")
        sys.exit(1)
    print("PASS test_crypto")


if __name__ == "__main__":
    main()
