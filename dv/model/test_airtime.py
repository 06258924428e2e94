#!/usr/bin/env python3
"""Air-time model self-test"""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import airtime as at  # noqa: E402

failures = []


def check(name, got, want):
    ok = got == want
    print(f"  {'ok ' if ok else 'BAD'} {name}: got {got}, want {want}")
    if not ok:
        failures.append(name)


def check_close(name, got, want, tol):
    ok = abs(got - want) <= tol
    print(f"  {'ok ' if ok else 'BAD'} {name}: got {got:.2f}, want {want}")
    if not ok:
        failures.append(name)


# Slide 17 of the reference slides: RTS, CTS, ACK, BBACK and CBACK in us
SLIDE17 = {
    6: (52, 44, 44, 228, 68),
    9: (44, 36, 36, 160, 52),
    12: (36, 32, 32, 124, 44),
    18: (32, 28, 28, 92, 36),
    24: (28, 28, 28, 72, 32),
    36: (28, 24, 24, 56, 28),
    48: (24, 24, 24, 48, 28),
    54: (24, 24, 24, 44, 28),
}

# Worked examples 1 to 4: rate, PSDU, data time in us, S_max in Mb/s at 7.5
EXAMPLES = [
    ("example 1", at.vht(9, 3, at.BW_80, sgi=True, ldpc=True), 5, 10, 76200, 523.6, 896.73),
    ("example 2", at.vht(9, 3, at.BW_80, sgi=False, ldpc=True), 5, 10, 76200, 576.0, 831.60),
    ("example 3", at.vht(7, 2, at.BW_40, sgi=True, ldpc=True), 1, 10, 15400, 458.0, 198.84),
    ("example 4", at.vht(3, 2, at.BW_40, sgi=True, ldpc=True), 1, 10, 15400, 1073.6, 98.11),
]


def test_slide17():
    print("slide 17 control frame times")
    for mbps, want in SLIDE17.items():
        idx = at.NONHT_MBPS.index(mbps)
        got = tuple(c // at.CYC_PER_US for c in (
            at.rts_cycles(idx), at.cts_cycles(idx), at.ack_cycles(idx),
            at.bback_cycles(idx), at.cback_cycles(idx)))
        exact = all(c % at.CYC_PER_US == 0 for c in (at.rts_cycles(idx), at.cback_cycles(idx)))
        check(f"{mbps} Mb/s RTS CTS ACK BBACK CBACK", got, want)
        check(f"{mbps} Mb/s whole microseconds", exact, True)


def test_examples():
    print("worked examples")
    for name, rate, msdus, mpdus, psdu, t_us, smax in EXAMPLES:
        mpdu = 30 + msdus * (14 + 1500 + 2) + 4 if msdus > 1 else 30 + 1500 + 4
        check(f"{name} PSDU", mpdus * at.ampdu_subframe_len(mpdu), psdu)
        cycles = at.ppdu_cycles(rate, psdu)
        check(f"{name} data time cycles", cycles, round(t_us * at.CYC_PER_US))
        resp = at.response_rate(rate, 0xFF)
        back = at.cback_cycles(resp)
        got = at.s_max_mbps(1500, msdus, mpdus, cycles, back, mean_backoff_slots=7.5)
        check_close(f"{name} S_max", got, smax, 0.005)
    rate = EXAMPLES[0][1]
    check("example 1 with unpadded last subframe, N_SYM", at.nsym(rate, 76160), at.nsym(rate, 76200))
    check("example 1 N_SYM", at.nsym(rate, 76200), 131)
    check("example 3 N_SYM", at.nsym(EXAMPLES[2][1], 15400), 115)
    check("example 1 preamble us", at.preamble_cycles(rate) // at.CYC_PER_US, 52)
    check("example 3 preamble us", at.preamble_cycles(EXAMPLES[2][1]) // at.CYC_PER_US, 44)


def test_tables():
    print("rate tables")
    tbl = at.table()
    check("peak large build 4x160 MCS9 SGI Mb/s x10",
          round(10 * at.vht_ndbps(9, 4, at.BW_160) / 3.6), 34667)
    check("peak small build 2x80 MCS9 SGI Mb/s x10",
          round(10 * at.vht_ndbps(9, 2, at.BW_80) / 3.6), 8667)
    check("20 MHz MCS9 one stream undefined", at.vht_valid(9, 1, at.BW_20), False)
    check("20 MHz MCS9 three streams defined", at.vht_valid(9, 3, at.BW_20), True)
    check("80 MHz MCS6 three streams undefined", at.vht_valid(6, 3, at.BW_80), False)
    check("160 MHz MCS9 three streams undefined", at.vht_valid(9, 3, at.BW_160), False)
    check("80 MHz 3 streams MCS9 N_ES", at.vht_nes(9, 3, at.BW_80), 3)
    check("160 MHz 8 streams MCS9 N_ES", at.vht_nes(9, 8, at.BW_160), 12)
    check("160 MHz 7 streams MCS9 N_ES", at.vht_nes(9, 7, at.BW_160), 12)
    check("N_ES divides N_DBPS and N_CBPS everywhere",
          all(d % e == 0 and at.vht_ncbps(m, n, b) % e == 0 for (b, n, m), (d, e) in tbl.items()), True)
    check("one encoder carries at most 600 Mb/s",
          all(d / e / 3.6 <= 600.0 for (d, e) in tbl.values()), True)
    check("defined VHT rates", len(tbl), 400 - 6 - len(at.VHT_EXCLUDED))
    check("N_LTF by streams", at.VHT_NLTF[1:], [1, 2, 4, 4, 6, 6, 8, 8])
    check("non-HT BCC tail: 6 Mb/s ACK symbols", at.nsym(at.nonht(6), 14), 6)


def test_fit_and_padding():
    print("fit, padding and Duration")
    rng = random.Random(7)
    rates = [at.vht(m, n, b, sgi=rng.random() < 0.5, ldpc=rng.random() < 0.5)
             for (b, n, m) in at.table() if n <= 4]
    rates += [at.Rate(fmt=at.FMT_NON_HT, mcs=i) for i in range(8)]
    bad = 0
    for _ in range(4000):
        rate = rng.choice(rates)
        budget = rng.randrange(20 * 320, 5484 * 320)
        length = at.fit_length(rate, budget)
        if length:
            if at.ppdu_cycles(rate, length) > budget:
                bad += 1
            if length < at.psdu_max(rate) and at.ppdu_cycles(rate, length + 1) <= budget:
                bad += 1
        psdu = rng.randrange(1, 200000 if rate.fmt == at.FMT_VHT else 4096)
        padded = at.psdu_padded(rate, psdu)
        if padded < psdu or at.nsym(rate, padded) != at.nsym(rate, psdu):
            bad += 1
        if rate.fmt == at.FMT_VHT and at.nsym(rate, padded + 1) == at.nsym(rate, psdu):
            bad += 1
    check("4,000 random fit and padding cases", bad, 0)
    check("fit below the preamble", at.fit_length(at.nonht(6), 19 * 320), 0)
    check("Duration rounds up", at.ceil_us(321), 2)
    check("Duration of ACK at 24 after 1 us", at.duration_add(at.nonht(24), 14, 320), 29)
    check("Duration never negative", at.duration_sub(at.nonht(6), 14, 100), 0)
    check("CBACK Duration from 100 us at 24 Mb/s",
          at.response_duration(100, at.cback_cycles(at.NONHT_MBPS.index(24))), 100 - 16 - 32)


def test_response_rate():
    print("response rate")
    check("VHT MCS9 all basic -> 54", at.NONHT_MBPS[at.response_rate(at.vht(9, 2, at.BW_80), 0xFF)], 54)
    check("VHT MCS3 all basic -> 24", at.NONHT_MBPS[at.response_rate(at.vht(3, 2, at.BW_40), 0xFF)], 24)
    check("VHT MCS0 -> 6", at.NONHT_MBPS[at.response_rate(at.vht(0, 1, at.BW_20), 0xFF)], 6)
    check("basic 6/12/24, rx 54 -> 24", at.NONHT_MBPS[at.response_rate(at.nonht(54), 0x15)], 24)
    check("basic 6/12/24, rx 18 -> 12", at.NONHT_MBPS[at.response_rate(at.nonht(18), 0x15)], 12)
    check("basic 24 only, rx 9 -> 24", at.NONHT_MBPS[at.response_rate(at.nonht(9), 0x10)], 24)
    check("rate pack round trip", at.Rate.unpack(at.vht(9, 3, at.BW_80, True, True).pack()),
          at.vht(9, 3, at.BW_80, True, True))


def main():
    for test in (test_slide17, test_examples, test_tables, test_fit_and_padding, test_response_rate):
        test()
    if failures:
        print(f"FAIL test_airtime: {len(failures)} checks failed: {', '.join(failures)}")
        sys.exit(1)
    print("PASS test_airtime")


if __name__ == "__main__":
    main()
