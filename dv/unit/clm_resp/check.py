#!/usr/bin/env python3
"""Compare the response generator log with the expected results."""

import json
import os
import sys

CYC_PER_US = 320
RESPONSE_BOUND = 640


def main():
    out = sys.argv[1]
    with open(os.path.join(out, "expected.json")) as f:
        exp = json.load(f)
    ctrl = []
    nav = []
    events = None
    on = None
    with open(os.path.join(out, "resp_log.txt")) as f:
        for line in f:
            tok = line.split()
            if tok[0] == "CTRL":
                v = list(map(int, tok[1:]))
                ctrl.append(dict(zip(["latency", "kind", "rate", "duration", "ra", "ta", "tid",
                                      "ssn", "bitmap", "length", "sifs"], v)))
            elif tok[0] == "NAVON":
                on = int(tok[1])
            elif tok[0] == "NAVOFF":
                nav.append((int(tok[1]) - on) / CYC_PER_US)
            elif tok[0] == "EVENTS":
                events = list(map(int, tok[1:]))

    failures = 0

    def fail(msg):
        nonlocal failures
        failures += 1
        if failures <= 20:
            print(f"check: {msg}")

    # Compare responses field by field
    print(f"check: responses: {len(ctrl)} seen, {len(exp['ctrl'])} expected")
    if len(ctrl) != len(exp["ctrl"]):
        fail("response count differs")
    for i, (e, g) in enumerate(zip(exp["ctrl"], ctrl)):
        for key, value in e.items():
            if g[key] != value:
                fail(f"response {i} {key}: expected {value} got {g[key]}")
        if not g["sifs"]:
            fail(f"response {i} without the SIFS start flag")
        if g["latency"] > RESPONSE_BOUND:
            fail(f"response {i} handed over {g['latency']} cycles after receive end")
    if ctrl:
        print(f"check: worst hand-over {max(c['latency'] for c in ctrl)} cycles after receive end")

    # Compare NAV busy periods
    print(f"check: NAV periods: {len(nav)} seen, {len(exp['nav'])} expected")
    if len(nav) != len(exp["nav"]):
        fail(f"NAV periods {nav}")
    for i, (e, g) in enumerate(zip(exp["nav"], nav)):
        if "expect_us" in e and abs(g - e["expect_us"]) > 1.0:
            fail(f"NAV period {i} lasted {g:.2f} us, expected {e['expect_us']}")
        print(f"check: NAV period {i}: {g:.2f} us")

    if events != exp["events"]:
        fail(f"events expected {exp['events']} got {events}")

    if failures:
        print(f"FAIL clm_resp: {failures} mismatches")
        sys.exit(1)
    print("PASS clm_resp")


if __name__ == "__main__":
    main()
