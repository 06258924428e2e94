#!/usr/bin/env python3
"""A transmit completion write fails, the ring is restarted, the same completion
fails again at slot 0, and the ring is restarted once more: the host takes each
completion exactly once, in the order the block first wrote them, all TXS_OK"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import tbfiles as tf  # noqa: E402
from model.cryptocheck import Report, info_value, info_words  # noqa: E402

NAME = "cpl_halt_twice"
CPL_BASE = 0x40_0000
CPL_WRITE_ID = 1
TXS_OK = 0


def writes(out_dir):
    """(cycle, slot, cookie) of every completion write beat in log order."""
    out = []
    with open(os.path.join(out_dir, "mem_writes.txt")) as f:
        for line in f:
            p = line.split()
            if len(p) < 6 or p[0] != "W" or int(p[2]) != CPL_WRITE_ID:
                continue
            addr = int(p[3], 16)
            if addr % 16 == 0 and CPL_BASE <= addr < CPL_BASE + 0x1000:
                out.append((int(p[1]), (addr - CPL_BASE) // 16, int(p[5], 16) & 0xFFFFFFFF))
    return out


def main(out_dir):
    report = Report(NAME)
    words = info_words(out_dir)
    first_fail = int(info_value(words, "first_fail_cycle"))
    first_restart = int(info_value(words, "first_restart_cycle"))
    second_fail = int(info_value(words, "second_fail_cycle"))
    second_restart = int(info_value(words, "second_restart_cycle"))
    fail_slot = int(info_value(words, "fail_slot"))
    _, msdus = tf.tx_msdus(out_dir)
    cookies = [cookie for _, _, cookie, _ in msdus]
    log = writes(out_dir)

    # The order the block first tried each completion is its queue order
    first_try = []
    for _, _, cookie in log:
        if cookie not in first_try:
            first_try.append(cookie)

    # The same completion failed twice: first at the failing slot, then at slot 0
    failed = [c for cycle, slot, c in log if cycle <= first_fail and slot == fail_slot]
    retried = [c for cycle, slot, c in log if first_restart <= cycle <= second_fail and slot == 0]
    if not failed:
        report.error(f"no write to completion slot {fail_slot} before the first failure")
    elif not retried:
        report.error("no write to slot 0 between the first restart and the second failure")
    elif retried[0] != failed[-1]:
        report.error(f"slot 0 after the first restart carried cookie {retried[0]:08x}, the failed "
                     f"write {failed[-1]:08x}")
    behind = [slot for cycle, slot, _ in log if first_restart <= cycle < second_restart and slot]
    report.note(f"slots written behind slot 0 before the second restart: {behind}")

    # What the host takes in its three passes
    first = tf.phase_entries(out_dir, "tx_cpl_first.txt")
    second = tf.phase_entries(out_dir, "tx_cpl_second.txt")
    last = tf.phase_entries(out_dir, "tx_cpl.txt")
    if len(first) != fail_slot:
        report.error(f"{len(first)} entries before the first halt, model {fail_slot}")
    if second:
        report.error(f"{len(second)} entries before the second halt, model 0 (slot 0 failed)")
    got = [tf.field(e, 31, 0) for e in first + second + last]
    if failed and last and tf.field(last[0], 31, 0) != failed[-1]:
        report.error(f"slot 0 after the second restart holds cookie "
                     f"{tf.field(last[0], 31, 0):08x}, not the twice-failed {failed[-1]:08x}")
    for e in first + second + last:
        if tf.field(e, 47, 44) != TXS_OK:
            report.error(f"completion of cookie {tf.field(e, 31, 0):08x}: status "
                         f"{tf.field(e, 47, 44)}, model {TXS_OK}")
    for cookie in cookies:
        if got.count(cookie) != 1:
            report.error(f"MSDU with cookie {cookie:08x} completed {got.count(cookie)} times")
    for cookie in set(got) - set(cookies):
        report.error(f"completion with cookie {cookie:08x} of no queued MSDU")
    if got != first_try:
        report.error(f"host took cookies {[f'{c:08x}' for c in got]}, first written in the order "
                     f"{[f'{c:08x}' for c in first_try]}")
    report.note(f"{len(first)} entries before the first halt, {len(second)} before the second, "
                f"{len(last)} after the second restart, {len(cookies)} MSDUs")
    return report.finish()


if __name__ == "__main__":
    try:
        rc = main(sys.argv[1])
    except (OSError, ValueError, KeyError, IndexError) as exc:
        print(f"{NAME}: ERROR {exc}")
        print(f"FAIL check_{NAME}")
        rc = 1
    sys.exit(rc)
