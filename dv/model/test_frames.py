#!/usr/bin/env python3
"""Frame model self-test"""

import os
import random
import struct
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import pcap  # noqa: E402

failures = []
AP = "02:11:22:33:44:01"
STA = "02:11:22:33:44:02"


def check(name, got, want):
    ok = got == want
    shown_got = got if not isinstance(got, bytes) else got.hex()
    shown_want = want if not isinstance(want, bytes) else want.hex()
    print(f"  {'ok ' if ok else 'BAD'} {name}: got {shown_got}, want {shown_want}")
    if not ok:
        failures.append(name)


def crc8_by_division(value16):
    """Delimiter CRC-8 as polynomial division, written apart from the model."""
    bits = [(value16 >> i) & 1 for i in range(16)]
    for i in range(8):
        bits[i] ^= 1
    poly = [1, 0, 0, 0, 0, 0, 1, 1, 1]
    work = bits + [0] * 8
    for i in range(16):
        if work[i]:
            for j in range(9):
                work[i + j] ^= poly[j]
    remainder = [b ^ 1 for b in work[16:]]
    return sum(bit << i for i, bit in enumerate(remainder))


def test_worked_example():
    print("worked example 1 PSDU")
    mpdus = [fr.worked_example_mpdu(sn) for sn in range(10)]
    check("MPDU with unpadded last subframe", len(mpdus[0]), 7612)
    check("PSDU with unpadded last subframe", len(fr.ampdu(mpdus)), 76160)
    padded = [fr.worked_example_mpdu(sn, last_padded=True) for sn in range(10)]
    check("MPDU of the slides", len(padded[0]), 7614)
    check("PSDU of the slides", len(fr.ampdu(padded)), 76200)
    rate = at.vht(9, 3, at.BW_80, sgi=True, ldpc=True)
    check("same N_SYM for both", at.nsym(rate, 76160), at.nsym(rate, 76200))
    single = [fr.worked_example_mpdu(sn, msdus=1) for sn in range(10)]
    check("example 3 MPDU", len(single[0]), 1534)
    check("example 3 PSDU", len(fr.ampdu(single)), 15400)


def test_delimiters():
    print("delimiters")
    check("zero-length delimiter", fr.ZERO_DELIMITER, bytes.fromhex("0000144e"))
    rng = random.Random(3)
    mismatches = 0
    for value in [0, 1, 0xFFFF] + [rng.randrange(65536) for _ in range(2000)]:
        if fr.crc8(value) != crc8_by_division(value):
            mismatches += 1
    check("CRC-8 against polynomial division, 2,003 words", mismatches, 0)
    for length in (0, 14, 1534, 4095, 4096, 7614, 11454, 16383):
        for eof in (False, True):
            word = fr.delimiter_word(length, eof)
            if not (fr.delimiter_good(word) and fr.delimiter_length(word) == length
                    and bool(word & 1) == eof and (word >> 1) & 1 == 0):
                failures.append(f"delimiter {length} {eof}")
    check("length in bits 15:2", fr.delimiter_word(1534) & 0xFFFF, 1534 << 2)
    check("split form length", fr.delimiter_length(fr.delimiter_word(5000, split=True), split=True), 5000)
    word = fr.delimiter_word(100)
    check("flipped CRC bit is bad", fr.delimiter_good(word ^ (1 << 17)), False)
    check("flipped signature is bad", fr.delimiter_good(word ^ (1 << 30)), False)


def build_ampdu(count, rng, sn0=4090, size_range=(60, 1600)):
    mpdus = []
    for i in range(count):
        body = bytes(rng.randrange(256) for _ in range(rng.randrange(*size_range)))
        hdr = fr.qos_data_header(STA, AP, AP, (sn0 + i) % 4096, tid=6, ack_policy=fr.ACK_NORMAL)
        mpdus.append(fr.mpdu(hdr, body))
    return mpdus


def test_parse_and_resync():
    print("A-MPDU parse, EOF padding and resync")
    rng = random.Random(11)
    mpdus = build_ampdu(12, rng)
    rate = at.vht(0, 1, at.BW_20)
    apep = len(fr.ampdu(mpdus))
    psdu_len = at.psdu_padded(rate, apep)
    psdu = fr.vht_psdu(mpdus, psdu_len)
    check("PSDU length with EOF padding", len(psdu), psdu_len)
    res = fr.parse_psdu(psdu, own_addrs=[STA])
    check("MPDUs parsed back", [p.data for p in res.mpdus], mpdus)
    check("every FCS good", all(p.fcs_ok for p in res.mpdus), True)
    check("EOF delimiters in the padding", res.eof_delimiters, (psdu_len - apep) // 4)
    check("no bad delimiter", res.bad_delimiters, 0)

    single = fr.vht_psdu(mpdus[:1])
    check("VHT single MPDU has EOF set", single[0] & 1, 1)

    late = fr.vht_psdu(mpdus, late={3})
    res = fr.parse_psdu(late, own_addrs=[STA])
    check("late MPDU keeps the length", len(late), apep)
    check("late MPDU leaves a gap", [p.data for p in res.mpdus], mpdus[:3] + mpdus[4:])
    check("zero-length delimiters for the late MPDU",
          res.zero_delimiters, (4 + len(mpdus[3]) + (-len(mpdus[3]) % 4)) // 4)

    corrupt = bytearray(psdu)
    offsets = [p.offset for p in fr.parse_psdu(psdu).mpdus]
    corrupt[offsets[5] + 2] ^= 0x01
    res = fr.parse_psdu(bytes(corrupt), own_addrs=[STA])
    check("bad CRC drops one MPDU", [p.data for p in res.mpdus], mpdus[:5] + mpdus[6:])
    check("resync lands on the next delimiter", res.resyncs, [offsets[6]])

    fake_body = bytearray(600)
    fake_at = 40
    fake_body[fake_at:fake_at + 4] = fr.delimiter(64)
    hdr = fr.qos_data_header(STA, AP, AP, 7, tid=6)
    trap = fr.mpdu(hdr, bytes(fake_body))
    mpdus2 = [mpdus[0], trap, mpdus[1]]
    psdu2 = bytearray(fr.vht_psdu(mpdus2))
    offsets2 = [p.offset for p in fr.parse_psdu(bytes(psdu2)).mpdus]
    psdu2[offsets2[1] + 3] ^= 0xFF
    res = fr.parse_psdu(bytes(psdu2), own_addrs=[STA])
    check("signature inside a payload is passed over", [p.data for p in res.mpdus],
          [mpdus[0], mpdus[1]])
    check("resync on the next intact delimiter", res.resyncs, [offsets2[2]])

    res = fr.parse_psdu(psdu[:offsets[4] + 20], own_addrs=[STA])
    check("truncated PSDU keeps the whole MPDUs", [p.data for p in res.mpdus], mpdus[:4])


def test_headers_against_scapy():
    print("headers against scapy")
    try:
        from scapy.layers.dot11 import Dot11FCS, Dot11QoS
    except ImportError as exc:
        failures.append(f"scapy import: {exc}")
        print(f"  BAD scapy import: {exc}")
        return
    body = bytes(range(200))
    ours = fr.mpdu(fr.qos_data_header(STA, AP, AP, 1234, tid=5, duration=60, retry=True), body)
    theirs = bytes(Dot11FCS(type=2, subtype=8, FCfield=0x0A, ID=60, addr1=STA,
                            addr2=AP, addr3=AP, SC=1234 << 4)
                   / Dot11QoS(TID=5) / body)
    check("QoS data frame", ours, theirs)
    pkt = Dot11FCS(ours)
    check("scapy FCS of ours", pkt.fcs, struct.unpack("<I", ours[-4:])[0])
    pkt.fcs = None
    check("scapy recomputes the same FCS", bytes(pkt), ours)
    ack_ours = fr.ack(AP, 0)
    ack_theirs = bytes(Dot11FCS(type=1, subtype=13, ID=0, addr1=AP))
    check("ACK frame", ack_ours, ack_theirs)
    check("ACK length", len(ack_ours), 14)
    check("CTS length", len(fr.cts(AP, 10)), 14)
    check("RTS length", len(fr.rts(STA, AP, 10)), 20)
    check("block ack length", len(fr.block_ack(STA, AP, 0, 0, 0)), 32)
    check("BlockAckReq length", len(fr.block_ack_req(STA, AP, 0, 0)), 24)
    sub = fr.amsdu([(STA, AP, b"x" * 5), (STA, AP, b"y" * 3)])
    check("A-MSDU padding on all but the last", len(sub), 14 + 5 + 1 + 14 + 3)
    check("A-MSDU parse", [m for _, _, m in fr.parse_amsdu(sub)], [b"x" * 5, b"y" * 3])


def test_tshark():
    print("tshark dissection")
    rng = random.Random(5)
    mpdus = build_ampdu(8, rng, sn0=4092)
    ba = fr.block_ack(AP, STA, 6, 4092, 0xFB, duration=0)
    path = os.path.join(tempfile.mkdtemp(prefix="clm_frames_"), "ampdu.pcap")
    parsed = [p.data for p in fr.parse_psdu(fr.vht_psdu(mpdus)).mpdus]
    pcap.write(path, parsed + [ba])
    rows = pcap.dissect_frames(path)
    check("frames dissected", len(rows), 9)
    check("every FCS good", all(pcap.fcs_good(r) for r in rows), True)
    check("QoS data subtype", {r["wlan.fc.type_subtype"] for r in rows[:8]}, {"0x0028"})
    check("sequence numbers across the wrap", [int(r["wlan.seq"]) for r in rows[:8]],
          [(4092 + i) % 4096 for i in range(8)])
    check("TIDs", {r["wlan.qos.tid"] for r in rows[:8]}, {"6"})
    check("RA", rows[0]["wlan.ra"], STA)
    ba_row = rows[8]
    check("block ack subtype", ba_row["wlan.fc.type_subtype"], "0x0019")
    check("block ack compressed", int(ba_row["wlan.ba.control.ba_type"], 0), 2)
    check("block ack TID", int(ba_row["wlan.ba.basic.tidinfo"], 0), 6)
    check("block ack SSN", int(ba_row["wlan.fixed.ssc.sequence"]), 4092)
    check("block ack bitmap", ba_row["wlan.ba.bm"], struct.pack("<Q", 0xFB).hex())
    bad = bytearray(ba)
    bad[20] ^= 1
    pcap.write(path, [bytes(bad)])
    check("corrupted FCS seen as bad", pcap.fcs_good(pcap.dissect_frames(path)[0]), False)


def main():
    for test in (test_worked_example, test_delimiters, test_parse_and_resync,
                 test_headers_against_scapy, test_tshark):
        try:
            test()
        except Exception as exc:  # a check that cannot run fails
            failures.append(f"{test.__name__}: {exc}")
            print(f"  BAD {test.__name__} raised {exc!r}")
    if failures:
        print(f"FAIL test_frames: {len(failures)} checks failed: {', '.join(failures)}")
        sys.exit(1)
    print("PASS test_frames")


if __name__ == "__main__":
    main()
