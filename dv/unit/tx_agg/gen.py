#!/usr/bin/env python3
"""Write whole-unit vectors: stations, rings, host buffers, retries and plan requests."""

import json
import random
import sys
from pathlib import Path

rng = random.Random(4242)

OWN = bytes.fromhex("020000000001")
PEER = bytes.fromhex("020000000042")
KIND_QOS_DATA = 0
KIND_DATA = 1
KIND_MGMT = 2
FMT_NON_HT = 0
FMT_VHT = 2
MAX_MPDU_CODES = {3895: 0, 7991: 1, 11454: 2}
PPDU_MAX_US = 5484


class Host:
    def __init__(self):
        self.lines = []
        self.next_addr = 0x1000
        self.tail = None

    def buffer(self, octets):
        addr = self.next_addr
        self.next_addr += (len(octets) + 63) // 64 * 64 + 64
        for off in range(0, len(octets), 32):
            self.lines.append(f"MEM {addr + off} {octets[off:off + 32].hex()}")
        # Fill the 16 octets behind the buffer when asked, none of them zero
        if self.tail is not None:
            fill = bytes(self.tail.randrange(1, 256) for _ in range(16))
            self.lines.append(f"MEM {addr + len(octets)} {fill.hex()}")
        return addr


def msdu_payload(length):
    body = bytes([0xAA, 0xAA, 0x03, 0, 0, 0, 0x08, 0x00])
    return (body + bytes(rng.randrange(256) for _ in range(length)))[:length]


def make_ring(host, queue, msdus, kind=KIND_QOS_DATA, ht=0, group=0, tid=5, station=3,
              start_index=0):
    """msdus: list of lists of descriptor buffer lengths. Returns descriptor records."""
    descs = []
    index = start_index
    for m, parts in enumerate(msdus):
        da = bytes([0x01, 0x00, 0x5E, 0, m >> 8, m & 0xFF]) if group else \
            bytes([0x02, 0x10, 0, 0, m >> 8, m & 0xFF])
        sa = bytes([0x02, 0x20, 0, 0, m >> 8, m & 0xFF])
        for p, length in enumerate(parts):
            data = msdu_payload(length)
            addr = host.buffer(data)
            d = {"index": index, "first": p == 0, "last": p == len(parts) - 1, "kind": kind,
                 "tid": tid, "station": station, "len": length, "addr": addr,
                 "da": da.hex(), "sa": sa.hex(), "data": data.hex(), "msdu": m}
            host.lines.append(
                f"DESC {queue} {index} {int(d['first'])} {int(d['last'])} {kind} {ht} {tid} {station} "
                f"{length} {addr} {int.from_bytes(da, 'little'):012x} "
                f"{int.from_bytes(sa, 'little'):012x} {group} {group}")
            descs.append(d)
            index += 1
    return descs


def case(host, cases, name, **kw):
    c = {"name": name, "session": len(cases) + 1, "ring": None, "budget_us": PPDU_MAX_US,
         "room_next": rng.randrange(4096), "room_count": 64, "max_mpdus": 64,
         "rts_threshold": 65535, "max_mpdu": 11454, "ampdu_exp": 7, "amsdu_ok": 1,
         "format": FMT_VHT, "mcs": 9, "nss": 2, "sgi": 1, "msdus": [[1500]] * 20,
         "retries": [], "kind": KIND_QOS_DATA, "ht": 0, "ac": 2, "hold": False, "group": 0,
         "station": 3, "tid": 5, "start_index": 0}
    c.update(kw)
    queue = (4 + c["session"]) if c["ring"] is None else c["ring"]
    c["queue"] = queue
    c["descs"] = make_ring(host, queue, c["msdus"], kind=c["kind"], ht=c["ht"], group=c["group"],
                           tid=c["tid"], station=c["station"], start_index=c["start_index"])
    # Write the session's key slot before the plan is asked for
    if "key" in c:
        k = c["key"]
        host.lines.append(f"KEY {k['slot']} {int(k['cipher'] == 'gcmp256')} {k['pn']} "
                          f"{int.from_bytes(bytes.fromhex(k['key']), 'little'):064x} "
                          f"{int(k.get('valid', True))}")
    # Retries point at the first descriptors of the ring, which the host keeps for refetch
    sta_rate = (c["format"], c["mcs"], c["nss"] - 1, c["sgi"])
    host.lines.append(
        f"CASE {c['session'] if c['ring'] is None else 0} {int(c['ring'] is not None)} "
        f"{c['ring'] or 0} {c['budget_us'] * 320} {c['room_next']} "
        f"{0 if c.get('wake') else c['room_count']} "
        f"{c['max_mpdus']} {c['rts_threshold']} {MAX_MPDU_CODES[c['max_mpdu']]} {c['ampdu_exp']} "
        f"{c['amsdu_ok']} {sta_rate[0]} {sta_rate[1]} {sta_rate[2]} {sta_rate[3]} "
        f"{c['start_index'] + len(c['descs'])} {c['start_index'] + c.get('first_new', 0)} "
        f"{c['ac']} {c['station']}")
    if "error_msdu" in c or "slow_after" in c:
        error_addr = c["descs"][c["error_msdu"]]["addr"] if "error_msdu" in c else 0
        host.lines.append(f"FAULT {error_addr} {c.get('slow_after', 1 << 31)}")
    if "desc_error" in c:
        host.lines.append(f"DERR {c['descs'][c['desc_error']]['index']}")
    if "reset_after" in c:
        host.lines.append(f"RESET {c['reset_after']}")
    if "pool" in c:
        host.lines.append(f"POOL {c['pool']}")
    if "rekey" in c:
        k = c["rekey"]
        host.lines.append(f"REKEY {k['mode']} {k['slot']} {int(k['cipher'] == 'gcmp256')} "
                          f"{k['pn']} {int.from_bytes(bytes.fromhex(k['key']), 'little'):064x}")
    for r in c["retries"]:
        line = f"RETRY {r['sn']} {r['desc_index']} {r['descs']} {r['mpdu_len']}"
        if "on_air" in r:
            line += (f" {int(r['on_air'])} {int('pn' in r)} {r['slot']} {r['gen']} "
                     f"{r.get('pn', 0)} {r['sec'] // 8}")
        host.lines.append(line)
    if c.get("wake"):
        host.lines.append(f"WAKE {c['room_count']}")
    if "rebuild" in c:
        r = c["rebuild"]
        host.lines.append(f"REBUILD {r['mode']} {r['sn']} {r['desc_index']} {r['descs']} "
                          f"{r['mpdu_len']}")
    if "reads_max" in c:
        host.lines.append(f"READS {c['reads_max']}")
    if c.get("hold_answer"):
        host.lines.append("AWAIT")
    if c.get("sifs"):
        host.lines.append("SIFS")
    host.lines.append("RUN2" if c.get("pair") else ("" if c["hold"] else "RUN"))
    cases.append(c)
    print(f"gen: case {name}, {len(c['msdus'])} MSDUs")


def table_reads(host, label, indices):
    host.lines.append(f"TBLRD {label} " + " ".join(str(i) for i in indices))
    print(f"gen: station reads {label} of {indices}")


def table_write(host, index, value, with_read=False):
    host.lines.append(f"{'TBLBOTH' if with_read else 'TBLWR'} {index} {value:032x}")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    host = Host()
    cases = []

    # Station table reads: whole entries as last written, out-of-build indices ignored
    table_write(host, 7, rng.getrandbits(128))
    table_write(host, 200, rng.getrandbits(128))
    table_write(host, 72, rng.getrandbits(128))
    table_reads(host, "start", [7, 72, 200, 9, 3, 127, 1023])
    table_write(host, 9, rng.getrandbits(128), with_read=True)
    table_write(host, 7, rng.getrandbits(128))
    table_reads(host, "rewrite", [7, 9, 7])

    # The small build holds eight stations and ignores the rest
    for index in (2, 7, 8, 130):
        host.lines.append(f"SMALLWR {index} {rng.getrandbits(128):032x}")
    table_reads(host, "small", [2, 7, 8, 130, 0, 3])

    # The first worked example: ten MPDUs of five 1,500-octet MSDUs, 76,160 octets
    case(host, cases, "worked_example", msdus=[[1500]] * 50, max_mpdu=7991, max_mpdus=10, ht=1)
    case(host, cases, "amsdu_ppdu_limit", msdus=[[1500]] * 40, mcs=9, nss=2)
    case(host, cases, "txop_trim", msdus=[[1500]] * 30, mcs=5, nss=1, budget_us=400)
    case(host, cases, "txop_rts", msdus=[[1500]] * 30, mcs=5, nss=1, budget_us=400,
         rts_threshold=2000)
    case(host, cases, "ampdu_limit", msdus=[[1500]] * 30, ampdu_exp=0)
    case(host, cases, "mpdu_limit", msdus=[[1500]] * 12, max_mpdu=3895)
    case(host, cases, "count_limit", msdus=[[700]] * 30, max_mpdus=3)
    case(host, cases, "window", msdus=[[400]] * 40, room_count=4)
    case(host, cases, "ppdu_limit", msdus=[[1500]] * 30, mcs=0, nss=1, sgi=0)
    case(host, cases, "chains_pads",
         msdus=[[rng.randrange(1, 300) for _ in range(rng.randrange(1, 4))] for _ in range(25)])
    case(host, cases, "no_amsdu", msdus=[[rng.randrange(40, 1600)] for _ in range(20)],
         amsdu_ok=0)
    # A first MSDU longer than the peer's MPDU limit is dropped and the rest are sent
    case(host, cases, "too_long", msdus=[[1500, 1500, 1500]] + [[1000]] * 8, max_mpdu=3895)
    case(host, cases, "first_alone", msdus=[[1500]] * 6, mcs=0, nss=1, budget_us=150)
    # A continuation asked for after an exchange that used up its TXOP has no time left, so the
    # plan holds its first MPDU alone, also when it is started later in a TXOP of its own
    case(host, cases, "txop_spent", msdus=[[rng.randrange(60, 121)] for _ in range(3)], mcs=0,
         nss=1, sgi=0, budget_us=0)
    # Retries of MPDUs built from the first descriptors, then new MSDUs after them
    retry_msdus = [[1500]] * 4 + [[900]] * 10
    c_idx = len(cases)
    case(host, cases, "retries_first", msdus=retry_msdus, first_new=4, room_count=6,
         retries=[{"sn": 4000 + i, "desc_index": 2 * i, "descs": 2,
                   "mpdu_len": 26 + 14 + 1500 + 2 + 14 + 1500 + 4} for i in range(2)])
    # A merge fails one older MPDU while the plan waits: the plan is rebuilt with that retry
    # first and its own MPDUs after it, once after channel access saw it ready and once before
    for mode, name in ((1, "rebuild_offered"), (2, "rebuild_early")):
        room_next = rng.randrange(1, 4096)
        case(host, cases, name, msdus=[[1500]] * 2 + [[rng.randrange(200, 1600)] for _ in range(8)],
             first_new=2, room_next=room_next, room_count=10, max_mpdus=4, amsdu_ok=0,
             rebuild={"mode": mode, "sn": (room_next - 3) % 4096, "desc_index": 1, "descs": 1,
                      "mpdu_len": 26 + 1500 + 4})
    # A read error on the first descriptor of a chained MSDU ends the plan before that MSDU
    case(host, cases, "desc_error", msdus=[[600]] * 2 + [[400, 400, 400]] + [[600]] * 3,
         amsdu_ok=0, desc_error=2)
    # A read error on the first descriptor of a plan drops that slot and planning goes on, and
    # one inside the first chain drops the chain up to it and then the orphaned rest of it
    case(host, cases, "desc_error_drop", msdus=[[700]] + [[600]] * 5, amsdu_ok=0, desc_error=0)
    case(host, cases, "desc_error_split", msdus=[[500, 300, 200]] + [[600]] * 4, desc_error=1)
    case(host, cases, "late_fetch", msdus=[[1500]] * 28, slow_after=7)
    case(host, cases, "fetch_error", msdus=[[1200]] * 20, error_msdu=9)
    case(host, cases, "reset_mid_ppdu", msdus=[[1500]] * 30, reset_after=300)
    case(host, cases, "after_reset", msdus=[[rng.randrange(40, 1600)] for _ in range(30)])
    # Two categories planned together, then sent in turn
    case(host, cases, "pair_vi", msdus=[[1200]] * 20, ac=2, hold=True)
    case(host, cases, "pair_be", msdus=[[rng.randrange(40, 1600)] for _ in range(20)], ac=1,
         pair=True)
    case(host, cases, "ring_single", ring=1, msdus=[[300], [200]], amsdu_ok=0)
    # The ring waits for the answer to its group frame, which solicits no response, before it
    # offers its next frame
    case(host, cases, "ring_group", ring=3, msdus=[[120]], amsdu_ok=0, group=1, hold_answer=True)
    case(host, cases, "ring_nonht", ring=2, msdus=[[700]], amsdu_ok=0, format=0, mcs=4, nss=1,
         sgi=0)

    # Category ring SNs: QoS data counts per station and TID, other data shares one counter
    flows = [("ring_tid2", 3, 2, KIND_QOS_DATA), ("ring_station4", 4, 5, KIND_QOS_DATA),
             ("ring_data", 3, 0, KIND_DATA), ("ring_tid5_again", 3, 5, KIND_QOS_DATA),
             ("ring_station4_again", 4, 5, KIND_QOS_DATA), ("ring_data_again", 4, 0, KIND_DATA),
             ("ring_tid2_again", 3, 2, KIND_QOS_DATA)]
    for k, (name, station, tid, kind) in enumerate(flows):
        case(host, cases, name, ring=0, msdus=[[rng.randrange(60, 900)]], amsdu_ok=0,
             station=station, tid=tid, kind=kind, start_index=k)

    # A ring frame too long for any PPDU still spends its flow's SN
    case(host, cases, "ring_too_long", ring=0, msdus=[[11500]], amsdu_ok=0, station=3, tid=2,
         start_index=len(flows))
    case(host, cases, "ring_after_drop", ring=0, msdus=[[400]], amsdu_ok=0, station=3, tid=2,
         start_index=len(flows) + 1)

    # The frame after a drop in the same plan looks its counter up as the drop writes it back
    case(host, cases, "ring_drop_then_send", ring=0, msdus=[[11500], [300]], amsdu_ok=0,
         station=4, start_index=len(flows) + 2)

    # A station entry that turns valid again restarts its counters
    table_write(host, 4, rng.getrandbits(81))
    case(host, cases, "ring_station4_restart", ring=0, msdus=[[200]], amsdu_ok=0, station=4,
         start_index=len(flows) + 4)

    # A ring retry whose descriptor refetch fails is charged a retry with a fetch error, not
    # planned, and the ring offers nothing new behind it
    case(host, cases, "ring_retry_lost", ring=3, msdus=[[300]], amsdu_ok=0, start_index=1,
         first_new=1, desc_error=0, ring_lost=True,
         retries=[{"sn": 77, "desc_index": 1, "descs": 1, "mpdu_len": 26 + 300 + 4}])

    # The window is full when the plan is asked for, and a merge opens it while the plan is
    # still being planned: the session is planned again instead of reported empty
    case(host, cases, "window_wake", msdus=[[500]] * 12, room_count=5, amsdu_ok=0, wake=True)

    # Staging eviction: the first MPDU of a 20-block pool is staged and the second waits for a
    # block when a merge fails an older MPDU. The discarded plan's copies must go back while the
    # builder still waits, so that the retry is staged and the category contends again.
    case(host, cases, "eviction", msdus=[[1500]] * 2 + [[3800]] * 6, first_new=2, room_next=4090,
         room_count=10, max_mpdus=4, amsdu_ok=0, pool=20,
         rebuild={"mode": 1, "sn": 4087, "desc_index": 1, "descs": 1, "mpdu_len": 26 + 1500 + 4})

    # Nonzero host octets behind every buffer must not reach the air: odd chains in A-MSDUs,
    # then single buffers. The cases draw from their own generator, so the later cases keep
    # their lengths, payloads and keys.
    saved = rng.getstate()
    tail_rng = random.Random(2828)
    host.tail = tail_rng
    case(host, cases, "buffer_tail_amsdu",
         msdus=[[tail_rng.randrange(1, 300) for _ in range(tail_rng.randrange(1, 4))]
                for _ in range(16)])
    case(host, cases, "buffer_tail_single", amsdu_ok=0,
         msdus=[[tail_rng.randrange(40, 302)] for _ in range(24)])
    host.tail = None
    rng.setstate(saved)

    # Protected sessions, last because their key stays written. The session's pairwise slot is
    # 2 x station 3 + key ID 0.
    slot = 6
    case(host, cases, "protected_ccmp", msdus=[[rng.randrange(40, 1600)] for _ in range(16)],
         key={"slot": slot, "cipher": "ccmp128", "pn": 0xFFFFFFF4, "gen": 1,
              "key": rng.randbytes(16).hex()})
    gcmp = {"slot": slot, "cipher": "gcmp256", "pn": 0x1_0000_0000, "gen": 2,
            "key": rng.randbytes(32).hex()}
    case(host, cases, "protected_gcmp", msdus=[[rng.randrange(40, 1600)] for _ in range(12)],
         amsdu_ok=0, key=gcmp)
    # Retries under the GCMP key: one keeps its PN, one sent under the replaced key is dropped,
    # and one never sent under it takes a fresh PN ahead of the new MPDUs
    room_next = rng.randrange(3, 4096)
    retry_len = 26 + 24 + 700 + 4
    case(host, cases, "protected_retries", msdus=[[700]] * 3 + [[500]] * 6, first_new=3,
         amsdu_ok=0, room_next=room_next, key_kept=gcmp,
         retries=[{"sn": (room_next - 3 + i) % 4096, "desc_index": i, "descs": 1,
                   "mpdu_len": retry_len, "sec": 24, "on_air": on_air, "slot": slot, "gen": gen,
                   "pn": pn}
                  for i, (on_air, gen, pn) in enumerate(((1, 2, 0x77), (1, 1, 0x99),
                                                          (0, 1, 0xAA)))])

    # A group frame of a category ring under group key 0, slot 2 x 128 stations, with a second
    # MSDU behind it in the same burst
    case(host, cases, "protected_group", ring=2, msdus=[[300], [200]], amsdu_ok=0, group=1,
         start_index=1, key={"slot": 256, "cipher": "ccmp128", "pn": 0x55, "gen": 1,
                             "key": rng.randbytes(16).hex()})

    # Keys written under staged MPDUs: a waiting ring plan is planned again, so a frame never on
    # air goes out whole under the new key and a retry sent before goes out empty and is
    # dropped, and a session PPDU on air sends the MPDUs it reaches after the write as
    # zero-length delimiters
    key3 = {"slot": slot, "cipher": "ccmp128", "pn": 0x500, "gen": 3,
            "key": rng.randbytes(16).hex()}
    key4 = {"slot": slot, "cipher": "gcmp256", "pn": 0x900, "gen": 4,
            "key": rng.randbytes(32).hex()}
    key5 = {"slot": slot, "cipher": "ccmp128", "pn": 0x40, "gen": 5,
            "key": rng.randbytes(16).hex()}
    ring_start = len(flows) + 5
    case(host, cases, "rekey_ring", ring=0, msdus=[[300]], amsdu_ok=0, station=3, tid=2,
         start_index=ring_start, key_kept=gcmp, rekey=dict(key3, mode=0))
    case(host, cases, "rekey_ring_sent", ring=0, msdus=[[300]], amsdu_ok=0, station=3, tid=2,
         start_index=ring_start + 1, first_new=1, key_kept=key3, rekey=dict(key4, mode=0),
         retries=[{"sn": 2000, "desc_index": ring_start + 1, "descs": 1,
                   "mpdu_len": 26 + 16 + 300 + 4, "sec": 16, "on_air": 1, "slot": slot,
                   "gen": 3, "pn": 0x600}])
    case(host, cases, "rekey_live", msdus=[[1500]] * 12, amsdu_ok=0, max_mpdus=12,
         key_kept=key4, rekey=dict(key5, mode=1))

    # A PPDU that passes most of its MPDUs on a slow host leaves their buffers unread, so the
    # category is free for the next plan once the reads already sent are in. The session's
    # station keeps the last key written, so its MPDUs are sealed.
    case(host, cases, "late_passed_unread", msdus=[[1500]] * 32, max_mpdus=32, amsdu_ok=0,
         key_kept=key5, slow_after=4, reads_max=24)

    # The slot is written with valid clear before the session is planned again. A retry sent
    # with its PN is dropped as key replaced before it is sized, while a retry whose PN was
    # taken but never sent and one sent before the slot had a key go out plain.
    cleared = {"slot": slot, "cipher": "ccmp128", "pn": 0x70, "gen": 6, "valid": False,
               "key": rng.randbytes(16).hex()}
    room_next = rng.randrange(3, 4096)
    case(host, cases, "retry_key_cleared", msdus=[[600]] * 3 + [[400]] * 3, first_new=3,
         amsdu_ok=0, room_next=room_next, key=cleared,
         retries=[{"sn": (room_next - 3 + i) % 4096, "desc_index": i, "descs": 1,
                   "mpdu_len": 26 + sec + 600 + 4, "sec": sec, "on_air": on_air, "slot": slot,
                   "gen": 5, **pn}
                  for i, (on_air, sec, pn) in enumerate(((1, 16, {"pn": 0x41}),
                                                         (0, 16, {"pn": 0x42}), (1, 0, {})))])

    # The slot then takes a key again. Retries planned plain, one never sent and one sent
    # before, are sized for the key and sent protected with fresh PNs.
    key6 = {"slot": slot, "cipher": "ccmp128", "pn": 0x3000, "gen": 7,
            "key": rng.randbytes(16).hex()}
    room_next = rng.randrange(2, 4096)
    case(host, cases, "retry_key_valid_late", msdus=[[500]] * 2 + [[300]] * 3, first_new=2,
         amsdu_ok=0, room_next=room_next, key=key6,
         retries=[{"sn": (room_next - 2 + i) % 4096, "desc_index": i, "descs": 1,
                   "mpdu_len": 26 + 500 + 4, "sec": 0, "on_air": on_air, "slot": slot,
                   "gen": 6}
                  for i, on_air in enumerate((0, 1))])

    # Two retries sent with PNs of an older key lead the session. The first is dropped, the
    # second ends the plan, and the plan left empty is made again, which drops the second and
    # sends the never-sent retry behind it with a fresh PN.
    room_next = rng.randrange(3, 4096)
    case(host, cases, "retry_key_two_lost", msdus=[[300]] * 3 + [[200]] * 2, first_new=3,
         amsdu_ok=0, room_next=room_next, key_kept=key6,
         retries=[{"sn": (room_next - 3 + i) % 4096, "desc_index": i, "descs": 1,
                   "mpdu_len": 26 + 16 + 300 + 4, "sec": 16, "on_air": on_air, "slot": slot,
                   "gen": 5, **pn}
                  for i, (on_air, pn) in enumerate(((1, {"pn": 0x43}), (1, {"pn": 0x44}),
                                                    (0, {})))])

    # A TXOP continuation of short MPDUs starts as soon as its first MPDU is staged, and the
    # framer must wait for the builder rather than send the next ones as zero-length
    # delimiters. The station still keeps the last key written.
    case(host, cases, "continuation_short", msdus=[[40]] * 12, amsdu_ok=0, key_kept=key6,
         sifs=True)

    # Chains of 9 and 17 descriptors among single MSDUs on a session ring and on a category
    # ring, run and checked in the testbench
    host.lines.append("LONGCHAINS")

    # Planner hazards on category rings, run and checked in the testbench: a control-frame
    # lookup inside a ring plan, the key of the frame behind a ring drop, ring restarts while a
    # plan waits for the scoreboard or for its descriptors or has taken carried descriptors, a
    # ring window filled by drops, and the lifetime of carried frames across the 65.5 ms wrap of
    # their read stamp and across a ring restart
    host.lines.append("HAZARDS")

    # Responses of session plans, checked in the testbench: an ACK for a non-HT PPDU and a block
    # ack for a VHT one, each awaited by the category until its merge
    host.lines.append("RESPONSES")

    # Read back at the end: the mid-PPDU reset forgot every write made before it
    table_reads(host, "end", [3, 4, 7, 72, 200])

    (out / "cmds.txt").write_text("\n".join(host.lines + ["END"]) + "\n")
    (out / "cases.json").write_text(json.dumps(cases))
    print(f"gen: {len(cases)} cases")


if __name__ == "__main__":
    main()
