#!/usr/bin/env python3
"""Compare the deaggregator log with the expected results."""

import json
import os
import sys

EVENT_NAMES = ["bad_delim", "bad_fcs", "cut", "no_space", "duplicate", "refused", "stored",
               "phy_error", "other_bss"]


def main():
    out = sys.argv[1]
    with open(os.path.join(out, "expected.json")) as f:
        exp = json.load(f)
    got = {k: [] for k in ("rsv", "req", "close", "data", "ctrl", "nav", "rxend", "sta")}
    events = None
    returns = 0
    words = []
    req_cycles = []
    rxend_cycles = []
    # Drop what a PPDU cut by reset logged before the reset
    lines = []
    with open(os.path.join(out, "dag_log.txt")) as f:
        for line in f:
            if line.startswith("RESET"):
                while lines and not lines[-1].startswith("MARK"):
                    lines.pop()
                continue
            lines.append(line)
    events = {name: 0 for name in EVENT_NAMES}
    ppdu_reqs = []
    for line in lines:
        tok = line.split()
        kind, rest = tok[0], tok[1:]
        if kind == "MARK":
            continue
        if kind == "EV":
            events[EVENT_NAMES[int(rest[1])]] += 1
            continue
        cycle = int(rest[0])
        val = rest[1:]
        if kind == "RSV":
            got["rsv"].append(int(val[0]))
        elif kind == "RET":
            returns += 1
        elif kind == "REQ":
            got["req"].append([int(v) for v in val])
            req_cycles.append(cycle)
            ppdu_reqs.append(cycle)
        elif kind == "WR":
            words.append(val[0])
        elif kind == "CLOSE":
            skip, length, in_sess, sess, sta, tid, sn, gen = map(int, val)
            close = {"skip": skip, "length": length}
            if not skip:
                close.update(in_session=in_sess, session=sess if in_sess else None,
                             session_gen=gen,
                             station=sta, tid=tid, sn=sn)
                data = b"".join(bytes.fromhex(w)[::-1] for w in words)
                got["data"].append(data[:length].hex())
            got["close"].append(close)
            words = []
        elif kind == "CTRL":
            frame, ta, tid, ssn, bitmap = map(int, val)
            ctrl = {"frame": frame, "ta": ta}
            if frame == 6:
                ctrl.update(tid=tid, ssn=ssn, bitmap=bitmap)
            got["ctrl"].append(ctrl)
        elif kind == "STA":
            got["sta"].append([int(v) for v in val])
        elif kind == "NAV":
            got["nav"].append([int(v) for v in val])
        elif kind == "RXEND":
            v = list(map(int, val))
            names = ["vht", "any_good", "ack", "ba", "rts", "bar", "duration", "ta",
                     "sess_hit", "session", "tid", "bar_ssn", "error"]
            rx = dict(zip(names, v))
            rxend_cycles.append(cycle)
            got["rxend"].append(rx)
            got.setdefault("req_per_ppdu", []).append(len(ppdu_reqs))
            ppdu_reqs = []

    failures = 0

    def fail(msg):
        nonlocal failures
        failures += 1
        if failures <= 20:
            print(f"check: {msg}")

    # An unknown station leaves the station field free
    for e, g in zip(exp["close"], got["close"]):
        if "station" in e and e["station"] is None:
            g["station"] = None

    # Compare each stream
    for key in ("rsv", "req", "close", "data", "ctrl", "nav", "sta"):
        e, g = exp[key], got[key]
        print(f"check: {key}: {len(g)} seen, {len(e)} expected")
        for i, (a, b) in enumerate(zip(e, g)):
            if a != b:
                fail(f"{key}[{i}] expected {a} got {b}")
                break
        if len(e) != len(g):
            fail(f"{key}: expected {len(e)} entries, got {len(g)}")

    # Compare receive-end summaries on the fields that matter
    print(f"check: rxend: {len(got['rxend'])} seen, {len(exp['rxend'])} expected")
    if len(got["rxend"]) != len(exp["rxend"]):
        fail("rxend count differs")
    for i, (e, g) in enumerate(zip(exp["rxend"], got["rxend"])):
        for field in ("vht", "any_good", "ack", "ba", "rts", "bar", "sess_hit", "error"):
            if e.get(field, 0) != g[field]:
                fail(f"rxend[{i}].{field} expected {e.get(field, 0)} got {g[field]}")
        if e["ack"] or e["ba"] or e["rts"] or e["bar"]:
            for field in ("duration", "ta"):
                if e[field] != g[field]:
                    fail(f"rxend[{i}].{field} expected {e[field]} got {g[field]}")
        if e["sess_hit"]:
            for field in ("session", "tid"):
                if e[field] != g[field]:
                    fail(f"rxend[{i}].{field} expected {e[field]} got {g[field]}")
        if e["bar"] and e["bar_ssn"] != g["bar_ssn"]:
            fail(f"rxend[{i}].bar_ssn expected {e['bar_ssn']} got {g['bar_ssn']}")

    # Check that every request of a PPDU comes before its receive-end summary
    if got.get("req_per_ppdu") != exp["req_per_ppdu"]:
        fail(f"requests per PPDU expected {exp['req_per_ppdu']} got {got.get('req_per_ppdu')}")
    for c in rxend_cycles:
        if c in req_cycles:
            fail(f"request in the cycle of a receive end at {c}")

    # Buffers given back and events
    skips = sum(1 for c in got["close"] if c["skip"])
    if returns != skips:
        fail(f"{returns} buffers returned for {skips} skipped entries")
    if events != exp["events"]:
        fail(f"events expected {exp['events']} got {events}")
    print(f"check: events {events}")

    if failures:
        print(f"FAIL clm_rx_deagg: {failures} mismatches")
        sys.exit(1)
    print("PASS clm_rx_deagg")


if __name__ == "__main__":
    main()
