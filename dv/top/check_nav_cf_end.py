#!/usr/bin/env python3
"""NAV reset by CF-End: CTS answers, the waiting TXOP and the CTS counters against the NAV model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import nav  # noqa: E402
from model import tbfiles as tf  # noqa: E402


def check_nav_test(out_dir, name, reset_kind, resets_wanted):
    report = cc.Report(name)
    print(f"{name}: replaying the receptions through the NAV model")
    cts_sent, cts_nav, resets = nav.check(out_dir, name, report)
    kinds = [kind for kind, _ in resets]
    if kinds.count(reset_kind) != resets_wanted or len(kinds) != resets_wanted:
        report.error(f"model resets {kinds}, the stimulus meant {resets_wanted} by {reset_kind}")

    # The queued frame is sent and acknowledged
    _, ring = tf.region(out_dir, "tx_cpl.txt")
    done = [e for e in tf.entries(ring) if tf.field(e, 63, 63)]
    if len(done) != 1 or tf.field(done[0], 47, 44) != cc.TXS_OK:
        report.error(f"transmit completions {[(tf.field(e, 31, 0), tf.field(e, 47, 44)) for e in done]}, "
                     f"model one with status {cc.TXS_OK}")

    # CTS counters against the model's decisions
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    for key, want in (("CNT_CTS_SENT", cts_sent), ("CNT_CTS_NAV", cts_nav)):
        report.note(f"{key} model {want} read {got.get(key)}")
        if got.get(key) != want:
            report.error(f"{key} reads {got.get(key)}, model {want}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(check_nav_test(sys.argv[1], "nav_cf_end", "cf_end", 2))
