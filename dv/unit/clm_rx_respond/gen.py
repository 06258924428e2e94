#!/usr/bin/env python3
"""Write stimuli for the receive-to-response path and the responses it must give."""

import json
import os
import random
import sys

HERE = os.path.dirname(__file__)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "clm_rx_deagg"))

import airtime as at  # noqa: E402
import frames as fr  # noqa: E402
from gen import OWN, STATIONS, qos_mpdu, data_mpdu, corrupt  # noqa: E402

SESSION = 0
SESSION_STATION = 1
SESSION_SSN = 1000
BASIC = 0x15
CTRL_ACK, CTRL_CTS, CTRL_BA = 0, 1, 2
LENGTH = {CTRL_ACK: at.ACK_LEN, CTRL_CTS: at.CTS_LEN, CTRL_BA: at.CBACK_LEN}


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = random.Random(11)
    lines = []
    expected = []

    def emit(*words):
        lines.append(" ".join(str(w) for w in words))

    def respond(kind, rate, duration, ssn=0, bitmap=0):
        index = at.response_rate(rate, BASIC)
        entry = {"kind": kind, "rate": index,
                 "duration": at.response_duration(duration, at.ctrl_cycles(index, LENGTH[kind])),
                 "ra": fr.mac_int(STATIONS[SESSION_STATION])}
        if kind == CTRL_BA:
            entry.update(ssn=ssn, bitmap=bitmap)
        expected.append(entry)

    def ppdu(rate, psdu):
        emit("PPDU", rate.fmt, rate.mcs, len(psdu))
        for beat in fr.pack_beats(psdu)[0]:
            emit("BEAT", f"{beat:016x}")
        emit("END")

    emit("CFG", f"{fr.mac_int(OWN):012x}", BASIC)
    emit("STA", SESSION_STATION, f"{fr.mac_int(STATIONS[SESSION_STATION]):012x}")
    emit("SESS", SESSION, SESSION_STATION, 0, SESSION_SSN)

    # A-MPDUs whose last MPDU ends right at the end of the PSDU
    sn = SESSION_SSN
    received = 0
    for n in range(10):
        rate = at.Rate(fmt=at.FMT_VHT, mcs=n % 10)
        mpdus = []
        for i in range(rng.randint(1, 4)):
            size = rng.randint(0, 400) if i else rng.randint(0, 60)
            m = qos_mpdu(SESSION_STATION, sn, size=size, duration=100 + n)
            if rng.random() < 0.2 and i:
                m = corrupt(m, rng.randrange(len(m)))
            else:
                received |= 1 << (sn - SESSION_SSN)
            mpdus.append(m)
            sn += 1
        # Put a short last MPDU with no EOF padding behind the others
        last = qos_mpdu(SESSION_STATION, sn, size=0, duration=100 + n)
        received |= 1 << (sn - SESSION_SSN)
        sn += 1
        ppdu(rate, fr.ampdu(mpdus + [last]))
        respond(CTRL_BA, rate, 100 + n, SESSION_SSN, received)

    # Single MPDU outside the session and an RTS
    rate = at.Rate(fmt=at.FMT_NON_HT, mcs=6)
    ppdu(rate, data_mpdu(SESSION_STATION, 7, duration=60))
    respond(CTRL_ACK, rate, 60)
    rate = at.Rate(fmt=at.FMT_NON_HT, mcs=3)
    ppdu(rate, fr.rts(OWN, STATIONS[SESSION_STATION], 400))
    respond(CTRL_CTS, rate, 400)

    emit("DONE")
    with open(os.path.join(out, "stimulus.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    with open(os.path.join(out, "expected.json"), "w") as f:
        json.dump(expected, f, indent=1)
    print(f"gen: {len(expected)} responses expected")


if __name__ == "__main__":
    main()
