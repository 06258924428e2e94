#!/usr/bin/env python3
"""Check protected frames behind chains too long for any PPDU on a category
ring: each sent frame is protected under its own kind's key and key ID and
opens with the reference implementation, the sent frames keep ring order and
take their keys' PNs in turn, and every frame completes in ring order, the
dropped ones with TXS_TOO_LONG"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ring_model as rm  # noqa: E402
import tx_air as ta  # noqa: E402
from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402


def main(out_dir, name="ring_drop_key_mix"):
    report = ta.Report(name)
    try:
        run = rm.Run(out_dir, report)
        stations = int(ta.info_value(run.words, "stations"))
        station = int(ta.info_value(run.words, "station"))
        tx_key_id = int(ta.info_value(run.words, "tx_key_id"))
        group_key_id = int(ta.info_value(run.words, "group_key_id"))
        mgmt = int(ta.info_value(run.words, "mgmt_frame"))
        writes = cc.key_writes(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    print(f"{name}: {len(run.frames)} frames, {len(run.psdus)} PSDUs, {len(run.cpls)} completions")

    def slot_of(hdr, key_id):
        if fr.is_group(hdr.ra):
            return crypto.group_slot(stations, key_id)
        return crypto.pairwise_slot(station, key_id)

    # Only data frames go on air, one whole MPDU per PSDU
    for psdu in tf.tx_psdus(out_dir):
        mpdus = cc.psdu_mpdus(psdu)
        if len(mpdus) != 1:
            report.error(f"PSDU {psdu.index} carries {len(mpdus)} good MPDUs, want one")
        for offset, mpdu in mpdus:
            hdr = fr.parse_header(mpdu)
            if hdr.ftype != 2:
                report.error(f"PSDU {psdu.index}: frame type {hdr.ftype}, only data frames "
                             f"may go on air (frame {mgmt} is the management drop)")

    # Open every data MPDU under the slot its RA and key ID name
    sent = cc.sent_data(out_dir, report, writes, slot_of)
    by_body = {f.body: f for f in run.frames}
    sends = {}
    for s in sorted(sent, key=lambda s: (s.psdu.index, s.offset)):
        if s.opened is None:
            # Name the key that does open it, if any
            for slot in sorted({w.slot for w in writes}):
                other = crypto.open_mpdu(writes, slot, s.mpdu, s.hdr.header_len,
                                         s.psdu.request_cycle)
                if other is not None:
                    f = by_body.get(other.body)
                    report.error(f"{s.where}: RA {s.hdr.ra.hex()} opens under slot {slot}, "
                                 f"frame {f.index if f else None}")
            continue
        f = by_body.get(s.opened.body)
        if f is None:
            report.error(f"{s.where}: plaintext of {len(s.opened.body)} octets matches no frame")
            continue
        sends.setdefault(f.index, []).append(s)

    # Each frame of its own kind's key, once, in ring order
    dropped = [f for f in run.frames if f.fault == rm.FAULT_LONG]
    good = [f for f in run.frames if f.fault != rm.FAULT_LONG]
    order = [by_body[s.opened.body].index for s in sorted(
        (s for s in sent if s.opened is not None and s.opened.body in by_body),
        key=lambda s: s.psdu.index)]
    if order != [f.index for f in good]:
        report.error(f"frames on air {order}, model {[f.index for f in good]}")
    for f in dropped:
        if f.index in sends:
            report.error(f"frame {f.index}, too long for any PPDU, went on air")
    for f in good:
        ss = sends.get(f.index, [])
        kind = "group" if f.group else "unicast"
        want_id = group_key_id if f.group else tx_key_id
        want_slot = (crypto.group_slot(stations, group_key_id) if f.group
                     else crypto.pairwise_slot(station, tx_key_id))
        if len(ss) != 1:
            report.error(f"{kind} frame {f.index}: on air {len(ss)} times, model once")
            continue
        s = ss[0]
        ra = fr.BROADCAST if f.group else run.peer
        if s.hdr.ra != ra:
            report.error(f"{s.where} ({kind} frame {f.index}): RA {s.hdr.ra.hex()}, "
                         f"model {ra.hex()}")
        if s.opened.key_id != want_id:
            report.error(f"{s.where} ({kind} frame {f.index}): key ID {s.opened.key_id}, "
                         f"model {want_id}")
        if s.opened.write.slot != want_slot or not s.opened.current:
            report.error(f"{s.where} ({kind} frame {f.index}): opened with slot "
                         f"{s.opened.write.slot}, model the current key of slot {want_slot}")
        if s.hdr.retry or s.hdr.tid != f.tid:
            report.error(f"{s.where} ({kind} frame {f.index}): Retry {int(s.hdr.retry)} TID "
                         f"{s.hdr.tid}, model 0 and {f.tid}")
        report.note(f"{kind} frame {f.index}: PSDU {s.psdu.index}, key ID {s.opened.key_id}, "
                    f"slot {s.opened.write.slot}, PN {s.opened.pn}")

    # A dropped frame is never built, so it takes no PN
    for w in writes:
        firsts = sorted((ss[0] for ss in sends.values() if ss[0].opened.write is w),
                        key=lambda s: by_body[s.opened.body].index)
        pns = [s.opened.pn for s in firsts]
        want = list(range(w.tx_pn, w.tx_pn + len(firsts)))
        if pns != want:
            report.error(f"slot {w.slot}: PNs {pns} in ring order, model {want}")

    # Completions in ring order, the drops with TXS_TOO_LONG
    want = []
    for f in run.frames:
        if f.fault == rm.FAULT_LONG:
            want.append((f.cookie, "TOO_LONG", 0, f.ring, f.descs))
        else:
            want.append((f.cookie, "GROUP_SENT" if f.group else "OK", 0, f.ring, f.descs))
    got = [(c["cookie"], rm.STATUS_NAMES.get(c["status"], c["status"]), c["retries"], c["ring"],
            c["msdus"]) for c in run.cpls]
    for k in range(max(len(got), len(want))):
        g = got[k] if k < len(got) else None
        w = want[k] if k < len(want) else None
        if g != w:
            report.error(f"completion {k} (cookie, status, retries, ring, msdus) {g}, model {w}")

    # The SN of a sent frame's completion is the one on air
    for c in run.cpls:
        f = next((f for f in good if f.cookie == c["cookie"]), None)
        if f is not None and len(sends.get(f.index, [])) == 1:
            if c["sn"] != sends[f.index][0].hdr.sn:
                report.error(f"frame {f.index}: completion SN {c['sn']}, on air "
                             f"{sends[f.index][0].hdr.sn}")

    rm.check_txops(run, packing=False)
    rm.check_no_overwrite(run)
    rm.check_hw_index(run)
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
