#!/usr/bin/env python3
"""Check that the MSDU read with SLVERR went out as zero-length delimiters"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

ERROR_MSDU = 3
QOS_HEADER_LEN = 26


def main(out_dir):
    errors = []
    info, msdus = tf.tx_msdus(out_dir)
    peer = tf.addr_hex(info["peer"])
    ssn = int(info["ssn"])
    sent = [p for p in tf.tx_psdus(out_dir) if p.rate.fmt == at.FMT_VHT]
    if not sent:
        errors.append("no VHT PSDU sent")
    else:
        parsed = fr.parse_psdu(sent[0].data, own_addrs=[peer])
        sns = [fr.parse_header(m.data).sn for m in parsed.mpdus]
        want_sns = [(ssn + i) % 4096 for i in range(len(msdus)) if i != ERROR_MSDU]
        if sns != want_sns:
            errors.append(f"SNs on air {sns}, want {want_sns}")
        mpdu_len = QOS_HEADER_LEN + msdus[ERROR_MSDU][1] + fr.FCS_LEN
        want_zero = (fr.DELIM_LEN + mpdu_len + (-mpdu_len % 4)) // fr.DELIM_LEN
        if parsed.zero_delimiters != want_zero:
            errors.append(f"{parsed.zero_delimiters} zero-length delimiters, want {want_zero}")
        if parsed.bad_delimiters:
            errors.append(f"{parsed.bad_delimiters} bad delimiters")
        print(f"check: {len(sns)} MPDUs and {parsed.zero_delimiters} zero-length delimiters")
    _, ring = tf.region(out_dir, "tx_cpl.txt")
    status = {tf.field(e, 31, 0): tf.field(e, 47, 44) for e in tf.entries(ring)}
    want = {cookie: (3 if i == ERROR_MSDU else 0) for i, _, cookie, _ in msdus}
    if status != want:
        errors.append(f"completion status by cookie {status}, want {want}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_tx_slverr")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
