#!/usr/bin/env python3
"""A plan staged while its key slot was empty goes out protected under the key written later"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402
from model import tbfiles as tf  # noqa: E402


def main(out_dir):
    report = cc.tx_report(out_dir, "tx_plain_then_key", False)
    words = cc.info_words(out_dir)
    rekey = int(cc.info_value(words, "rekey"))
    early = [p.index for p in tf.tx_psdus(out_dir) if p.request_cycle < rekey]
    if early:
        report.error(f"PSDUs {early} were requested before the key write at {rekey}, medium busy")
    report.note(f"{len(report.sent)} data MPDUs on air, all checked for protection")
    if not report.sent:
        report.error("no data MPDU went on air")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
