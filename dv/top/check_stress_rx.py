#!/usr/bin/env python3
"""Check receive sessions from several peers against the reorder model"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import check_stress_mix as mix  # noqa: E402
from model import tbfiles as tf  # noqa: E402
from model.cryptocheck import Report  # noqa: E402


def main(out_dir):
    report = Report("stress_rx")
    try:
        info, _, marks = mix.read_log(out_dir)
        psdus = tf.tx_psdus(out_dir)
        events = tf.phy_events(out_dir)
    except (OSError, ValueError, KeyError, IndexError) as exc:
        report.error(f"cannot read the run's files: {exc}")
        return report.finish()
    if "END" not in marks:
        report.error("the test did not reach its end")
    for psdu in psdus:
        mix.tc.check_psdu(psdu, report)
    try:
        mix.check_rx(report, out_dir, info, psdus, events)
    except (OSError, ValueError, KeyError, IndexError) as exc:
        report.error(f"receive check failed to run: {exc!r}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
