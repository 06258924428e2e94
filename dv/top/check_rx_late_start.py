#!/usr/bin/env python3
"""Check that no block ack starts late when the peer talks inside its SIFS, and that
withdrawn starts are counted"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

RESPONSE_BOUND = 640
BASIC_RATES = 0x15


def main(out_dir):
    report = ta.Report("rx_late_start")
    try:
        words = ta.info_words(out_dir)
        first_end = int(ta.info_value(words, "first_end"))
        second_start = int(ta.info_value(words, "second_start"))
        second_end = int(ta.info_value(words, "second_end"))
        count = int(ta.info_value(words, "late_start_count"))
        resp = int(ta.info_value(words, "late_start_resp"))
        psdus = tf.tx_psdus(out_dir)
        requests = ta.events(out_dir, "TXREQ")
        records = tf.rx_records(out_dir)
        _, ring = tf.region(out_dir, "rx_cpl.txt")
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    report.note(f"first receive end {first_end}, second PPDU from {second_start} to {second_end}")

    # Requests raised and lowered without a transfer are withdrawn starts
    taken = {p.request_cycle for p in psdus}
    withdrawn = [cycle for cycle, _, _ in requests if cycle not in taken]
    for cycle in withdrawn:
        report.note(f"transmit request at cycle {cycle} withdrawn")

    # Block acks the model expects: one per PPDU, from the reorder model after it
    peer_rates = [r[1] for r in records if r[0] == "PSDU"]
    recipient = baseq.Recipient(0)
    expected = []
    for record in records:
        if record[0] != "PSDU":
            continue
        for _, sn, _, _, _ in record[3]:
            if recipient.commit(sn) == baseq.STORE:
                recipient.drain_result(sn)
        expected.append(recipient.bitmap())
    if len(expected) != 2:
        report.error(f"{len(expected)} peer PSDUs logged, the test sends 2")
        return report.finish()

    # A start taken after the second PPDU began must be the block ack that answers it
    after = []
    for psdu in psdus:
        if psdu.rate.fmt != at.FMT_NON_HT or not psdu.data or psdu.data[0] != fr.FC_BA:
            report.error(f"PSDU {psdu.index} is not a block ack")
            continue
        _, _, _, ssn, bitmap = fr.block_ack_fields(psdu.data)
        if psdu.sifs_start and psdu.preamble_cycle == first_end + at.SIFS_CYC:
            report.note(f"block ack PSDU {psdu.index} taken before the second PPDU, requested "
                        f"{psdu.request_cycle - first_end} cycles after the first receive end")
            if (ssn, bitmap) != expected[0]:
                report.error(f"first block ack SSN {ssn} bitmap {bitmap:016x}, model "
                             f"{expected[0][0]} {expected[0][1]:016x}")
            continue
        after.append(psdu)
        latency = psdu.request_cycle - second_end
        report.note(f"block ack PSDU {psdu.index}: TXSTART {latency} cycles after the second "
                    f"receive end, SSN {ssn} bitmap {bitmap:016x}")
        if not psdu.sifs_start or psdu.preamble_cycle != second_end + at.SIFS_CYC:
            report.error(f"block ack PSDU {psdu.index} starts at {psdu.preamble_cycle} with "
                         f"sifs_start {int(psdu.sifs_start)}, which is SIFS after neither "
                         f"receive end: a late response")
        if not 0 < latency <= RESPONSE_BOUND:
            report.error(f"block ack PSDU {psdu.index}: TXSTART {latency} cycles after the second "
                         f"receive end, bound {RESPONSE_BOUND}")
        if (ssn, bitmap) != expected[1]:
            report.error(f"block ack PSDU {psdu.index}: SSN {ssn} bitmap {bitmap:016x}, model "
                         f"{expected[1][0]} {expected[1][1]:016x}")
        want_rate = at.response_rate(peer_rates[1], BASIC_RATES)
        if psdu.rate.mcs != want_rate:
            report.error(f"block ack PSDU {psdu.index}: rate {psdu.rate.mcs}, model {want_rate}")
    if len(after) != 1:
        report.error(f"{len(after)} block acks after the second PPDU began, the model sends 1")

    # Every withdrawn request is counted
    if resp != 0:
        report.error(f"CNT_LATE_START (0x052C) answered response {resp}")
    elif count != len(withdrawn):
        report.error(f"CNT_LATE_START reads {count}, {len(withdrawn)} requests withdrawn")

    # Both A-MPDUs delivered in order
    cpls = [e for e in tf.entries(ring) if tf.field(e, 39, 39)]
    sns = [tf.field(e, 63, 52) for e in cpls if tf.field(e, 35, 32) == baseq.RXS_OK]
    if sns != list(range(16)):
        report.error(f"receive completions for SNs {sns}, model 0 to 15")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
