#!/usr/bin/env python3
"""Pairwise key rewritten while an A-MPDU of that key is on air"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import cryptocheck as cc  # noqa: E402
from model import tbfiles as tf  # noqa: E402
from model import trafficcheck as tc  # noqa: E402

NAME = "crypto_key_on_air"

# Octets past the PHY position at the end of the write within which a
# subframe may still start as sent; past them every subframe is zero-length
MARGIN = 64


def on_air_psdu(out_dir):
    """The A-MPDU on air at the key write: only MPDUs that had started by
    then may carry the old key, every later one goes out as zero-length
    delimiters and the declared length holds."""
    report = tc.Report(NAME + "_psdu")
    words = cc.info_words(out_dir)
    index = int(cc.info_value(words, "rekey_psdu"))
    before = int(cc.info_value(words, "rekey_octet_before"))
    after = int(cc.info_value(words, "rekey_octet_after"))
    psdus = [p for p in tf.tx_psdus(out_dir) if p.index == index]
    if not psdus:
        report.error(f"no PSDU {index} recorded")
        return report.finish()
    psdu = psdus[0]
    tc.check_psdu(psdu, report)
    items, _ = tc.walk_vht(psdu, report)
    sent = [i[1] for i in items if i[0] == "mpdu"]
    late = [i for i in items if i[0] == "late"]
    for offset in sent:
        if offset >= after + MARGIN:
            report.error(f"PSDU {index}: MPDU at octet {offset} started after the key write "
                         f"(octets {before} to {after}) and went out whole")
    for offset, count in [(r[1], r[2]) for r in late]:
        if offset + 4 * count <= before:
            report.error(f"PSDU {index}: zero-length delimiters at octets {offset} to "
                         f"{offset + 4 * count}, before the key write")
        elif offset < before:
            report.error(f"PSDU {index}: zero-length delimiters from octet {offset}, across the "
                         f"key write at octet {before}")
    late_after = [r for r in late if r[1] + 4 * r[2] > before]
    if not late_after:
        report.error(f"PSDU {index}: no zero-length delimiters after the key write at octets "
                     f"{before} to {after}")
    report.note(f"key written while PSDU {index} was at octets {before} to {after}; MPDUs sent "
                f"at octets {sent}; zero-length runs at {[(r[1], r[2]) for r in late]}")
    return report.finish()


if __name__ == "__main__":
    rc = cc.check_key_replace(sys.argv[1], NAME)
    try:
        rc |= on_air_psdu(sys.argv[1])
    except (OSError, ValueError, KeyError) as exc:
        print(f"{NAME}: ERROR {exc}")
        print(f"FAIL check_{NAME}_psdu")
        rc = 1
    sys.exit(rc)
