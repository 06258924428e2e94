#!/usr/bin/env python3
"""A non-HT group frame staged on a category ring before its group slot is rewritten"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import crypto  # noqa: E402
from model import cryptocheck as cc  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

RING_AC_BE = 1


def main(out_dir, name):
    report = cc.Report(name)
    words = cc.info_words(out_dir)
    stations = int(cc.info_value(words, "stations"))
    key_id = int(cc.info_value(words, "group_key_id"))
    rekey = int(cc.info_value(words, "rekey"))
    staged_read = int(cc.info_value(words, "staged_read"))
    late_starts = int(cc.info_value(words, "late_starts"))
    txops_won = int(cc.info_value(words, "txops_won"))
    writes = cc.key_writes(out_dir)
    slot = crypto.group_slot(stations, key_id)
    old, new = [w for w in writes if w.slot == slot][:2]
    queued = cc.ring_msdus(out_dir).get(RING_AC_BE, [])
    psdus = tf.tx_psdus(out_dir)
    report.note(f"group slot {slot}: first PN {old.tx_pn}, rewritten at cycle {rekey} with first "
                f"PN {new.tx_pn}; {len(queued)} frames queued")

    # The key write meets the first frame staged
    if not 0 < staged_read < rekey:
        report.error(f"first frame's buffer read at cycle {staged_read}, not before the key write "
                     f"at cycle {rekey}: the write meets no staged frame")
    report.note(f"first frame's buffer read at cycle {staged_read}, {rekey - staged_read} cycles "
                f"before the key write")

    # Nothing left the block while the medium was busy
    early = [p.index for p in psdus if p.request_cycle < rekey]
    if early:
        report.error(f"PSDUs {early} requested before the key write, medium busy")

    # A non-HT PPDU is started only for a whole frame, so every PSDU holds one good frame
    for p in psdus:
        if p.rate.fmt != at.FMT_NON_HT:
            report.error(f"PSDU {p.index} is not non-HT")
        if not cc.psdu_mpdus(p):
            report.error(f"PSDU {p.index} carries no frame with a good FCS: a PPDU was started "
                         f"for the frame staged under the replaced key")
    if len(psdus) != len(queued):
        report.error(f"{len(psdus)} PSDUs, model {len(queued)}, one per queued frame")

    # Every group frame on air opens under the new key
    sent = cc.sent_data(out_dir, report, writes, lambda hdr, kid: crypto.group_slot(stations, kid),
                        fr.BROADCAST)
    sent = sorted((s for s in sent if s.opened is not None), key=lambda s: s.psdu.index)
    for s in sent:
        if not s.opened.current:
            report.error(f"{s.where}: sent under the replaced group key (PN {s.opened.pn})")
        if s.opened.key_id != key_id:
            report.error(f"{s.where}: key ID {s.opened.key_id}, descriptor {key_id}")
        if s.hdr.retry:
            report.error(f"{s.where}: Retry set on the first transmission on air")

    # Each frame once, in ring order, with the new key's PNs from its first
    bodies = [s.opened.body for s in sent]
    if bodies != [b for _, b in queued]:
        report.error(f"{len(bodies)} group frames opened, {len(queued)} queued, not equal in order")
    pns = [s.opened.pn for s in sent]
    want = list(range(new.tx_pn, new.tx_pn + len(queued)))
    if pns != want:
        report.error(f"PNs in send order {pns}, model {want}")
    report.note(f"PNs in send order {pns}")

    # Completions in ring order, the replanned frame charged nothing
    cpls = cc.tx_completions(out_dir)
    cookies = [c["cookie"] for c in cpls]
    if cookies != [cookie for cookie, _ in queued]:
        report.error(f"completion cookies {[f'{c:08x}' for c in cookies]}, model ring order")
    for c in cpls:
        if (c["status"], c["retries"], c["ring"]) != (cc.TXS_GROUP_SENT, 0, RING_AC_BE):
            report.error(f"completion {c['cookie']:08x}: status {c['status']} retries "
                         f"{c['retries']} ring {c['ring']}, model {cc.TXS_GROUP_SENT} 0 "
                         f"{RING_AC_BE}")

    # The exchange that started nothing counted no TXOP and withdrew no start request
    if late_starts != 0:
        report.error(f"CNT_LATE_START {late_starts}, model 0")
    if txops_won != len(queued):
        report.error(f"CNT_TXOP_WON(AC_BE) {txops_won}, model {len(queued)}: one TXOP per "
                     f"frame sent, none for the attempt that was not started")
    report.note(f"{len(psdus)} PSDUs, CNT_TXOP_WON(AC_BE) {txops_won}")
    return report.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], "crypto_group_rekey_nonht"))
