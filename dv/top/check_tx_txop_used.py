#!/usr/bin/env python3
"""Every data PPDU against the TXOP limit: a PPDU whose exchange (PPDU, SIFS
and response) does not fit the TXOP carries one MPDU alone, a continuation
ends its exchange within the TXOP limit from the first preamble, and every
MPDU completes"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402
from model.cryptocheck import Report, info_value, info_words, tx_completions  # noqa: E402

TXS_OK = 0
CTRL = (fr.FC_RTS, fr.FC_BAR)


def contents(psdu):
    """(MPDUs with data, zero-length delimiters without EOF, first frame control)."""
    if psdu.rate.fmt == at.FMT_NON_HT:
        return 1, 0, psdu.data[0]
    parsed = fr.parse_psdu(psdu.data)
    first = parsed.mpdus[0].data[0] if parsed.mpdus else None
    return len(parsed.mpdus), parsed.zero_delimiters, first


def exchange_cycles(psdu, basic_rates):
    rate_index = at.response_rate(psdu.rate, basic_rates)
    response = at.ack_cycles(rate_index) if psdu.rate.fmt == at.FMT_NON_HT else \
        at.cback_cycles(rate_index)
    return at.ppdu_cycles(psdu.rate, psdu.psdu_length) + at.SIFS_CYC + response


def main(out_dir):
    report = Report("tx_txop_used")
    words = info_words(out_dir)
    limit = int(info_value(words, "txop_us")) * at.CYC_PER_US
    basic_rates = int(info_value(words, "basic_rates"))
    total = int(info_value(words, "ring_frames")) + int(info_value(words, "session_msdus"))

    txop_start = None
    data_ppdus = 0
    for psdu in tf.tx_psdus(out_dir):
        mpdus, late, first = contents(psdu)
        if first in CTRL:
            continue
        data_ppdus += 1
        if not psdu.sifs_start or txop_start is None:
            txop_start = psdu.preamble_cycle
        end = psdu.preamble_cycle + exchange_cycles(psdu, basic_rates)
        span = end - txop_start
        kind = "non-HT" if psdu.rate.fmt == at.FMT_NON_HT else "VHT"
        report.note(f"PSDU {psdu.index}: {kind}, {mpdus} MPDUs, {psdu.psdu_length} octets, "
                    f"{'continuation' if psdu.sifs_start else 'new TXOP'}, exchange ends "
                    f"{span / at.CYC_PER_US:.1f} us after the TXOP start")
        if span > limit and (mpdus + late > 1):
            report.error(f"PSDU {psdu.index}: {mpdus} MPDUs and {late} zero-length delimiters in "
                         f"an exchange of {span / at.CYC_PER_US:.1f} us, past the TXOP limit of "
                         f"{limit // at.CYC_PER_US} us, where only one MPDU may go alone")
        if psdu.sifs_start and span > limit:
            report.error(f"PSDU {psdu.index}: continuation ends its exchange "
                         f"{span / at.CYC_PER_US:.1f} us after the TXOP start, limit "
                         f"{limit // at.CYC_PER_US} us")

    cpls = tx_completions(out_dir)
    if len(cpls) != total or any(c["status"] != TXS_OK for c in cpls):
        report.error(f"completions {[(c['cookie'], c['status']) for c in cpls]}, model {total} "
                     f"with TXS_OK")
    if data_ppdus < total:
        report.error(f"{data_ppdus} data PPDUs for {total} MPDUs that each exceed the TXOP alone")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
