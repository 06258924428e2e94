#!/usr/bin/env python3
"""Check the transmit counters of the cnt_tx test against the counter model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import counters as cm  # noqa: E402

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


def retry_counts(batches):
    """Station TX_RETRIES and CNT_RETRY of the batches by the retries rule of
    doc/interface.rst: retries is transmissions less one, and CNT_RETRY counts
    the attempts of failed PPDUs and of zero-length delimiters"""
    retries = 0
    attempts = 0
    for batch in batches:
        for index in range(len(batch["lengths"])):
            if index == batch.get("fetch_error"):
                # Every read fails: zero-length delimiters up to the long limit, never on air.
                # Open point: the specification does not say whether a PPDU of zero-length
                # delimiters alone, with no response, also charges its MPDU a waiting attempt
                # that CNT_RETRY leaves out; this counts one attempt per zero-length send.
                attempts += cm.LONG_RETRY_LIMIT
                continue
            # A lost response is recovered by the BlockAckReq, so no second transmission
            attempts += batch.get("lost", 0)
            if index in batch.get("bad", ()):
                # A bad FCS fails the MPDU once, and it is sent again
                attempts += 1
                retries += 1
    return retries, attempts


def with_retry_rule(model, batches):
    retries, attempts = retry_counts(batches)
    model.values[cm.station_key(1, "TX_RETRIES")] = retries
    model.values["CNT_RETRY"] = attempts
    return model


def main(out_dir):
    errors = []

    # After batch a only: eight delivered MPDUs in one TXOP
    want = cm.predict_tx(cm.Counters(), 1, batches(out_dir, "a")).values
    got = cm.read_dump(os.path.join(out_dir, "counters_a.txt"))
    errors += [f"after batch a: {e}" for e in cm.compare(got, want, set(got) - NOT_DRIVEN)]

    # After the lost block ack and the fetch error
    run = batches(out_dir, "abc")
    model = with_retry_rule(cm.predict_tx(cm.Counters(), 1, run), run)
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
