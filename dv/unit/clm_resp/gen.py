#!/usr/bin/env python3
"""Write response generator stimuli and expected results."""

import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

import airtime as at  # noqa: E402
import frames as fr  # noqa: E402

OWN = "02:00:00:00:00:01"
PEER = "02:00:00:00:00:22"
CTRL_ACK, CTRL_CTS, CTRL_BA = 0, 1, 2
LENGTH = {CTRL_ACK: at.ACK_LEN, CTRL_CTS: at.CTS_LEN, CTRL_BA: at.CBACK_LEN}
SIFS_US = 16
SLOT_US = 9


class Writer:
    def __init__(self):
        self.lines = []
        self.ctrl = []
        self.nav = []
        self.basic = 0xFF

    def emit(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def basic_rates(self, bits):
        self.basic = bits
        self.emit("BASIC", bits)

    def rx(self, rate, duration, ack=0, ba=0, rts=0, bar=0, error=0, session=7, tid=3,
           expect=None, ssn=0, bitmap=0, wait=700):
        """One receive end, with the response it should get."""
        sess_hit = int(ba or bar)
        self.emit("RX", rate.fmt, rate.mcs, ack, ba, rts, bar, error, duration,
                  f"{fr.mac_int(PEER):012x}", sess_hit, session, tid)
        self.emit("IDLE", wait)
        if expect is None:
            return
        index = at.response_rate(rate, self.basic)
        dur = at.response_duration(duration, at.ctrl_cycles(index, LENGTH[expect]))
        entry = {"kind": expect, "rate": index, "duration": dur, "ra": fr.mac_int(PEER),
                 "ta": fr.mac_int(OWN), "length": LENGTH[expect]}
        if expect == CTRL_BA:
            entry.update(tid=tid, ssn=ssn, bitmap=bitmap)
        self.ctrl.append(entry)


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    w = Writer()
    w.emit("CFG", f"{fr.mac_int(OWN):012x}")
    w.emit("SCORE", 100, 0)

    # ACK at every non-HT rate, all rates basic and then a few
    for basic in (0xFF, 0x15, 0x50):
        w.basic_rates(basic)
        for index in range(8):
            w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=index), 200, ack=1, expect=CTRL_ACK)

    # Block ack at every VHT-MCS
    for basic in (0xFF, 0x15):
        w.basic_rates(basic)
        for mcs in range(10):
            w.rx(at.Rate(fmt=at.FMT_VHT, mcs=mcs), 300, ba=1, expect=CTRL_BA, ssn=100, bitmap=0)

    # Bitmap answered in the cycle after its read, while the air-time request waits
    w.emit("SCORE", 200, 5)
    w.emit("ATHOLD", 30, 1)
    w.rx(at.Rate(fmt=at.FMT_VHT, mcs=4), 300, ba=1, expect=CTRL_BA, ssn=200, bitmap=5)
    w.emit("ATHOLD", 0, 3)
    w.emit("SCORE", 100, 0)

    # No basic rate set answers at 6 Mb/s
    w.basic_rates(0)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=7), 100, ack=1, expect=CTRL_ACK)
    w.basic_rates(0x15)

    # Duration never negative
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=4), 10, ack=1, expect=CTRL_ACK)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=4), 0, ack=1, expect=CTRL_ACK)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=4), 32767, ack=1, expect=CTRL_ACK)

    # CTS with the NAV idle
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=2), 500, rts=1, expect=CTRL_CTS)

    # No CTS while the NAV is set, then CF-End clears it
    w.emit("NAV", 3000, 0, 0)
    w.nav.append({"set": 3000, "cleared_by": "cf_end"})
    w.emit("IDLE", 100)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=2), 500, rts=1)
    w.emit("NAV", 0, 0, 1)
    w.emit("IDLE", 100)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=2), 500, rts=1, expect=CTRL_CTS)

    # CTS while CCA is busy and the NAV is idle, because the NAV alone decides
    w.emit("CCA", 1)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=2), 500, rts=1, expect=CTRL_CTS)
    w.emit("CCA", 0)

    # NAV counts down on its own
    w.emit("NAV", 50, 0, 0)
    w.nav.append({"set": 50, "expect_us": 50})
    w.emit("IDLE", 60 * 320)

    # A shorter Duration leaves the NAV alone
    w.emit("NAV", 80, 0, 0)
    w.emit("IDLE", 320 * 10)
    w.emit("NAV", 20, 0, 0)
    w.nav.append({"set": 80, "expect_us": 80})
    w.emit("IDLE", 80 * 320)

    # RTS rule: the NAV set by an RTS is reset without a receive start
    for index in (0, 4, 7):
        w.emit("NAV", 2000, 1, 0)
        w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=index), 2000)
        cts_us = at.ceil_us(at.cts_cycles(at.response_rate(at.Rate(fmt=at.FMT_NON_HT, mcs=index),
                                                            0x15)))
        w.nav.append({"set": 2000, "expect_us": 2 * SIFS_US + cts_us + 2 * SLOT_US,
                      "rts_rule": index})
        w.emit("IDLE", 200 * 320)

    # RTS rule does not fire when a receive starts in time
    w.emit("NAV", 300, 1, 0)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=0), 300)
    w.emit("RXSTART")
    w.nav.append({"set": 300, "expect_us": 300})
    w.emit("IDLE", 320 * 320)

    # BlockAckReq answered with a block ack
    w.emit("SCORE", 200, 0x0F)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=4), 400, bar=1, expect=CTRL_BA, ssn=200, bitmap=0x0F)

    # The last MPDU's scoreboard update lands just ahead of receive end
    for gap in (1, 2, 3):
        w.emit("SCORE", 300, 0x7F)
        w.emit("LATE", 7, gap)
        w.rx(at.Rate(fmt=at.FMT_VHT, mcs=1), 300, ba=1, expect=CTRL_BA, ssn=300, bitmap=0xFF)

    # A reception ending in error is answered for its good MPDUs, and one
    # without any is not answered
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=4), 400, ack=1, error=1, expect=CTRL_ACK)
    w.rx(at.Rate(fmt=at.FMT_VHT, mcs=3), 400, ba=1, error=1, expect=CTRL_BA, ssn=300,
         bitmap=0xFF)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=4), 400, error=1)

    # Framer busy for a while
    w.emit("STALL", 200)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=4), 400, ack=1, expect=CTRL_ACK)

    # Reset with the NAV set and a response pending, then a receive end right after
    w.emit("NAV", 500, 0, 0)
    w.nav.append({"set": 500, "cleared_by": "reset"})
    w.emit("IDLE", 320 * 5)
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=4), 400, ack=1, wait=2)
    w.emit("RESET")
    w.rx(at.Rate(fmt=at.FMT_NON_HT, mcs=4), 400, ack=1, expect=CTRL_ACK)

    w.emit("DONE")
    with open(os.path.join(out, "stimulus.txt"), "w") as f:
        f.write("\n".join(w.lines) + "\n")
    with open(os.path.join(out, "expected.json"), "w") as f:
        events = [sum(1 for c in w.ctrl if c["kind"] == k) for k in (CTRL_ACK, CTRL_CTS, CTRL_BA)]
        json.dump({"ctrl": w.ctrl, "nav": w.nav, "events": events + [1]}, f, indent=1)
    print(f"gen: {len(w.ctrl)} responses, {len(w.nav)} NAV periods")


if __name__ == "__main__":
    main()
