#!/usr/bin/env python3
"""Counter model self-test"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import counters as cm  # noqa: E402
from model import frames as fr  # noqa: E402

MAC = bytes.fromhex("020000000001")
PEER = bytes.fromhex("020000000002")
TID = 6

failures = []


def check(name, got, want):
    ok = got == want
    print(f"  {'ok ' if ok else 'BAD'} {name}: got {got}, want {want}")
    if not ok:
        failures.append(name)


def subframe(sn, body_len, bad_fcs=False, bad_delim=False):
    frame = bytearray(fr.mpdu(fr.qos_data_header(MAC, PEER, PEER, sn, TID), bytes(body_len)))
    if bad_fcs:
        frame[-1] ^= 0xFF
    sub = bytearray(fr.ampdu_subframe(bytes(frame)))
    if bad_delim:
        sub[2] ^= 0xFF
    return bytes(sub)


def test_user_priorities():
    print("TID to access category, as the standard maps user priorities")
    check("TIDs 0 to 7", [cm.tid_ac(t) for t in range(8)], [1, 0, 0, 1, 2, 2, 3, 3])


def test_psdu_walk():
    print("a PSDU with a bad FCS, a bad delimiter and a PHY error")
    parts = [subframe(0, 100), subframe(1, 100, bad_fcs=True), subframe(2, 100, bad_delim=True),
             subframe(3, 100), subframe(4, 100)]
    psdu = b"".join(parts)
    whole, cut, bad = cm.rx_psdu_mpdus(psdu, None, len(psdu), MAC, TID)
    check("MPDUs taken whole", len(whole), 4)
    check("bad FCS", sum(1 for m in whole if not m.fcs_ok), 1)
    check("bad delimiters", bad, 1)
    check("cut", cut, False)

    # Stop in the middle of the fourth subframe
    end = sum(len(p) for p in parts[:3]) + 60
    whole, cut, bad = cm.rx_psdu_mpdus(psdu, None, end, MAC, TID)
    check("MPDUs before the PHY error", len(whole), 2)
    check("cut MPDU", cut, True)
    check("the bad delimiter before the PHY error", bad, 1)


def test_transmit_batches():
    print("transmit batches with a fetch error, a lost block ack and a bad word")
    counters = cm.predict_tx(cm.Counters(), 3, [
        {"tid": 5, "lengths": [100, 200], "txops": 1},
        {"tid": 5, "lengths": [100, 200, 300], "fetch_error": 1},
        {"tid": 5, "lengths": [50, 60], "lost": 1, "bad": (1,)},
    ]).values
    check("delivered", counters[cm.station_key(3, "TX_MPDUS")], 6)
    check("octets", counters[cm.station_key(3, "TX_OCTETS")],
          100 + 200 + 100 + 300 + 50 + 60 + 6 * (cm.QOS_HEADER_LEN + cm.FCS_LEN))
    check("dropped", counters[cm.station_key(3, "TX_DROPS")], 1)
    check("retries", counters[cm.station_key(3, "TX_RETRIES")], 1)
    check("block acks missed", counters[cm.station_key(3, "BA_MISSED")], 1)
    check("DMA errors", counters["CNT_DMA_ERR"], cm.LONG_RETRY_LIMIT)
    check("TXOPs of AC_VI", counters[cm.ac_key("TXOP_WON", 2)], 1)


def test_compare():
    print("comparison with a dump")
    got = {"CNT_BAD_FCS": 2, "CNT_STA_RX_MPDUS(1)": 5, "CNT_STA_RX_MPDUS(2)": 1}
    want = {"CNT_BAD_FCS": 2, "CNT_STA_RX_MPDUS(1)": 5}
    check("a counter with no event must read zero", len(cm.compare(got, want)), 1)
    check("names limit the comparison", cm.compare(got, want, {"CNT_BAD_FCS"}), [])


if __name__ == "__main__":
    test_user_priorities()
    test_psdu_walk()
    test_transmit_batches()
    test_compare()
    if failures:
        print(f"FAIL test_counters: {len(failures)} checks failed")
        sys.exit(1)
    print("PASS test_counters")
