#!/usr/bin/env python3
"""Check the rx_session_churn test against the reorder model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import baseq as bq  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

RESPONSE_BOUND = 640


class Epoch:
    """One setup of a receive session, from its table write to the next."""

    def __init__(self, number, tid, ssn):
        self.number = number
        self.tid = tid
        self.recipient = bq.Recipient(ssn=ssn)
        self.released = []
        self.ended = False

    def collect(self):
        self.released += [r.sn for r in self.recipient.take_released() if r.status == bq.RXS_OK]


def main(out_dir):
    errors = []
    info = open(f"{out_dir}/tb_info.txt").read().split()
    mac = tf.addr_hex(info[info.index("mac") + 1])
    peer = tf.addr_hex(info[info.index("peer") + 1])
    events = tf.phy_events(out_dir)
    rxends = [int(f[0]) for kind, f in events if kind == "RXEND"]
    latencies = {int(f[0]): int(f[2]) for kind, f in events if kind == "TXREQ" and f[1] == "1"}
    sent = tf.tx_psdus(out_dir)

    # Replay the peer's A-MPDUs and the session table writes through the model
    sessions = {}
    epochs = []
    stored = {}
    plain = set()
    ppdus = 0
    with open(f"{out_dir}/churn.txt") as f:
        lines = [line.split() for line in f if line.strip()]
    for words in lines:
        if words[0] == "SETUP":
            tid, ssn, valid = (int(w) for w in words[1:4])
            if tid in sessions:
                old = sessions.pop(tid)
                old.recipient.teardown()
                old.collect()
                old.ended = True
            if valid:
                sessions[tid] = Epoch(len(epochs), tid, ssn)
                epochs.append(sessions[tid])
            continue
        tid, sn0, count, lost = (int(w) for w in words[1:5])
        epoch = sessions.get(tid)
        for i in range(count):
            sn = (sn0 + i) % bq.SN_MOD
            if i == lost:
                continue
            if epoch is None:
                plain.add((tid, sn))
            elif epoch.recipient.commit(sn) == bq.STORE:
                epoch.recipient.drain_result(sn)
                stored[(tid, sn)] = epoch
        if epoch is not None:
            epoch.collect()
        if ppdus >= len(rxends):
            errors.append(f"no receive end for PPDU {ppdus}")
            ppdus += 1
            continue
        rxend = rxends[ppdus]
        ppdus += 1

        # The block ack after a session A-MPDU, none otherwise
        responses = [p for p in sent if rxend < p.preamble_cycle <= rxend + at.SIFS_CYC + 64]
        if epoch is None:
            if responses:
                errors.append(f"response after the A-MPDU outside a session at {rxend}")
            continue
        if not responses:
            errors.append(f"no block ack after the reception ending at {rxend}")
            continue
        ssn, bitmap = epoch.recipient.bitmap()
        want = fr.block_ack(peer, mac, tid, ssn, bitmap, duration=0)
        if responses[0].data != want:
            errors.append(f"block ack after {rxend} is {responses[0].data.hex()}, model {want.hex()}")
        latency = latencies.get(responses[0].request_cycle)
        if latency is None or latency > RESPONSE_BOUND:
            errors.append(f"block ack TXSTART latency {latency}, bound {RESPONSE_BOUND}")
    for epoch in sessions.values():
        epoch.collect()

    # Every stored or plain MPDU completes once, in order within its setup
    _, ring = tf.region(out_dir, "rx_cpl.txt")
    got = [e for e in tf.entries(ring) if tf.field(e, 39, 39)]
    seen = set()
    delivered = {epoch.number: [] for epoch in epochs}
    flushed = 0
    for e in got:
        tid, sn, status, in_session = (tf.field(e, 51, 48), tf.field(e, 63, 52),
                                       tf.field(e, 35, 32), tf.field(e, 36, 36))
        key = (tid, sn)
        if key in seen:
            errors.append(f"TID {tid} SN {sn} completed twice")
            continue
        seen.add(key)
        if key in plain:
            if status != bq.RXS_OK or in_session:
                errors.append(f"TID {tid} SN {sn} outside a session: status {status}, "
                              f"in session {in_session}")
            continue
        epoch = stored.get(key)
        if epoch is None:
            errors.append(f"TID {tid} SN {sn} status {status} was not stored by the model")
            continue
        if not in_session:
            errors.append(f"TID {tid} SN {sn} completed outside its session")
        if status == bq.RXS_OK:
            delivered[epoch.number].append(sn)
        elif status == bq.RXS_FLUSHED and epoch.ended:
            flushed += 1
        else:
            errors.append(f"TID {tid} SN {sn} status {status} in setup {epoch.number}")
    for key in sorted(set(stored) | plain):
        if key not in seen:
            errors.append(f"TID {key[0]} SN {key[1]} never completed")
    for epoch in epochs:
        order = [sn for sn in epoch.released if sn in delivered[epoch.number]]
        if delivered[epoch.number] != order:
            errors.append(f"setup {epoch.number} (TID {epoch.tid}) delivered "
                          f"{delivered[epoch.number]}, model order {order}")

    print(f"check: {ppdus} PPDUs, {len(epochs)} setups, {len(got)} completions, "
          f"{sum(len(d) for d in delivered.values())} delivered in sessions, "
          f"{flushed} reported flushed, {len(plain)} outside sessions")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_rx_session_churn")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
