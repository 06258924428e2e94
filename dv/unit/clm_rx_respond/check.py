#!/usr/bin/env python3
"""Compare the responses of the receive-to-response path with the expected ones."""

import json
import os
import sys

RESPONSE_BOUND = 640


def main():
    out = sys.argv[1]
    with open(os.path.join(out, "expected.json")) as f:
        expected = json.load(f)
    got = []
    with open(os.path.join(out, "respond_log.txt")) as f:
        for line in f:
            tok = line.split()
            if tok[0] == "CTRL":
                v = list(map(int, tok[1:]))
                got.append(dict(zip(["latency", "kind", "rate", "duration", "ra", "ssn",
                                     "bitmap"], v)))
    failures = 0
    print(f"check: responses: {len(got)} seen, {len(expected)} expected")
    if len(got) != len(expected):
        failures += 1
        print("check: response count differs")
    for i, (e, g) in enumerate(zip(expected, got)):
        for key, value in e.items():
            if g[key] != value:
                failures += 1
                print(f"check: response {i} {key}: expected {value:#x} got {g[key]:#x}")
        if g["latency"] > RESPONSE_BOUND:
            failures += 1
            print(f"check: response {i} {g['latency']} cycles after receive end")
    if got:
        print(f"check: worst response {max(g['latency'] for g in got)} cycles after receive end")
    if failures:
        print(f"FAIL clm_rx_respond: {failures} mismatches")
        sys.exit(1)
    print("PASS clm_rx_respond")


if __name__ == "__main__":
    main()
