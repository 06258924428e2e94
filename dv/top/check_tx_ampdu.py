#!/usr/bin/env python3
"""Check the transmit A-MPDU test octet by octet against the reference model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import pcap  # noqa: E402
from model import tbfiles as tf  # noqa: E402

BASIC_RATES = 0x15


def main(out_dir):
    errors = []
    info, msdus = tf.tx_msdus(out_dir)
    mac = tf.addr_hex(info["mac"])
    peer = tf.addr_hex(info["peer"])
    tid = int(info["tid"])
    ssn = int(info["ssn"])
    rate = at.Rate.unpack(int(info["rate"], 16))
    sent = [p for p in tf.tx_psdus(out_dir) if p.rate.fmt == at.FMT_VHT]
    if not sent:
        print("check: ERROR no VHT PSDU sent")
        print("FAIL check_tx_ampdu")
        return 1
    psdu = sent[0]
    print(f"check: PSDU of {psdu.psdu_length} octets, APEP {psdu.apep}")

    # Length, padding and rate
    if psdu.rate != rate:
        errors.append(f"rate {psdu.rate}, want {rate}")
    if psdu.psdu_length != at.psdu_padded(rate, psdu.apep):
        errors.append(f"PSDU length {psdu.psdu_length}, want {at.psdu_padded(rate, psdu.apep)}")
    parsed = fr.parse_psdu(psdu.data, own_addrs=[peer])
    if parsed.bad_delimiters:
        errors.append(f"{parsed.bad_delimiters} bad delimiters")

    # Rebuild every MPDU with the model. The flags octet and Address 3 are
    # taken from the block's frame, since the specification leaves them open.
    resp = at.response_rate(rate, BASIC_RATES)
    duration = at.ceil_us(at.SIFS_CYC + at.cback_cycles(resp))
    expected = []
    for i, (_, _, _, body) in enumerate(msdus[:len(parsed.mpdus)]):
        got = parsed.mpdus[i].data
        hdr = fr.qos_data_header(peer, mac, got[16:22], (ssn + i) % 4096, tid, duration=duration,
                                 from_ds=bool(got[1] & fr.FLAG_FROM_DS), to_ds=bool(got[1] & fr.FLAG_TO_DS))
        expected.append(fr.mpdu(hdr, body))
    want = fr.vht_psdu(expected, psdu.psdu_length) if len(expected) > 1 else None
    if len(parsed.mpdus) != len(msdus):
        errors.append(f"{len(parsed.mpdus)} MPDUs in the first PSDU, {len(msdus)} queued")
    for i, (got, exp) in enumerate(zip(parsed.mpdus, expected)):
        if got.data != exp:
            first = next((k for k in range(min(len(got.data), len(exp))) if got.data[k] != exp[k]),
                         min(len(got.data), len(exp)))
            errors.append(f"MPDU {i} differs from octet {first}: got {got.data[first:first + 8].hex()}, "
                          f"want {exp[first:first + 8].hex()}")
    if want is not None and len(parsed.mpdus) == len(msdus) and psdu.data != want:
        errors.append("PSDU differs from the model outside the MPDUs (delimiters or padding)")

    # tshark
    path = os.path.join(out_dir, "tx_mpdus.pcap")
    pcap.write(path, [p.data for p in parsed.mpdus])
    rows = pcap.dissect_frames(path)
    for i, row in enumerate(rows):
        if not pcap.fcs_good(row):
            errors.append(f"tshark: MPDU {i} FCS bad")
        if row["wlan.fc.type_subtype"] != "0x0028" or int(row["wlan.seq"] or -1) != (ssn + i) % 4096:
            errors.append(f"tshark: MPDU {i} fields {row}")
    print(f"check: tshark dissected {len(rows)} MPDUs")

    # Completions
    _, ring = tf.region(out_dir, "tx_cpl.txt")
    cpls = tf.entries(ring)
    got = [(tf.field(e, 43, 32), tf.field(e, 47, 44), tf.field(e, 31, 0)) for e in cpls]
    want_cpl = [((ssn + i) % 4096, 0, cookie) for i, (_, _, cookie, _) in enumerate(msdus)]
    if got != want_cpl:
        errors.append(f"completions {got}, want {want_cpl}")

    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_tx_ampdu")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
