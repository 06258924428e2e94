#!/usr/bin/env python3
"""Peak-rate transmit: no zero-length delimiter for lack of data, and the rate reached"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import goodput  # noqa: E402
from model import tbfiles as tf  # noqa: E402

MSDU_LEN = 1500


def main(out_dir):
    info = open(os.path.join(out_dir, "tx_peak.txt")).read().split()
    msdus = int(info[1])
    data = [p for p in tf.tx_psdus(out_dir) if p.rate.fmt == at.FMT_VHT and len(p.data) > 64]
    errors = []
    if not data:
        errors.append("no data PPDU")
    delivered = 0
    for p in data:
        parsed = fr.parse_psdu(p.data)
        bad_fcs = sum(1 for m in parsed.mpdus if not m.fcs_ok)
        print(f"tx_peak: PSDU {p.index}: {len(parsed.mpdus)} MPDUs, {p.psdu_length} octets, "
              f"{parsed.zero_delimiters} zero-length delimiters, {parsed.eof_delimiters} EOF")
        if parsed.zero_delimiters:
            errors.append(f"PSDU {p.index} carries {parsed.zero_delimiters} zero-length "
                          f"delimiters in place of late MPDUs")
        if parsed.bad_delimiters or bad_fcs:
            errors.append(f"PSDU {p.index}: {parsed.bad_delimiters} bad delimiters, "
                          f"{bad_fcs} bad FCS")
        delivered += goodput.msdus_in(p)
    if delivered != msdus:
        errors.append(f"{delivered} MSDUs on air, want {msdus}")

    # Rates over the data PPDUs and over the whole run
    if data:
        rate = data[0].rate
        phy_mbps = at.ndbps(rate) * at.CYC_PER_US / at.symbol_cycles(rate)
        air = sum(at.ppdu_cycles(p.rate, p.psdu_length) for p in data)
        span = data[-1].end_cycle - data[0].preamble_cycle
        bits = 8 * MSDU_LEN * delivered
        print(f"tx_peak: {len(data)} data PPDUs, {delivered} MSDUs")
        print(f"tx_peak: MSDU rate while on air {bits / (air / at.CYC_PER_US):.1f} Mb/s, "
              f"over the run {bits / (span / at.CYC_PER_US):.1f} Mb/s, PHY rate {phy_mbps:.1f} Mb/s")
    for e in errors:
        print("tx_peak: ERROR " + e)
    print(f"{'FAIL' if errors else 'PASS'} check_tx_peak")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
