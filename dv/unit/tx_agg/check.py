#!/usr/bin/env python3
"""Check the whole-unit run: deaggregate every PSDU and compare it with an independent plan."""

import json
import os
import struct
import sys
import zlib
from pathlib import Path

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

from model import crypto  # noqa: E402

CYC_PER_US = 320
SIFS = 16 * CYC_PER_US
PPDU_MAX = 5484 * CYC_PER_US
VHT_PRE = 40 * CYC_PER_US
NONHT_PRE = 20 * CYC_PER_US
VHT80_BITS = [117, 234, 351, 468, 702, 936, 1053, 1170, 1404, 1560]
NONHT_BITS = [24, 36, 48, 72, 96, 144, 192, 216]
RESP_RATE = 4          # highest basic rate up to 24 Mb/s among 6, 12 and 24
OWN = bytes.fromhex("020000000001")
PEER = bytes.fromhex("020000000042")
QOS_HDR = 26
SUB_HDR = 14
KIND_QOS_DATA = 0
STATIONS = 128
SMALL_STATIONS = 8
STA_ENTRY_BITS = 83
STA_VALID_BIT = 81
MAX_MPDU_CODES = {3895: 0, 7991: 1, 11454: 2}
EV_SENT = 1
EV_LATE = 2
EV_UNSENT = 7
TXS_FETCH_ERROR = 3
TXS_KEY_REPLACED = 4
EV_ERROR = 4


def crc8_delimiter(bits16):
    reg = 0xFF
    for i in range(16):
        feedback = ((reg >> 7) & 1) ^ ((bits16 >> i) & 1)
        reg = (reg << 1) & 0xFF
        if feedback:
            reg ^= 0x07
    return int(f"{~reg & 0xFF:08b}"[::-1], 2)


def rts_above(length, threshold):
    """RTS is sent above the threshold, and never when the threshold is 0xFFFF."""
    return threshold != 0xFFFF and length > threshold


def pad4(n):
    return -n % 4


def subframe(mpdu_len):
    return 4 + mpdu_len + pad4(mpdu_len)


class AirTime:
    """The testbench's air-time model: 40 us VHT preamble, 80 MHz rates."""

    def __init__(self, fmt, mcs, nss, sgi):
        if fmt == 2:
            self.ndbps, self.pre = VHT80_BITS[mcs] * nss, VHT_PRE
            self.sym = 1152 if sgi else 1280
        else:
            self.ndbps, self.pre, self.sym = NONHT_BITS[mcs], NONHT_PRE, 1280

    def time(self, length):
        return self.pre + -(-(16 + 8 * length + 6) // self.ndbps) * self.sym

    def fit(self, cycles):
        if cycles <= self.pre:
            return 0
        nsym = (cycles - self.pre) // self.sym
        return max(0, (nsym * self.ndbps - 22) // 8) if nsym * self.ndbps > 22 else 0


def station_entry(c):
    """Pack the station entry the testbench writes for a case, most significant field first."""
    fields = [(1, 1), (48, 0x420000000002), (12, 0), (2, MAX_MPDU_CODES[c["max_mpdu"]]),
              (3, c["ampdu_exp"]), (1, c["amsdu_ok"]), (2, c["format"]), (4, c["mcs"]),
              (3, c["nss"] - 1), (3, 2), (1, c["sgi"]), (1, 0), (1, 1)]
    value = 0
    for width, field in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def table_events(cmds):
    """The station writes and reads of the command file, in order, with the reset case marked."""
    events = []
    for line in cmds.splitlines():
        p = line.split()
        if p and p[0] in ("TBLWR", "TBLBOTH"):
            events.append(("write", int(p[1]), int(p[2], 16)))
            if p[0] == "TBLBOTH":
                events.append(("read", int(p[1]), None))
        elif p and p[0] == "SMALLWR":
            events.append(("small_write", int(p[1]), int(p[2], 16)))
        elif p and p[0] == "TBLRD":
            kind = "small_read" if p[1] == "small" else "read"
            events += [(kind, int(i), None) for i in p[2:]]
        elif p and p[0] == "CASE":
            events.append(("case", None, None))
    return events


def expected_table(cases, events):
    """Model the station table: whole entries as last written since reset, others zero.

    Also flag each case whose station turns valid, which restarts that station's counters."""
    table = {}
    small = {}
    reads = []
    restarts = []
    for kind, index, value in events:
        if kind == "write" and index < STATIONS:
            table[index] = value & ((1 << STA_ENTRY_BITS) - 1)
        elif kind == "small_write" and index < SMALL_STATIONS:
            small[index] = value & ((1 << STA_ENTRY_BITS) - 1)
        elif kind == "read":
            reads.append((False, index, table.get(index, 0)))
        elif kind == "small_read":
            reads.append((True, index, small.get(index, 0)))
        elif kind == "case":
            c = cases[len(restarts)]
            restarts.append(not (table.get(c["station"], 0) >> STA_VALID_BIT) & 1)
            table[c["station"]] = station_entry(c)
            if "reset_after" in c:
                table = {}
    return reads, restarts


def key_in_force(c):
    """The session key written for the case, or kept from an earlier case, None while the slot
    is not valid."""
    key = c.get("key") or c.get("key_kept")
    return key if key and key.get("valid", True) else None


def lost_with_key(c, r):
    """A session retry sent with a PN that its slot no longer holds is never sent again."""
    key = key_in_force(c)
    kept = key and key["slot"] == r.get("slot") and key["gen"] == r.get("gen")
    return c["ring"] is None and "pn" in r and r.get("on_air", True) and not kept


def security_octets(c):
    key = key_in_force(c)
    return crypto.overhead(key["cipher"]) if key else 0


def expected_pns(c, plan, next_pn):
    """PN of each MPDU in plan order, None for one dropped with TXS_KEY_REPLACED, and the
    fresh takes in order. A retry keeps a PN of the slot's generation, one sent under an
    older key is dropped, and every other MPDU takes the next PN."""
    key = key_in_force(c)
    pns = []
    fresh = []
    for m in plan:
        r = m.get("rkey", {})
        if "pn" in r and r["gen"] == key["gen"]:
            pns.append(r["pn"])
        elif "pn" in r and r["on_air"]:
            pns.append(None)
        else:
            pns.append(next_pn)
            fresh.append((m["sn"], next_pn))
            next_pn += 1
    return pns, fresh, next_pn


def expected_plan(c, ring_sn):
    """Plan the case from its limits: retries first, then A-MSDUs, trimmed at the first limit.
    A descriptor read error in the first new MSDU of a plan without retries drops that MSDU up
    to the failed descriptor, then the rest of its chain as an orphan, and planning goes on.
    Any other read error ends the plan before the MSDU it belongs to."""
    faults = []
    if "desc_error" in c:
        bad = c["desc_error"]
        first_new = c.get("first_new", 0)
        head = c["descs"][first_new:]
        end = next((i for i, d in enumerate(head) if d["last"]), len(head) - 1) + first_new
        if not c["retries"] and first_new <= bad <= end:
            faults.append({"retry": False, "len": 0, "fault": True,
                           "descs": [d["index"] for d in c["descs"][first_new:bad + 1]]})
            if bad < end:
                faults.append({"retry": False, "len": 0, "fault": True,
                               "descs": [d["index"] for d in c["descs"][bad + 1:end + 1]]})
            c = dict(c, first_new=end + 1)
        else:
            c = dict(c, descs=c["descs"][:bad])
    air = AirTime(c["format"], c["mcs"], c["nss"], c["sgi"])
    resp = AirTime(0, RESP_RATE, 1, 0)
    # A budget of zero leaves no time: only a first MPDU alone fits
    txop = min(c["budget_us"] * CYC_PER_US, PPDU_MAX)
    plain = max(0, txop - SIFS - resp.time(32))
    rts = max(0, plain - resp.time(20) - resp.time(14) - 2 * SIFS)
    fit_plain, fit_rts, fit_max = air.fit(plain), air.fit(rts), air.fit(PPDU_MAX)
    ampdu_limit = (1 << (13 + c["ampdu_exp"])) - 1
    session = c["ring"] is None
    count_limit = c["max_mpdus"] if session else 1
    state = {"alone": False}

    def fits(total, n, first_alone):
        if first_alone:
            time_ok = total <= fit_max
        elif state["alone"]:
            time_ok = False
        elif rts_above(total, c["rts_threshold"]):
            time_ok = total <= fit_rts
        else:
            time_ok = total <= fit_plain
        return time_ok and total <= ampdu_limit and n <= count_limit

    plan = []
    total = 0

    def commit(m):
        nonlocal total
        if not plan and session:
            sub = subframe(m["len"])
            state["alone"] = sub > (fit_rts if rts_above(sub, c["rts_threshold"]) else fit_plain)
        plan.append(m)
        total += subframe(m["len"])

    # A session retry lost with its key is dropped as key replaced before it is sized. One
    # drop is reported at a time, so a second such retry ends the plan, and a plan left empty
    # by it is made again, which drops that retry in turn.
    stop = False
    key_drops = []
    for r in c["retries"]:
        if not stop and lost_with_key(c, r):
            if key_drops and plan:
                stop = True
            else:
                key_drops.append({"retry": True, "key": True, "sn": r["sn"], "len": 0,
                                  "descs": []})
            continue
        # A session retry takes the security octets of its slot as it is now
        length = r["mpdu_len"]
        if session and "sec" in r:
            length += security_octets(c) - r["sec"]
        if not stop and len(plan) < count_limit and fits(total + subframe(length),
                                                         len(plan) + 1, not plan):
            commit({"retry": True, "on_air": r.get("on_air", True), "sn": r["sn"],
                    "len": length, "rkey": r,
                    "descs": list(range(r["desc_index"], r["desc_index"] + r["descs"]))})
        else:
            stop = True

    # Group descriptors into MSDUs from the first new one
    msdus = []
    for d in c["descs"][c.get("first_new", 0):]:
        if d["first"]:
            msdus.append([])
        msdus[-1].append(d)
    amsdu = session and c["amsdu_ok"]
    room = c["room_count"] if session else 1
    new = len(faults)
    open_m = None
    dropped = list(faults)
    for parts in ([] if stop else msdus):
        length = sum(p["len"] for p in parts)
        if open_m and amsdu:
            grown = open_m["len"] + pad4(SUB_HDR + open_m["last"]) + SUB_HDR + length
            if (len(open_m["descs"]) + len(parts) <= 8 and grown <= c["max_mpdu"]
                    and (not session or fits(total + subframe(grown), len(plan) + 1, False))):
                open_m["len"] = grown
                open_m["descs"] += [p["index"] for p in parts]
                open_m["last"] = length
                open_m["msdus"].append(parts)
                continue
        hdr = QOS_HDR + 4 * c["ht"] if c["kind"] == KIND_QOS_DATA else 24
        single = hdr + security_octets(c) + (SUB_HDR if amsdu else 0) + length + 4
        extra = subframe(open_m["len"]) if open_m else 0
        # A ring plan holds one MPDU, and a dropped MSDU does not count against it
        room_ok = (new + (1 if open_m else 0)) < room if session else not open_m
        ok = (room_ok and single <= c["max_mpdu"] and len(parts) <= 8
              and (not session or fits(total + extra + subframe(single),
                                       len(plan) + (2 if open_m else 1),
                                       not plan and not open_m)))
        if not ok and not plan and not open_m and room_ok and len(parts) <= 8 and not dropped:
            # No PPDU can carry it: it takes an SN and is dropped as too long
            dropped.append({"retry": False, "len": single, "descs": [p["index"] for p in parts]})
            new += 1
            continue
        if ok:
            if open_m:
                commit(open_m)
                new += 1
            open_m = {"retry": False, "len": single, "descs": [p["index"] for p in parts],
                      "last": length, "msdus": [parts]}
        else:
            break
    if open_m:
        commit(open_m)
    # Every MPDU takes the next SN of its queue's window, and a ring frame is sent with the next
    # SN of its flow, which a failed descriptor does not spend
    sn = c["room_next"]
    air = c["room_next"] if session else ring_sn
    for m in dropped + plan:
        if not m["retry"]:
            m["sn"] = sn % 4096
            sn += 1
            m["air"] = 0 if m.get("fault") and not session else air % 4096
            if session or not m.get("fault"):
                air += 1
    return plan, dropped + key_drops


def rebuilt_plan(c):
    """The first plan, then the plan rebuilt after a merge: the failed MPDU, the first plan's
    MPDUs as retries, then new MSDUs after them."""
    first, _ = expected_plan(c, 0)
    rb = c["rebuild"]
    again = dict(c)
    again["retries"] = [{"sn": rb["sn"], "desc_index": rb["desc_index"], "descs": rb["descs"],
                         "mpdu_len": rb["mpdu_len"]}]
    again["retries"] += [{"sn": m["sn"], "desc_index": m["descs"][0], "descs": len(m["descs"]),
                          "mpdu_len": m["len"], "on_air": False} for m in first]
    again["first_new"] = max(d for m in first for d in m["descs"]) + 1 - c["start_index"]
    again["room_next"] = (c["room_next"] + len(first)) % 4096
    again["room_count"] = c["room_count"] - len(first)
    plan, dropped = expected_plan(again, 0)
    return first, plan, dropped


def rekeyed_plan(c, ring_sn):
    """The plan made before a key write of its slot, then the plan built again under the new
    key: its retries again, then its new MPDUs returned unsent, which keep their SNs, take the
    new key's length and fresh PNs, and are sent without the Retry bit. A retry sent under the
    old key goes out empty and is dropped."""
    first, _ = expected_plan(c, ring_sn)
    again = dict(c, key_kept=c["rekey"])
    grow = security_octets(again) - security_octets(c)
    returned = [m for m in first if not m["retry"]]
    # A ring retry learns its slot from its first descriptor, so it is sized under the new key
    again["retries"] = [dict(r, mpdu_len=r["mpdu_len"] + grow) if c["ring"] is not None else r
                        for r in c["retries"]]
    again["retries"] += [{"sn": m["sn"], "desc_index": m["descs"][0], "descs": len(m["descs"]),
                          "mpdu_len": m["len"] + grow, "on_air": False} for m in returned]
    if returned:
        again["first_new"] = max(d for m in returned for d in m["descs"]) + 1 - c["start_index"]
    plan, dropped = expected_plan(again, ring_sn)
    air = {m["sn"]: m["air"] for m in returned}
    for m in plan:
        if m["retry"] and m["sn"] in air:
            m["air"] = air[m["sn"]]
    return first, plan, dropped, again


def parse_capture(path):
    cases = []
    reads = []
    new_by_queue = {}
    hazards = []
    directed = False
    for line in path.read_text().splitlines():
        p = line.split()
        if not p:
            continue
        # The testbench checks its directed hazard cases itself, so their lines are set aside
        if p[0] == "DIRECTED":
            directed = True
            cases.append({"ppdus": [], "new": [], "events": [], "info": None, "reset": False,
                          "directed": True})
        elif p[0] == "CASE":
            directed = False
            cases.append({"ppdus": [], "new": [], "events": [], "info": None, "reset": False})
        elif directed and p[0] == "NEW":
            continue
        elif p[0] == "HAZARD":
            hazards.append(line[len("HAZARD "):])
        elif p[0] in ("TBLRD", "TBLRDSMALL"):
            reads.append((p[0] == "TBLRDSMALL", int(p[1]), int(p[2], 16)))
        elif p[0] == "RATE":
            cases[-1]["rate"] = (int(p[1]), int(p[2]))
        elif p[0] == "RESET":
            cases[-1]["reset"] = True
        elif p[0] == "PPDU":
            cases[-1]["ppdus"].append({"fmt": int(p[1]), "psdu": int(p[2]), "apep": int(p[3]),
                                       "data": bytearray()})
        elif p[0] == "W":
            cases[-1]["ppdus"][-1]["data"] += int(p[1], 16).to_bytes(8, "little")
        elif p[0] == "NEW":
            new_by_queue.setdefault(int(p[1]), []).append(tuple(int(x) for x in p[2:]))
        elif p[0] == "EV":
            cases[-1]["events"].append(tuple(int(x) for x in p[1:]))
        elif p[0] == "INFO":
            cases[-1]["info"] = tuple(int(x) for x in p[1:])
            cases[-1]["info_at"] = len(cases[-1]["events"])
        elif p[0] == "MERGE":
            cases[-1]["merge_at"] = len(cases[-1]["events"])
        elif p[0] == "REKEY":
            cases[-1]["rekey_at"] = len(cases[-1]["events"])
        elif p[0] == "NEWSTA":
            cases[-1].setdefault("newsta", []).append((int(p[2]), int(p[3])))
        elif p[0] == "KEYREC":
            cases[-1].setdefault("keyrec", []).append(tuple(int(x) for x in p[1:]))
    cases = [c for c in cases if not c.get("directed")]
    return cases, new_by_queue, reads, hazards


def deaggregate(psdu, plan, errors, name):
    """Split a VHT PSDU along the plan, None where an MPDU went out as zero-length delimiters."""
    pos = 0
    out = []
    for m in plan:
        bits, crc, sig = struct.unpack("<HBB", psdu[pos:pos + 4])
        if sig != 0x4E or crc != crc8_delimiter(bits):
            errors.append(f"{name}: bad delimiter at {pos}: {psdu[pos:pos + 4].hex()}")
            return out
        length, eof = bits >> 2, bits & 1
        if length == 0:
            # The declared length holds: one zero-length delimiter per 4 octets of the subframe
            count = subframe(m["len"]) // 4
            if psdu[pos:pos + 4 * count] != psdu[pos:pos + 4] * count or bits != 0:
                errors.append(f"{name}: SN {m['sn']} not replaced by {count} delimiters")
            out.append(None)
            pos += 4 * count
            continue
        if length != m["len"]:
            errors.append(f"{name}: SN {m['sn']} delimiter length {length}, want {m['len']}")
            return out
        mpdu = psdu[pos + 4:pos + 4 + length]
        if struct.pack("<I", zlib.crc32(mpdu[:-4]) & 0xFFFFFFFF) != mpdu[-4:]:
            errors.append(f"{name}: bad FCS in MPDU at {pos}")
        out.append((mpdu[:-4], eof))
        pos += 4 + length + pad4(length)
    # Only EOF delimiters and zero octets may follow
    while pos + 4 <= len(psdu):
        bits, crc, sig = struct.unpack("<HBB", psdu[pos:pos + 4])
        if bits != 1 or sig != 0x4E or crc != crc8_delimiter(1):
            errors.append(f"{name}: bad EOF padding at {pos}")
            break
        pos += 4
    if any(psdu[pos:]):
        errors.append(f"{name}: nonzero octets after the EOF padding")
    return out


def check_mpdu(c, body, m, duration, errors, name, pn=None):
    fc, dur = body[0], struct.unpack("<H", body[2:4])[0]
    flags = body[1]
    key = key_in_force(c)
    want_flags = 0x02 | (0x08 if m.get("on_air", m["retry"]) else 0) | (0x80 if c["ht"] else 0)
    want_flags |= 0x40 if key else 0
    qos_data = c["kind"] == KIND_QOS_DATA
    if fc != (0x88 if qos_data else 0x08) or flags != want_flags or dur != duration:
        errors.append(f"{name}: header FC {fc:02x} flags {flags:02x} duration {dur}")
    amsdu = c["ring"] is None and c["amsdu_ok"]
    descs = {d["index"]: d for d in c["descs"]}
    first = descs[m["descs"][0]]
    a3 = OWN if amsdu else bytes.fromhex(first["sa"])
    a1 = bytes.fromhex(first["da"]) if c["group"] else PEER
    if body[4:10] != a1 or body[10:16] != OWN or body[16:22] != a3:
        errors.append(f"{name}: addresses {body[4:22].hex()}")
    sc = struct.unpack("<H", body[22:24])[0]
    if sc != m.get("air", m["sn"]) << 4:
        errors.append(f"{name}: sequence control {sc:04x}, want SN {m.get('air', m['sn'])}")
    qos = body[24]
    if qos_data and qos != (c["tid"] | (0x80 if amsdu else 0) | (0x20 if c["group"] else 0)):
        errors.append(f"{name}: QoS control {qos:02x}")
    hdr_len = QOS_HDR + 4 * c["ht"] if qos_data else 24
    if any(body[QOS_HDR:hdr_len]):
        errors.append(f"{name}: HT Control not zero")
    payload = body[hdr_len:]
    # Open a protected body with the reference model
    if key:
        try:
            got_pn, key_id, payload = crypto.unprotect(key["cipher"], bytes.fromhex(key["key"]),
                                                       body, hdr_len)
        except crypto.InvalidTag:
            errors.append(f"{name}: MIC does not verify")
            return
        if got_pn != pn or key_id != 0:
            errors.append(f"{name}: PN {got_pn:#x} key ID {key_id}, want PN {pn:#x} key ID 0")
    # Rebuild the body from the descriptors' buffers
    chains = []
    for i in m["descs"]:
        d = descs[i]
        if d["first"]:
            chains.append([])
        chains[-1].append(d)
    want = b""
    for k, chain in enumerate(chains):
        data = b"".join(bytes.fromhex(d["data"]) for d in chain)
        if amsdu:
            want += bytes.fromhex(chain[0]["da"]) + bytes.fromhex(chain[0]["sa"])
            want += struct.pack(">H", len(data)) + data
            if k != len(chains) - 1:
                want += bytes(pad4(SUB_HDR + len(data)))
        else:
            want += data
    if payload != want:
        errors.append(f"{name}: body differs ({len(payload)} octets, want {len(want)})")


def check_nonht(c, plan, ppdu, r, errors, name):
    """A non-HT PSDU is one MPDU and its FCS, without a delimiter."""
    m = plan[0]
    psdu = bytes(ppdu["data"][:ppdu["psdu"]])
    if ppdu["fmt"] != 0 or len(plan) != 1 or ppdu["psdu"] != m["len"] or ppdu["apep"] != m["len"]:
        errors.append(f"{name}: non-HT PSDU of {ppdu['psdu']} octets, want {m['len']}")
        return
    if struct.pack("<I", zlib.crc32(psdu[:-4]) & 0xFFFFFFFF) != psdu[-4:]:
        errors.append(f"{name}: bad FCS")
    check_mpdu(c, psdu[:-4], m, r["info"][0], errors, name)
    print(f"check: {name}: non-HT MPDU of {m['len']} octets verified")


def main():
    out = Path(sys.argv[1])
    cases = json.loads((out / "cases.json").read_text())
    runs, new_by_queue, reads, hazards = parse_capture(out / "capture.txt")
    errors = [f"hazard case: {h}" for h in hazards]
    # Ring SNs: QoS data per station and TID, restarted when the station turns valid again
    ring_sn = {}
    new_seen = {}
    next_pn = {}
    want_reads, restarts = expected_table(cases, table_events((out / "cmds.txt").read_text()))
    if reads != want_reads:
        for got, want in zip(reads, want_reads):
            if got != want:
                errors.append(f"station read of {want[1]} (small {want[0]}): "
                              f"got {got[2]:032x}, want {want[2]:032x}")
        if len(reads) != len(want_reads):
            errors.append(f"{len(reads)} station reads answered, want {len(want_reads)}")
    print(f"check: {len(reads)} station reads compared")
    if len(runs) != len(cases):
        errors.append(f"{len(runs)} cases captured, {len(cases)} generated")
    for c, r, restart in zip(cases, runs, restarts):
        name = c["name"]
        if "reset_after" in c:
            if not r["reset"]:
                errors.append(f"{name}: no reset seen")
            print(f"check: {name}: reset in mid-PPDU, {len(r['ppdus'])} PPDU started")
            ring_sn = {}
            continue
        if restart:
            ring_sn = {k: v for k, v in ring_sn.items() if k == "shared" or k[0] != c["station"]}
        if c.get("ring_lost"):
            # Nothing is planned or recorded, and the retry is charged like a late MPDU
            want = [(EV_LATE, r_["sn"], TXS_FETCH_ERROR) for r_ in c["retries"]]
            seen = new_seen.get(c["queue"], 0)
            extra = new_by_queue.get(c["queue"], [])[seen:]
            if r["events"] != want or r["ppdus"] or extra:
                errors.append(f"{name}: events {r['events']}, {len(r['ppdus'])} PPDUs, "
                              f"{len(extra)} records, want {want} and none")
            print(f"check: {name}: ring retry reported {r['events']}")
            continue
        flow = (c["station"], c["tid"]) if c["kind"] == KIND_QOS_DATA else "shared"
        plan, dropped = expected_plan(c, ring_sn.get(flow, 0))
        first = []
        if "rebuild" in c:
            first, plan, dropped = rebuilt_plan(c)
            if "merge_at" not in r:
                errors.append(f"{name}: no merge")
                continue
            # Each new MPDU of the discarded plan is returned to the scoreboard as unsent
            returned = [sn for kind, sn, _ in r["events"][r["merge_at"]:r.get("info_at", 0)]
                        if kind == EV_UNSENT]
            if returned != [m["sn"] for m in first]:
                errors.append(f"{name}: returned {returned}, want {[m['sn'] for m in first]}")
            r["events"] = r["events"][r.get("info_at", 0):]
            print(f"check: {name}: discarded {len(first)} MPDUs, rebuilt with SNs "
                  f"{[m['sn'] for m in plan]}")
        # A key write discards the waiting plan, charging nothing, and it is built again
        old_c = c
        rekeyed = "rekey" in c and c["rekey"]["mode"] == 0
        if rekeyed:
            first, plan, dropped, c = rekeyed_plan(c, ring_sn.get(flow, 0))
            if "rekey_at" not in r:
                errors.append(f"{name}: no key write")
                continue
            between = r["events"][r["rekey_at"]:r.get("info_at", 0)]
            returned = [sn for kind, sn, _ in between if kind == EV_UNSENT]
            charged = [(kind, sn) for kind, sn, _ in between if kind != EV_UNSENT]
            want_returned = [m["sn"] for m in first if not m["retry"]]
            if returned != want_returned or charged:
                errors.append(f"{name}: after the key write returned {returned} and reported "
                              f"{charged}, want {want_returned} returned and nothing charged")
            r["events"] = r["events"][r.get("info_at", 0):]
            print(f"check: {name}: key write discarded {len(first)} MPDUs, planned again with "
                  f"SNs {[m['sn'] for m in plan]}")
        if c["ring"] is not None:
            ring_sn[flow] = ring_sn.get(flow, 0) + len(plan) + len(dropped)
            print(f"check: {name}: ring SN {[m['sn'] for m in plan]} from flow {flow}")
        # Ring records name the station of their first descriptor, unless no response is due
        # or the first descriptor was never read
        if c["ring"] is not None:
            for known, station in r.get("newsta", []):
                if known and (station != c["station"] or c["group"]):
                    errors.append(f"{name}: record counted for station {station}, "
                                  f"want {'none' if c['group'] else c['station']}")
                if not known and not c["group"] and not any(m.get("fault") for m in dropped):
                    errors.append(f"{name}: record counted for no station")
            if r.get("newsta"):
                print(f"check: {name}: records name station "
                      f"{[s if k else None for k, s in r['newsta']]}")
        too_long = [sn for kind, sn, status in r["events"] if kind == EV_ERROR and status == 6]
        want_long = [m["sn"] for m in dropped if not m.get("fault") and not m.get("key")]
        key_drops = [m["sn"] for m in dropped if m.get("key")]
        if too_long != want_long:
            errors.append(f"{name}: too-long drops {too_long}, want {want_long}")
        # Failed descriptors and orphan MSDUs are dropped with a fetch error
        faulted = [sn for kind, sn, status in r["events"]
                   if kind == EV_ERROR and status == TXS_FETCH_ERROR]
        want_faults = [m["sn"] for m in dropped if m.get("fault")]
        if faulted != want_faults:
            errors.append(f"{name}: fetch-error drops {faulted}, want {want_faults}")
        elif want_faults:
            print(f"check: {name}: descriptor faults dropped at SNs {faulted}, "
                  f"descriptors {[m['descs'] for m in dropped if m.get('fault')]}")
        print(f"check: {name}: {len(plan)} MPDUs planned, "
              f"{sum(len(m['descs']) for m in plan)} descriptors")
        if not plan:
            # Nothing to send: only the scoreboard records of the drops are seen
            seen = new_seen.get(c["queue"], 0)
            want_new = [(m["sn"], m["descs"][0], len(m["descs"]), m["len"]) for m in dropped
                        if not m["retry"]]
            got_new = new_by_queue.get(c["queue"], [])[seen:seen + len(want_new)]
            new_seen[c["queue"]] = seen + len(want_new)
            if got_new != want_new or r["ppdus"]:
                errors.append(f"{name}: records {got_new} and {len(r['ppdus'])} PPDUs, "
                              f"want {want_new} and none")
            continue
        if len(r["ppdus"]) != 1 or r["info"] is None:
            errors.append(f"{name}: {len(r['ppdus'])} PPDUs")
            continue
        ppdu = r["ppdus"][0]
        if r["info"][1] != len(plan):
            errors.append(f"{name}: plan holds {r['info'][1]} MPDUs, want {len(plan)}")
        total = sum(subframe(m["len"]) for m in plan)
        # The builder keeps up with the peak PHY rate, 1.35 octets a cycle
        if name in ("worked_example", "amsdu_ppdu_limit"):
            octets, busy = r["rate"]
            print(f"check: {name}: builder staged {octets / busy:.2f} octets per busy cycle")
            if octets < 1.35 * busy:
                errors.append(f"{name}: builder rate {octets / busy:.2f} below 1.35 octets a cycle")
        if name == "worked_example" and total != 76160:
            errors.append(f"{name}: A-MPDU of {total} octets, want 76,160")
        # Duration covers SIFS and the block ack of a VHT session, or an ACK
        resp_len = 32 if (c["format"] == 2 and c["queue"] >= 4) else 14
        want_dur = -(-(SIFS + AirTime(0, RESP_RATE, 1, 0).time(resp_len)) // CYC_PER_US)
        if c["group"]:
            want_dur = 0
        if r["info"][0] != want_dur:
            errors.append(f"{name}: Duration {r['info'][0]}, want {want_dur}")
        if c["format"] == 0:
            # Its scoreboard records are passed over, so later cases of the ring find their own
            new_seen[c["queue"]] = new_seen.get(c["queue"], 0) + sum(
                1 for m in first + dropped + plan if not m["retry"])
            check_nonht(c, plan, ppdu, r, errors, name)
            continue
        if ppdu["apep"] != total:
            errors.append(f"{name}: A-MPDU length {ppdu['apep']}, want {total}")
        air = AirTime(c["format"], c["mcs"], c["nss"], c["sgi"])
        nsym = -(-(16 + 8 * total + 6) // air.ndbps)
        if ppdu["psdu"] != (nsym * air.ndbps - 22) // 8:
            errors.append(f"{name}: PSDU length {ppdu['psdu']} does not fill {nsym} symbols")
        # Every new MPDU is recorded with the scoreboard
        want_new = [(m["sn"], m["descs"][0], len(m["descs"]), m["len"])
                    for m in first + dropped + plan if not m["retry"]]
        # Cases that share a ring take its records in turn
        seen = new_seen.get(c["queue"], 0)
        got_new = new_by_queue.get(c["queue"], [])[seen:seen + len(want_new)]
        new_seen[c["queue"]] = seen + len(want_new)
        if got_new != want_new:
            errors.append(f"{name}: scoreboard records {got_new[:3]} want {want_new[:3]}")
        mpdus = deaggregate(bytes(ppdu["data"][:ppdu["psdu"]]), plan, errors, name)
        pns = [None] * len(plan)
        key = key_in_force(c)
        dropped_key = []
        if not key and r.get("keyrec"):
            errors.append(f"{name}: PNs recorded {r['keyrec'][:3]} with the slot not valid")
        if key:
            slot = key["slot"]
            if "key" in c:
                next_pn[slot] = key["pn"]
            # The discarded plan's first MPDUs took PNs of the old key as they were staged
            want_rec = []
            if rekeyed:
                _, taken, _ = expected_pns(old_c, first, next_pn[slot])
                want_rec = [(c["queue"], sn, slot, key_in_force(old_c)["gen"], pn)
                            for sn, pn in taken]
                next_pn[slot] = key["pn"]
            pns, fresh, next_pn[slot] = expected_pns(c, plan, next_pn[slot])
            want_rec += [(c["queue"], sn, slot, key["gen"], pn) for sn, pn in fresh]
            if r.get("keyrec", []) != want_rec:
                errors.append(f"{name}: PNs recorded {r.get('keyrec', [])[:3]}, "
                              f"want {want_rec[:3]}")
            dropped_key = [m["sn"] for m, pn in zip(plan, pns) if pn is None]
            print(f"check: {name}: {len(fresh)} fresh PNs from {fresh[0][1] if fresh else 0:#x}, "
                  f"{sum(1 for m in plan if 'pn' in m.get('rkey', {}))} retries with a PN")
        # Retries dropped by the planner are reported first, then those the framer passes
        got_key = [sn for kind, sn, status in r["events"]
                   if kind == EV_ERROR and status == TXS_KEY_REPLACED]
        if got_key != key_drops + dropped_key and "rekey" not in c:
            errors.append(f"{name}: key-replaced drops {got_key}, want {key_drops + dropped_key}")
        if key_drops or dropped_key:
            print(f"check: {name}: SNs {key_drops} dropped as key replaced before planning, "
                  f"{dropped_key} in the PPDU")
        # A failed buffer read is charged like a late MPDU, with its status
        late = {sn for kind, sn, status in r["events"]
                if kind == EV_LATE and status != TXS_FETCH_ERROR}
        failed = {sn for kind, sn, status in r["events"]
                  if (kind == EV_ERROR and status != 6 and sn not in want_faults and
                      sn not in key_drops) or
                  (kind == EV_LATE and status == TXS_FETCH_ERROR)}
        if "error_msdu" in c:
            bad_index = c["descs"][c["error_msdu"]]["index"]
            bad = [m["sn"] for m in plan if bad_index in m["descs"]]
            if bad and set(bad) != failed:
                errors.append(f"{name}: fetch error reported for {failed}, want {bad}")
        sent = [sn for kind, sn, _ in r["events"] if kind == EV_SENT]
        if c.get("sifs") and late:
            errors.append(f"{name}: continuation sent SNs {sorted(late)} as zero-length "
                          f"delimiters")
        if len(mpdus) != len(plan):
            errors.append(f"{name}: {len(mpdus)} subframes, want {len(plan)}")
            continue
        if "rekey" in c:
            # MPDUs reached after the key write go out empty: dropped if sent before, else
            # left for retry. The slot's next PNs come from the new key.
            outcome = [(kind, sn) for kind, sn, _ in r["events"]
                       if kind in (EV_SENT, EV_LATE, EV_ERROR)]
            empty = [m["sn"] for m, got in zip(plan, mpdus) if got is None]
            if rekeyed:
                # Built again under the new key: sent whole, or empty and dropped if it was
                # on air under the old key
                want = [(EV_SENT if pn is not None else EV_ERROR, m["sn"])
                        for m, pn in zip(plan, pns)]
                want_empty = [m["sn"] for m, pn in zip(plan, pns) if pn is None]
            else:
                cut = next((i for i, (kind, _) in enumerate(outcome) if kind != EV_SENT),
                           len(outcome))
                want = [(EV_SENT, m["sn"]) for m in plan[:cut]]
                want += [(EV_LATE, m["sn"]) for m in plan[cut:]]
                want_empty = [m["sn"] for m in plan[cut:]]
                if cut == len(plan):
                    errors.append(f"{name}: no MPDU reached after the key write")
            if outcome != want or empty != want_empty:
                errors.append(f"{name}: outcomes {outcome}, empty {empty}, want {want} and "
                              f"{want_empty}")
            replaced = [sn for kind, sn, status in r["events"]
                        if kind == EV_ERROR and status == TXS_KEY_REPLACED]
            if replaced != [m["sn"] for m in plan if m.get("on_air") and m["sn"] in empty]:
                errors.append(f"{name}: key-replaced drops {replaced}")
            if not rekeyed:
                next_pn[c["rekey"]["slot"]] = c["rekey"]["pn"]
            print(f"check: {name}: {len(plan) - len(empty)} MPDUs sent whole, "
                  f"{len(empty)} sent empty, {len(replaced)} dropped as key replaced")
        for m, got, pn in zip(plan, mpdus, pns):
            if got is None:
                if m["sn"] not in late | failed:
                    errors.append(f"{name}: SN {m['sn']} sent empty without a late report")
                continue
            body, eof = got
            if eof != (len(plan) == 1):
                errors.append(f"{name}: EOF bit {eof} on SN {m['sn']}")
            check_mpdu(c, body, m, r["info"][0], errors, f"{name} SN {m['sn']}", pn)
        if len(sent) + len(late) + len(failed) != len(plan):
            errors.append(f"{name}: {len(sent)} sent and {len(late)} late reports")
        print(f"check: {name}: {len(mpdus) - len(late) - len(failed)} MPDUs verified, "
              f"{len(late)} late, {len(failed)} failed, "
              f"PSDU {ppdu['psdu']} octets")
    for e in errors[:30]:
        print("check: " + e)
    if errors:
        print(f"FAIL tx_agg: {len(errors)} mismatches")
        sys.exit(1)
    print("PASS tx_agg")


if __name__ == "__main__":
    main()
