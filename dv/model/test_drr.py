#!/usr/bin/env python3
"""Deficit round robin model against hand-worked orders"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import drr  # noqa: E402


def main():
    errors = 0
    cases = [
        # One PSDU per quantum each: strict alternation
        ({"a": [60] * 3, "b": [60] * 3}, 60, ["a", "b"] * 3),
        # A long PSDU overdraws and waits a round to repay
        ({"a": [150, 150], "b": [50] * 6}, 100, ["a", "b", "b", "a", "b", "b", "b", "b"]),
        # A queue that empties leaves, and the other sends alone
        ({"a": [10], "b": [100] * 3}, 100, ["a", "b", "b", "b"]),
    ]
    for queues, quantum, want in cases:
        got = drr.service_order(queues, quantum)
        print(f"model: quantum {quantum}, order {' '.join(got)}")
        if got != want:
            print(f"ERROR order {got}, want {want}")
            errors += 1
    # A zero-length MPDU in the first PSDU ends the turn after the second
    late = {"a": [True, False, False, False]}
    got = drr.service_order({"a": [60] * 4, "b": [60] * 3}, 300, late)
    print(f"model: quantum 300, first PSDU late, order {' '.join(got)}")
    if got != ["a", "a", "b", "b", "b", "a", "a"]:
        print(f"ERROR order {got} with a late PSDU")
        errors += 1
    times = {"a": [150, 150], "b": [50] * 6}
    shared = drr.shared_air_time(drr.service_order(times, 100), times)
    print(f"model: shared air time {shared}")
    if shared != {"a": 300, "b": 100}:
        print(f"ERROR shared air time {shared}")
        errors += 1
    print("PASS test_drr" if errors == 0 else f"FAIL test_drr: {errors} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
