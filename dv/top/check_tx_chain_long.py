#!/usr/bin/env python3
"""Check chains of more than eight descriptors on a session ring and a category
ring: the first eight of a chain complete with TXS_TOO_LONG and the rest with
TXS_FETCH_ERROR in pieces of at most eight, in ring order, none of them goes
on air, the single MSDUs around them are sent and acknowledged, and each
consumer index ends at its producer index"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

MPDU_DESC_MAX = 8
TXS_OK = 0
TXS_FETCH_ERROR = 3
TXS_TOO_LONG = 6
SESSION_RING = 4
CATEGORY_RING = 1


def read_descs(out_dir):
    """Descriptors per ring in slot order: (slot, first, last, cookie, body)."""
    rings = {}
    with open(os.path.join(out_dir, "chain_descs.txt")) as f:
        for line in f:
            p = line.split()
            if len(p) < 7 or p[0] != "DESC":
                continue
            rings.setdefault(int(p[1]), []).append(
                (int(p[2]), p[3] == "1", p[4] == "1", int(p[6], 16), bytes.fromhex(p[7])))
    return rings


def expected(descs):
    """Completions of one ring by the descriptor limit: (cookie, status, msdus, body or None)."""
    msdus = []
    for d in descs:
        if d[1] or not msdus:
            msdus.append([])
        msdus[-1].append(d)
    want = []
    for parts in msdus:
        if len(parts) <= MPDU_DESC_MAX:
            want.append((parts[0][3], TXS_OK, len(parts), b"".join(p[4] for p in parts)))
            continue
        # The first eight are too long, and every eight after them lost their first
        for k in range(0, len(parts), MPDU_DESC_MAX):
            piece = parts[k:k + MPDU_DESC_MAX]
            if k == 0:
                want.append((piece[0][3], TXS_TOO_LONG, len(piece), None))
            else:
                want.append((0, TXS_FETCH_ERROR, len(piece), None))
    return want


def main(out_dir):
    errors = []
    try:
        rings = read_descs(out_dir)
        words = open(os.path.join(out_dir, "tb_info.txt")).read().split()
        _, dump = tf.region(out_dir, "tx_cpl.txt")
        psdus = tf.tx_psdus(out_dir)
    except (OSError, ValueError, IndexError) as exc:
        print(f"check: ERROR cannot read the run: {exc}")
        print("FAIL check_tx_chain_long")
        return 1
    info = {}
    for i, w in enumerate(words):
        if w == "consumer":
            info[int(words[i + 1])] = int(words[i + 2])
    cpls = [e for e in tf.entries(dump) if tf.field(e, 63, 63)]
    print(f"check: {len(cpls)} completions, {len(psdus)} PSDUs")

    # Take every data MPDU on air with its SN and body
    on_air = []
    for psdu in psdus:
        if psdu.rate.fmt == at.FMT_VHT:
            mpdus = [m.data for m in fr.parse_psdu(psdu.data).mpdus if m.fcs_ok]
        else:
            mpdus = [psdu.data] if fr.fcs_ok(psdu.data) else []
        for data in mpdus:
            hdr = fr.parse_header(data)
            if hdr.ftype == 2:
                on_air.append((hdr.sn, bytes(data[hdr.header_len:-fr.FCS_LEN])))

    for ring in (SESSION_RING, CATEGORY_RING):
        want = expected(rings.get(ring, []))
        got = [c for c in cpls if tf.field(c, 60, 52) == ring]
        # A session completes in SN order, which is ring order, and a category ring as written
        if ring == SESSION_RING:
            got.sort(key=lambda c: tf.field(c, 43, 32))
        for k in range(max(len(got), len(want))):
            g = got[k] if k < len(got) else None
            w = want[k] if k < len(want) else None
            gv = None if g is None else (tf.field(g, 31, 0), tf.field(g, 47, 44),
                                         tf.field(g, 79, 64))
            wv = None if w is None else w[:3]
            if gv != wv:
                errors.append(f"ring {ring} completion {k} (cookie, status, msdus) {gv}, "
                              f"model {wv}")
                continue
            sn = tf.field(g, 43, 32)
            print(f"check: ring {ring} completion {k}: cookie {gv[0]:08x} status {gv[1]} "
                  f"msdus {gv[2]} SN {sn}")
            if ring == SESSION_RING and sn != k:
                errors.append(f"ring {ring} completion {k}: SN {sn}, model {k}")
            if ring == CATEGORY_RING and w[1] == TXS_FETCH_ERROR and sn != 0:
                errors.append(f"ring {ring} completion {k}: SN {sn} of a fetch error, model 0")
            # Only a sent MSDU goes on air, once with its own SN and body
            if w[3] is not None:
                sends = [s for s, body in on_air if body == w[3]]
                if not sends or any(s != sn for s in sends):
                    errors.append(f"ring {ring} completion {k}: on air with SNs {sends}, "
                                  f"model SN {sn}")
        slots = len(rings.get(ring, []))
        if info.get(ring) != slots:
            errors.append(f"ring {ring} consumer index {info.get(ring)}, producer {slots}")

    # No descriptor of a long chain reaches the air
    bodies = {body for _, body in on_air}
    for ring, descs in rings.items():
        for d in descs:
            if not (d[1] and d[2]) and any(d[4] in b for b in bodies):
                errors.append(f"ring {ring} slot {d[0]} of a long chain went on air")

    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_tx_chain_long")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
