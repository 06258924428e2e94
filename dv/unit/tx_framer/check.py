#!/usr/bin/env python3
"""Check every PSDU octet, event and block return of the framer run."""

import json
import struct
import sys
import zlib
from pathlib import Path

from scapy.layers.dot11 import Dot11, Dot11FCS

FMT_NON_HT = 0
FMT_VHT = 2
STATE_STAGED = 0
STATE_LATE = 1
EV_SENT = 1
EV_LATE = 2
EV_ERROR = 4
TXS_FETCH_ERROR = 3
SIGNATURE = 0x4E
CTRL_KIND_CODES = {"ack": 0, "cts": 1, "ba": 2, "rts": 3, "bar": 4}
CTRL_LENGTHS = {"ack": 14, "cts": 14, "rts": 20, "bar": 24, "ba": 32}


def crc8_delimiter(bits16):
    """CRC-8 of delimiter bits B0-B15 (x^8+x^2+x+1, preset ones, inverted, c7 first on air)."""
    reg = 0xFF
    for i in range(16):
        feedback = ((reg >> 7) & 1) ^ ((bits16 >> i) & 1)
        reg = (reg << 1) & 0xFF
        if feedback:
            reg ^= 0x07
    crc = ~reg & 0xFF
    return int(f"{crc:08b}"[::-1], 2)


def delimiter(length, eof):
    bits = (length << 2) | (1 if eof else 0)
    return struct.pack("<H", bits) + bytes([crc8_delimiter(bits), SIGNATURE])


def fcs(octets):
    return struct.pack("<I", zlib.crc32(octets) & 0xFFFFFFFF)


def fill_mpdu(octets, duration, retry):
    frame = bytearray(octets)
    frame[2:4] = struct.pack("<H", duration)
    if retry:
        frame[1] |= 0x08
    return bytes(frame)


def expected_plan(case):
    """Expected PSDU, plus the octet ranges of FCS fields that must be wrong."""
    psdu = bytearray()
    bad_fcs = []
    mpdus = case["mpdus"]
    vht = case["fmt"] == FMT_VHT
    for m in mpdus:
        body = bytes.fromhex(m["octets"])
        length = len(body) + 4
        if m["state"] == STATE_STAGED:
            frame = fill_mpdu(body, case["duration"], m["retry"])
            if vht:
                psdu += delimiter(length, len(mpdus) == 1)
            start = len(psdu)
            psdu += frame + fcs(frame)
            if m["unc"]:
                bad_fcs.append(start + len(frame))
            if vht:
                psdu += bytes(-length % 4)
        else:
            dwords = (4 + length + (-length % 4)) // 4 if vht else (length + 3) // 4
            psdu += (delimiter(0, False) * dwords) if vht else bytes(length)
    while vht and case["psdu"] - len(psdu) >= 4:
        psdu += delimiter(0, True)
    psdu += bytes(case["psdu"] - len(psdu))
    return bytes(psdu[:case["psdu"]]), bad_fcs


def expected_ctrl(case):
    kinds = {"ack": 13, "cts": 12, "rts": 11, "bar": 8, "ba": 9}
    subtype = kinds[case["kind"]]
    if case["kind"] in ("ack", "cts"):
        hdr = Dot11(type=1, subtype=subtype, ID=case["duration"], addr1=case["ra"])
    else:
        hdr = Dot11(type=1, subtype=subtype, ID=case["duration"], addr1=case["ra"],
                    addr2=case["ta"])
    frame = bytes(hdr)
    if case["kind"] in ("bar", "ba"):
        frame += struct.pack("<HH", 0x0004 | (case["tid"] << 12), case["ssn"] << 4)
    if case["kind"] == "ba":
        frame += struct.pack("<Q", case["bitmap"])
    frame += fcs(frame)
    assert len(frame) == CTRL_LENGTHS[case["kind"]]
    # Cross-check the FCS with scapy's own
    parsed = Dot11FCS(frame)
    assert parsed.fcs == struct.unpack("<I", frame[-4:])[0]
    return frame


def parse_capture(path):
    ppdus = []
    events = []
    frees = []
    txends = []
    requeues = []
    underruns = None
    for line in path.read_text().splitlines():
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "UNDERRUNS":
            underruns = int(parts[1])
        elif parts[0] == "PPDU":
            ppdus.append({"fmt": int(parts[1]), "psdu": int(parts[2]), "data": bytearray(),
                          "last": False})
        elif parts[0] == "W":
            cur = ppdus[-1]
            if cur["last"]:
                raise ValueError("word after the last word of a PPDU")
            cur["data"] += int(parts[1], 16).to_bytes(8, "little")
            cur["last"] = parts[2] == "1"
        elif parts[0] == "EV":
            events.append(tuple(int(x) for x in parts[1:]))
        elif parts[0] == "FREE":
            frees.append(int(parts[1]))
        elif parts[0] == "TXEND":
            txends.append(tuple(int(x) for x in parts[1:]))
        elif parts[0] == "REQUEUE":
            requeues.append(len(txends))
    return ppdus, events, frees, txends, requeues, underruns


def main():
    out = Path(sys.argv[1])
    groups = json.loads((out / "cases.json").read_text())
    ppdus, events, frees, txends, requeues, underruns = parse_capture(out / "capture.txt")
    errors = []
    # The PHY that pulls a symbol in one burst never finds the data missing
    if underruns != 0:
        errors.append(f"{underruns} underruns under a PHY that pulls a symbol in one burst")
    print(f"check: {underruns} underruns with symbol bursts")

    # Put each group's PPDUs in the order the framer must send them
    order = []
    for g in groups:
        items = g["items"]
        if g["simultaneous"]:
            rank = {("ctrl", 1): 0, ("ctrl", 0): 1, ("plan", None): 2}
            items = sorted(items, key=lambda it: rank[(it["type"], it.get("src"))])
        order.extend(items)
    ends_order = order
    order = [it for it in order if not it.get("withdrawn")]
    print(f"check: {len(order)} PPDUs expected, {len(ends_order) - len(order)} withdrawn, "
          f"{len(ppdus)} captured")
    if len(order) != len(ppdus):
        errors.append(f"PPDU count {len(ppdus)} != {len(order)}")

    expected_events = []
    expected_frees = []
    checked_octets = 0
    for case in ends_order:
        # A start given back reports no MPDU and returns no block, the plan keeps them
        if case["type"] != "plan" or case.get("requeued"):
            continue
        for m in case["mpdus"]:
            # A failed buffer read is retried as a late MPDU that keeps its status
            kind = {0: EV_SENT, 1: EV_LATE, 2: EV_ERROR}[m["state"]]
            if kind == EV_ERROR and m["status"] == TXS_FETCH_ERROR:
                kind = EV_LATE
            status = m["status"] if m["state"] == 2 else 0
            expected_events.append((kind, m["sn"], status, case["session"]))
            expected_frees.extend(m["blocks"])
    for i, (case, got) in enumerate(zip(order, ppdus)):
        if case["type"] == "plan":
            want, bad_fcs = expected_plan(case)
            want_fmt = case["fmt"]
        else:
            want, bad_fcs = expected_ctrl(case), []
            want_fmt = FMT_NON_HT
        if got["fmt"] != want_fmt or got["psdu"] != len(want):
            errors.append(f"{case['name']}: TXVECTOR format {got['fmt']} length {got['psdu']}, "
                          f"want {want_fmt} {len(want)}")
            continue
        if not got["last"] or len(got["data"]) != (len(want) + 7) // 8 * 8:
            errors.append(f"{case['name']}: {len(got['data'])} octets captured for {len(want)}")
            continue
        data = bytes(got["data"][:len(want)])
        if any(got["data"][len(want):]):
            errors.append(f"{case['name']}: nonzero octets after the PSDU")
        # A forced bad FCS must differ from the good one, and nothing else may differ
        masked_got = bytearray(data)
        masked_want = bytearray(want)
        for pos in bad_fcs:
            if data[pos:pos + 4] == want[pos:pos + 4]:
                errors.append(f"{case['name']}: FCS at {pos} not forced bad")
            masked_got[pos:pos + 4] = bytes(4)
            masked_want[pos:pos + 4] = bytes(4)
        if masked_got != masked_want:
            first = next(k for k in range(len(want)) if masked_got[k] != masked_want[k])
            errors.append(f"{case['name']}: first wrong octet {first} of {len(want)}: "
                          f"got {data[first:first + 8].hex()} want {want[first:first + 8].hex()}")
        checked_octets += len(want)
        if i % 10 == 0:
            print(f"check: PPDU {i} {case['name']} {len(want)} octets")

    # Events and block returns
    if events != expected_events:
        bad = next((k for k, (a, b) in enumerate(zip(events, expected_events)) if a != b),
                   min(len(events), len(expected_events)))
        errors.append(f"scoreboard events differ at {bad}: got {events[bad:bad + 2]} "
                      f"want {expected_events[bad:bad + 2]}")
    if frees != expected_frees:
        errors.append(f"block returns differ: {len(frees)} got, {len(expected_frees)} expected")
    if len(txends) != len(ends_order):
        errors.append(f"{len(txends)} transmit ends for {len(ends_order)} PPDUs")
    for case, end in zip(ends_order, txends):
        is_ctrl = case["type"] == "ctrl"
        if end[0] != int(is_ctrl) or (is_ctrl and end[1] != CTRL_KIND_CODES[case["kind"]]):
            errors.append(f"{case['name']}: transmit end report {end}")
        if end[3] != int(bool(case.get("withdrawn"))):
            errors.append(f"{case['name']}: withdrawn flag {end[3]} in the transmit end report")

    # Each start given back is reported to the plan store with its transmit end
    want_requeues = [i for i, case in enumerate(ends_order) if case.get("requeued")]
    if requeues != want_requeues:
        errors.append(f"plans given back after transmit ends {requeues}, want {want_requeues}")

    print(f"check: {checked_octets} octets, {len(events)} events, {len(frees)} block returns")
    for e in errors[:20]:
        print("check: " + e)
    if errors:
        print(f"FAIL tx_framer: {len(errors)} mismatches")
        sys.exit(1)
    print("PASS tx_framer")


if __name__ == "__main__":
    main()
