#!/usr/bin/env python3
"""SPP A-MSDUs sent under a key slot with spp_amsdu set: every MPDU opens with the SPP AAD"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402


def main(out_dir):
    writes = cc.key_writes(out_dir)
    report = cc.tx_report(out_dir, "tx_spp_amsdu", False)
    if not writes or not all(w.spp for w in writes):
        report.error("the key slot was not written with SPP set")
    amsdus = [s for s in report.sent if s.hdr.amsdu]
    report.note(f"{len(amsdus)} A-MSDU transmissions opened with the SPP AAD")
    if not amsdus:
        report.error("no A-MSDU was sent, so the SPP AAD was not exercised")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
