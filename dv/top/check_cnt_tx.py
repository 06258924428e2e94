#!/usr/bin/env python3
"""Check the transmit counters of the cnt_tx test against the counter model"""

from collections import Counter
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402
from model import counters as cm  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402
from model import trafficcheck as tc  # noqa: E402

# What each batch of the test injects: a fetch error, a lost response, a bad word
BATCH_FAULTS = {
    "a": {"txops": 1},
    "b": {"fetch_error": 3},
    "c": {"lost": 1},
    "d": {"bad": (0,)},
}

# The scoreboard's drop counter, and TXOPs once a BlockAckReq may follow, are
# not fixed by the stimulus. The test sets up no receive buffers, so the block
# acks that arrive must leave CNT_NO_BUFFER at zero.
NOT_DRIVEN = {"CNT_DROP"}
UNCHECKED = NOT_DRIVEN | {cm.ac_key("TXOP_WON", ac) for ac in range(4)}

# The retries of the MPDU whose buffer reads fail go out as zero-length
# delimiters, alone or beside other MPDUs, so the responses they miss are not
# fixed by the stimulus either
UNCHECKED_B = UNCHECKED | {cm.ac_key("RESP_TIMEOUT", ac) for ac in range(4)} | \
    {cm.station_key(1, "BA_MISSED")}


def batches(out_dir, names):
    out = []
    with open(os.path.join(out_dir, "tx_batches.txt")) as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == "BATCH" and parts[1] in names:
                batch = {"tid": int(parts[3]), "lengths": [int(p) for p in parts[4:]]}
                batch.update(BATCH_FAULTS[parts[1]])
                out.append(batch)
    return out


def subframe_octets(length):
    """Delimiter, QoS data MPDU and padding of one MSDU of the test."""
    return 4 + (cm.QOS_HEADER_LEN + length + cm.FCS_LEN + 3) // 4 * 4


def air_retries(out_dir, run, until):
    """Station TX_RETRIES and CNT_RETRY from what went on air before cycle until.

    A completion's retries is its MPDU's transmissions less one, and only an
    MPDU on air with its bits is a transmission. CNT_RETRY counts every MPDU on
    air in a PSDU with no response or with a bad FCS, and every run of
    zero-length delimiters that stands in for the MPDU whose reads fail."""
    ends = [int(f[0]) for kind, f in tf.phy_events(out_dir) if kind == "TXEND"]
    answered = []
    for kind, _ in tf.phy_events(out_dir):
        if kind == "TXEND":
            answered.append(False)
        elif kind == "RESPONSE" and answered:
            answered[-1] = True
    stand_in = {subframe_octets(b["lengths"][b["fetch_error"]])
                for b in run if "fetch_error" in b}
    report = ta.Report("cnt_tx")
    sends = Counter()
    attempts = 0
    stand_ins = 0
    for psdu in tf.tx_psdus(out_dir):
        if psdu.request_cycle >= until or psdu.rate.fmt == at.FMT_NON_HT:
            continue
        items, _ = tc.walk_vht(psdu, report)
        failed = psdu.index >= len(answered) or not answered[psdu.index]
        for item in items:
            if item[0] == "late":
                if 4 * item[2] in stand_in:
                    stand_ins += 1
                else:
                    report.error(f"PSDU {psdu.index}: {4 * item[2]} octets of zero-length "
                                 "delimiters stand for no MPDU whose reads fail")
                continue
            hdr = fr.parse_header(item[2])
            if hdr.fc0 != fr.FC_QOS_DATA:
                continue
            sends[hdr.sn] += 1
            if (failed or not fr.fcs_ok(item[2])) and ends[psdu.index] < until:
                attempts += 1
    retries = 0
    sn = 0
    for batch in run:
        for _ in batch["lengths"]:
            retries += min(max(sends[sn] - 1, 0), 15)
            sn += 1
    print(f"check: before cycle {until}, {sum(sends.values())} MPDUs on air, {attempts} of them "
          f"failed, {stand_ins} zero-length stand-ins")
    return retries, attempts + stand_ins, report.errors


def main(out_dir):
    errors = []

    # After batch a only: eight delivered MPDUs in one TXOP
    want = cm.predict_tx(cm.Counters(), 1, batches(out_dir, "a")).values
    got = cm.read_dump(os.path.join(out_dir, "counters_a.txt"))
    errors += [f"after batch a: {e}" for e in cm.compare(got, want, set(got) - NOT_DRIVEN)]

    # After the lost block ack and the fetch error. Every MPDU of these batches is
    # completed by the last completion write, so every attempt charged to them
    # comes before it, and the air is read up to that cycle.
    run = batches(out_dir, "abc")
    model = cm.predict_tx(cm.Counters(), 1, run)
    writes = ta.completion_writes(out_dir)
    done = sum(len(b["lengths"]) for b in run)
    missing = [slot for slot in range(done) if slot not in writes]
    if missing:
        errors.append(f"after batch b: no completion written to slots {missing}")
    until = max(max(writes.get(slot, [0])) for slot in range(done))
    retries, attempts, air_errors = air_retries(out_dir, run, until)
    errors += [f"after batch b: {e}" for e in air_errors]
    model.values[cm.station_key(1, "TX_RETRIES")] = retries
    model.values["CNT_RETRY"] = attempts
    want = model.values
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    names = set(got) - UNCHECKED_B
    errors += [f"after batch b: {e}" for e in cm.compare(got, want, names)]

    # After the ECC error: the uncorrectable word and the MPDUs, whose retry
    # goes alone and whose timeouts the stimulus does not fix
    model = cm.predict_tx(cm.Counters(), 1, batches(out_dir, "abcd"))
    model.add("CNT_ECC_UNCORR")
    ecc_names = {"CNT_ECC_UNCORR", "CNT_DMA_ERR", cm.station_key(1, "TX_MPDUS"),
                 cm.station_key(1, "TX_DROPS")}
    got_d = cm.read_dump(os.path.join(out_dir, "counters_d.txt"))
    errors += [f"after batch d: {e}" for e in cm.compare(got_d, model.values, ecc_names)]
    for key in sorted(want):
        print(f"check: {key} model {want[key]} read {got.get(key)}")
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_cnt_tx ({len(names)} counters compared)")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
