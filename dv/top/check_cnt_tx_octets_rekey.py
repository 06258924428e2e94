#!/usr/bin/env python3
"""CNT_STA_TX_OCTETS after two late MPDUs are resized for GCMP-256: the sum of
the acknowledged MPDUs as sent, MAC header to FCS"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import crypto  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402
from model.cryptocheck import (Report, info_value, info_words, key_writes, psdu_mpdus,  # noqa: E402
                               tx_completions)

QOS_HEADER = 26
MSDU_LEN = 300
TXS_OK = 0


def main(out_dir):
    report = Report("cnt_tx_octets_rekey")
    words = info_words(out_dir)
    counted = int(info_value(words, "tx_octets"))
    writes = key_writes(out_dir)
    rekey_cycle = writes[-1].cycle

    # Last transmission of each SN, and the cipher of the slot when it was requested
    last = {}
    for psdu in tf.tx_psdus(out_dir):
        for _, mpdu in psdu_mpdus(psdu):
            hdr = fr.parse_header(mpdu)
            if hdr.ftype != 2:
                continue
            key = [w for w in writes if w.cycle <= psdu.request_cycle][-1]
            last[hdr.sn] = (len(mpdu), key, psdu.request_cycle)
    cpls = tx_completions(out_dir)
    if len(cpls) != 3 or any(c["status"] != TXS_OK for c in cpls):
        report.error(f"completions {[(c['sn'], c['status']) for c in cpls]}, model three TXS_OK")
    want = 0
    for c in cpls:
        if c["sn"] not in last:
            report.error(f"SN {c['sn']} completed but never on air whole")
            continue
        length, key, cycle = last[c["sn"]]
        model = QOS_HEADER + MSDU_LEN + crypto.overhead(key.cipher) + fr.FCS_LEN
        if length != model:
            report.error(f"SN {c['sn']}: {length} octets on air under {key.cipher}, model {model}")
        want += model
    resized = [sn for sn, (_, key, cycle) in last.items() if cycle > rekey_cycle]
    if len(resized) != 2:
        report.error(f"{len(resized)} SNs went on air whole after the key write, the case needs two")
    report.note(f"CNT_STA_TX_OCTETS {counted}, model {want} from the MPDUs as sent")
    if counted != want:
        report.error(f"CNT_STA_TX_OCTETS of station 0 is {counted}, model {want}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
