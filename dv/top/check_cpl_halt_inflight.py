#!/usr/bin/env python3
"""A transmit completion write answered SLVERR while later ones follow: the
host takes the entries before the failed slot, clears and restarts the ring,
and the failed entry is written again at slot 0 with phase 1, ahead of every
later completion, so each MSDU is completed exactly once"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import tbfiles as tf  # noqa: E402
from model.cryptocheck import Report, info_value, info_words  # noqa: E402

CPL_BASE = 0x40_0000
CPL_WRITE_ID = 1
TXS_OK = 0


def main(out_dir):
    report = Report("cpl_halt_inflight")
    words = info_words(out_dir)
    fail_slot = int(info_value(words, "fail_slot"))
    fail_cycle = int(info_value(words, "fail_cycle"))
    restart = int(info_value(words, "restart_cycle"))
    _, msdus = tf.tx_msdus(out_dir)
    cookies = [cookie for _, _, cookie, _ in msdus]

    # The failed write, and any write to a later slot before the restart
    failed = None
    late = []
    with open(os.path.join(out_dir, "mem_writes.txt")) as f:
        for line in f:
            p = line.split()
            if len(p) < 6 or p[0] != "W" or int(p[2]) != CPL_WRITE_ID:
                continue
            cycle, addr = int(p[1]), int(p[3], 16)
            slot = (addr - CPL_BASE) // 16
            if cycle >= restart:
                continue
            if slot == fail_slot and failed is None:
                failed = int(p[5], 16)
            elif slot > fail_slot:
                late.append((cycle, slot, int(p[5], 16) & 0xFFFFFFFF))
    if failed is None:
        report.error(f"no write to completion slot {fail_slot} before the restart")
    for cycle, slot, cookie in late:
        report.note(f"slot {slot} written at cycle {cycle} ({cycle - fail_cycle} after the failing "
                    f"response), cookie {cookie:08x}, in the ring the host clears")

    before = tf.phase_entries(out_dir, "tx_cpl_before.txt")
    after = tf.phase_entries(out_dir, "tx_cpl.txt")
    if len(before) != fail_slot:
        report.error(f"{len(before)} entries before the halt, model {fail_slot}")
    if failed is not None and after and tf.field(after[0], 31, 0) != failed & 0xFFFFFFFF:
        report.error(f"slot 0 after the restart holds cookie {tf.field(after[0], 31, 0):08x}, "
                     f"not that of the failed write {failed & 0xFFFFFFFF:08x}")
    if len(after) != len(cookies) - fail_slot:
        report.error(f"{len(after)} entries after the restart, model {len(cookies) - fail_slot}")
    got = [tf.field(e, 31, 0) for e in before + after]
    for e in before + after:
        if tf.field(e, 47, 44) != TXS_OK:
            report.error(f"completion of cookie {tf.field(e, 31, 0):08x}: status "
                         f"{tf.field(e, 47, 44)}, model {TXS_OK}")
    for cookie in cookies:
        if got.count(cookie) != 1:
            report.error(f"MSDU with cookie {cookie:08x} completed {got.count(cookie)} times")
    for cookie in set(got) - set(cookies):
        report.error(f"completion with cookie {cookie:08x} of no queued MSDU")
    report.note(f"{len(before)} entries before the halt, slot {fail_slot} failed, {len(after)} "
                f"entries after the restart, {len(cookies)} MSDUs")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
