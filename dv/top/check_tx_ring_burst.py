#!/usr/bin/env python3
"""Check two category rings, each rung once, frame by frame against the reference model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import pcap  # noqa: E402
from model import tbfiles as tf  # noqa: E402

BASIC_RATES = 0x15
MGMT_SUBTYPE = 1
RINGS = {0xAA03: "AC_VO", 0xBB01: "AC_BE"}
RING_NUMBERS = {"AC_VO": 3, "AC_BE": 1}


def main(out_dir):
    errors = []
    try:
        info, msdus = tf.tx_msdus(out_dir)
        psdus = tf.tx_psdus(out_dir)
        _, ring = tf.region(out_dir, "tx_cpl.txt")
    except (OSError, ValueError, KeyError) as exc:
        print(f"check: ERROR {exc}")
        print("FAIL check_tx_ring_burst")
        return 1
    mac = tf.addr_hex(info["mac"])
    peer = tf.addr_hex(info["peer"])
    rate = at.Rate.unpack(int(info["rate"], 16))

    # Queued frames of each ring in ring order
    queued = {name: [] for name in RINGS.values()}
    for _, _, cookie, body in msdus:
        queued[RINGS[cookie >> 16]].append((cookie, body))

    # Every data or management PPDU carries one MPDU to the peer
    sent = {name: [] for name in RINGS.values()}
    frames = []
    for psdu in psdus:
        if psdu.rate.fmt != at.FMT_VHT:
            continue
        if psdu.rate != rate:
            errors.append(f"PSDU {psdu.index}: rate {psdu.rate}, want {rate}")
        parsed = fr.parse_psdu(psdu.data, own_addrs=[peer])
        if parsed.bad_delimiters or len(parsed.mpdus) != 1:
            errors.append(f"PSDU {psdu.index}: {len(parsed.mpdus)} MPDUs, "
                          f"{parsed.bad_delimiters} bad delimiters, want one MPDU")
            continue
        data = parsed.mpdus[0].data
        frames.append(data)
        name = "AC_VO" if data[0] == fr.FC_MGMT | MGMT_SUBTYPE << 4 else "AC_BE"
        sent[name].append((psdu.index, data))
    print(f"check: {len(sent['AC_VO'])} management and {len(sent['AC_BE'])} data MPDUs on air")

    # Rebuild every MPDU with the model, in ring order. The SN of a category ring frame is
    # taken from the frame, since the specification leaves its numbering open.
    resp = at.response_rate(rate, BASIC_RATES)
    duration = at.ceil_us(at.SIFS_CYC + at.ack_cycles(resp))
    air_sn = {}
    for name, want in queued.items():
        got = sent[name]
        if len(got) != len(want):
            errors.append(f"{name}: {len(got)} MPDUs sent, {len(want)} queued")
        for k, ((index, data), (cookie, body)) in enumerate(zip(got, want)):
            sn = fr.parse_header(data).sn
            if name == "AC_VO":
                hdr = fr.mgmt_header(MGMT_SUBTYPE, peer, mac, mac, sn, duration=duration)
            else:
                hdr = fr.data_header(peer, mac, mac, sn, duration=duration)
            exp = fr.mpdu(hdr, body)
            if data != exp:
                first = next((i for i in range(min(len(data), len(exp))) if data[i] != exp[i]),
                             min(len(data), len(exp)))
                errors.append(f"{name} frame {k} in PSDU {index} differs from octet {first}: "
                              f"got {data[first:first + 8].hex()}, want {exp[first:first + 8].hex()}")
            air_sn[cookie] = sn

    # tshark
    if frames:
        path = os.path.join(out_dir, "tx_mpdus.pcap")
        pcap.write(path, frames)
        bad = [r for r in pcap.dissect_frames(path) if not pcap.fcs_good(r)]
        if bad:
            errors.append(f"tshark finds {len(bad)} MPDUs with a bad FCS")
        print(f"check: tshark dissected {len(frames)} MPDUs")

    # Completions: acknowledged, in ring order within each ring, under the SN on air
    cpls = [e for e in tf.entries(ring) if tf.field(e, 63, 63)]
    order = {name: [] for name in RINGS.values()}
    for e in cpls:
        cookie = tf.field(e, 31, 0)
        name = RINGS.get(cookie >> 16)
        if name is None or tf.field(e, 60, 52) != RING_NUMBERS[name]:
            errors.append(f"completion of cookie {cookie:08x} on ring {tf.field(e, 60, 52)}")
            continue
        order[name].append(cookie)
        status = tf.field(e, 47, 44)
        sn = tf.field(e, 43, 32)
        if status != 0:
            errors.append(f"completion of cookie {cookie:08x}: status {status}, want TXS_OK")
        if cookie in air_sn and sn != air_sn[cookie]:
            errors.append(f"completion of cookie {cookie:08x}: SN {sn}, on air {air_sn[cookie]}")
    for name, want in queued.items():
        if order[name] != [cookie for cookie, _ in want]:
            errors.append(f"{name} completions {[f'{c:08x}' for c in order[name]]}, "
                          f"model {[f'{c:08x}' for c, _ in want]}")
    print(f"check: {len(cpls)} completions written")

    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_tx_ring_burst")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
