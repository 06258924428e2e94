#!/usr/bin/env python3
"""Four A-MPDUs of 64 GCMP-256 MPDUs with 64-octet bodies at the peak rate, all delivered"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import cryptocheck as cc  # noqa: E402

RX_STATION = 1
RX_TID = 6
BOUND = 640


def main(out_dir):
    report = cc.check_rx(out_dir, "crypto_rx_peak_gcmp_64", {}, RX_STATION, RX_TID)
    words = cc.info_words(out_dir)
    latency = int(cc.info_value(words, "ba_latency"))
    report.note(f"worst block ack TXSTART {latency} cycles after receive end, bound {BOUND}")
    if latency < 0 or latency > BOUND:
        report.error(f"block ack TXSTART latency {latency}, bound {BOUND}")
    tail = int(cc.info_value(words, "drain_tail"))
    air = int(cc.info_value(words, "air_cycles"))
    span = int(cc.info_value(words, "span"))
    octets = int(cc.info_value(words, "octets"))
    report.note(f"last completion {tail} cycles after the last receive end")
    report.note(f"MSDU rate while on air {8 * octets / (air / at.CYC_PER_US):.1f} Mb/s, from the "
                f"first PPDU to the last completion {8 * octets / (span / at.CYC_PER_US):.1f} Mb/s")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
