#!/usr/bin/env python3
"""Block-ack TXSTART after 64 protected MPDUs, and the MPDUs delivered decrypted"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402

RX_STATION = 1
RX_TID = 6

BOUND = 640


def main(out_dir):
    report = cc.check_rx(out_dir, "crypto_ba_latency", {}, RX_STATION, RX_TID)
    words = cc.info_words(out_dir)
    latency = int(cc.info_value(words, "ba_latency"))
    report.note(f"block ack TXSTART {latency} cycles after receive end with CCMP, bound {BOUND}")
    if latency < 0 or latency > BOUND:
        report.error(f"block ack TXSTART latency {latency}, bound {BOUND}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
