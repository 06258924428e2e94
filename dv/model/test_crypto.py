#!/usr/bin/env python3
"""Crypto hook self-test"""

import os
import sys
import tempfile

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


def four_address_and_spp():
    """QoS Control sits after A4 in a four-address frame, and SPP A-MSDU
    keeps the A-MSDU Present bit in the AAD."""
    print("four-address QoS data and SPP A-MSDU")
    header = bytearray(fr.qos_data_header("02:00:00:00:00:02", "02:00:00:00:00:01",
                                          "02:00:00:00:00:03", 9, tid=6, amsdu=True))
    header[1] |= fr.FLAG_TO_DS | fr.FLAG_FROM_DS
    header[24:24] = fr.mac("02:00:00:00:00:04")
    header = bytes(header)
    check("header length", crypto.header_len(header), 32)
    check("nonce priority", crypto.nonce(crypto.CCMP_128, header, 1)[0], 6)
    check("AAD length", len(crypto.aad(header)), 30)
    check("QoS Control in the AAD", crypto.aad(header)[28], 6)
    check("SPP keeps A-MSDU Present", crypto.aad(header, spp=True)[28], 0x86)
    key = bytes(16)
    frame = crypto.protect(crypto.CCMP_128, key, header, b"body", pn=3, spp=True)
    try:
        crypto.unprotect(crypto.CCMP_128, key, frame, 32)
        check("SPP and non-SPP differ", False, True)
    except InvalidTag:
        check("SPP and non-SPP differ", True, True)


def key_cache():
    """Generation, PN allocation and replay counters."""
    print("key cache")
    cache = crypto.KeyCache(4)
    check("no key", cache.take_pn(2), (False, 0, None))
    cache.write(2, crypto.GCMP_256, bytes(32), tx_pn=7)
    check("first take", cache.take_pn(2), (True, 1, 7))
    check("second take", cache.take_pn(2), (True, 1, 8))
    check("replay pass", cache.replay(2, 3, 1, 100), crypto.REPLAY_PASS)
    check("replay equal", cache.replay(2, 3, 1, 100), crypto.REPLAY_REPLAY)
    check("replay lower", cache.replay(2, 3, 1, 99), crypto.REPLAY_REPLAY)
    check("counter unchanged", cache.replay(2, 3, 1, 101), crypto.REPLAY_PASS)
    check("other TID", cache.replay(2, 4, 1, 50), crypto.REPLAY_PASS)
    check("old generation", cache.replay(2, 3, 0, 500), crypto.REPLAY_KEY_OLD)
    cache.write(2, crypto.CCMP_128, bytes(16), tx_pn=1)
    check("rewrite steps the generation", cache.take_pn(2), (True, 2, 1))
    check("rewrite clears the counters", cache.replay(2, 3, 2, 1), crypto.REPLAY_PASS)
    check("outside the cache", cache.replay(9, 0, 0, 1), crypto.REPLAY_KEY_OLD)


def seal_and_open():
    """The peer's sealing file and the opening of MPDUs against a key
    history, as the top-level crypto checks use them."""
    print("seal file and key history")
    with tempfile.TemporaryDirectory() as tmp:
        key = bytes(range(32))
        header = fr.qos_data_header("02:00:00:00:00:01", "02:00:00:00:00:02", "02:00:00:00:00:02",
                                    5, tid=6)
        plain = header + bytes(range(100))
        with open(os.path.join(tmp, "in.txt"), "w") as f:
            f.write(f"KEY 1 {key.hex()} 0\n")
            f.write(f"SEAL 300 1 0 {plain.hex()}\n")
            f.write(f"SEAL 301 1 {crypto.SEAL_CORRUPT_MIC} {plain.hex()}\n")
            f.write(f"SEAL 302 0 {crypto.SEAL_PLAIN} {plain.hex()}\n")
        check("sealed count", crypto.seal_records(os.path.join(tmp, "in.txt"),
                                                  os.path.join(tmp, "out.txt")), 3)
        tokens = open(os.path.join(tmp, "out.txt")).read().split()
        frames = []
        while tokens:
            count = int(tokens.pop(0))
            frames.append(bytes(int(t, 16) for t in tokens[:count]))
            tokens = tokens[count:]
        check("FCS of every sealed MPDU", all(fr.fcs_ok(f) for f in frames), True)
        check("plain MPDU", frames[2] == fr.add_fcs(plain), True)
        old = crypto.KeyWrite(10, 3, crypto.GCMP_256, bytes(32), 1, False, True)
        new = crypto.KeyWrite(20, 3, crypto.GCMP_256, key, 1, False, True)
        opened = crypto.open_mpdu([old, new], 3, frames[0], 26, 30)
        check("opened under the current key", (opened.pn, opened.key_id, opened.current,
                                                 opened.body == bytes(range(100))),
              (300, 1, True, True))
        check("no key before the write", crypto.open_mpdu([old, new], 3, frames[0], 26, 15), None)
        check("corrupt MIC opens under no key", crypto.open_mpdu([old, new], 3, frames[1], 26, 30),
              None)
        later = crypto.KeyWrite(40, 3, crypto.CCMP_128, bytes(16), 1, False, True)
        opened = crypto.open_mpdu([old, new, later], 3, frames[0], 26, 50)
        check("opened under a replaced key", opened is not None and not opened.current, True)


def main():
    known_answer()
    four_address_and_spp()
    key_cache()
    seal_and_open()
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
