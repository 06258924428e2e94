#!/usr/bin/env python3
"""Air-time vectors: the reference slides' figures, then random requests."""

import math
import os
import random
import re
import sys
from fractions import Fraction
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

from model import airtime as at  # noqa: E402

SLIDES = ROOT / "dv" / "tests" / "cases" / "airtime_slides.txt"
RANDOM_COUNT = 20000
SEED = 20161

OP_TIME, OP_FIT, OP_DUR_ADD, OP_DUR_SUB = range(4)
NSYM_MAX = (1 << 16) - 1
CYC_MAX = (1 << 24) - 1
PSDU_FIELD_MAX = (1 << 23) - 1
DURATION_MAX = 32767

# Fields checked, one bit each
CHECK_ERROR, CHECK_NSYM, CHECK_PPDU, CHECK_PADDED, CHECK_FIT, CHECK_DUR = (1 << i for i in range(6))
CHECK_ALL = 0x3F

CONTROL_LENGTHS = [at.RTS_LEN, at.CTS_LEN, at.ACK_LEN, at.BBACK_LEN, at.CBACK_LEN]
BW_BY_MHZ = {20: at.BW_20, 40: at.BW_40, 80: at.BW_80, 160: at.BW_160}


def us_to_cycles(text):
    cycles = Fraction(text) * at.CYC_PER_US
    assert cycles.denominator == 1, text
    return int(cycles)


def build_streams(small):
    return 2 if small else 4


def build_widths(small):
    return [at.BW_20, at.BW_40, at.BW_80] if small else [at.BW_20, at.BW_40, at.BW_80, at.BW_160, at.BW_80P80]


def rate_ok(rate, small):
    """The rate exists in the standard's tables and in this build."""
    if rate.fmt == at.FMT_NON_HT:
        return rate.mcs <= 7
    if rate.fmt != at.FMT_VHT:
        return False
    if rate.nss > build_streams(small) or rate.bw not in build_widths(small):
        return False
    return at.vht_valid(rate.mcs, rate.nss, rate.bw)


def expect(op, rate, length, cycles, small):
    """Expected response fields: error, nsym, ppdu, padded, fit, duration."""
    if not rate_ok(rate, small):
        return (1, 0, 0, 0, 0, 0)
    if op == OP_FIT:
        return (0, 0, 0, 0, at.fit_length(rate, cycles), 0)
    nsym = min(at.nsym(rate, length), NSYM_MAX)
    ppdu = min(at.preamble_cycles(rate) + nsym * at.symbol_cycles(rate), CYC_MAX)
    if rate.fmt == at.FMT_VHT:
        padded = min(at.psdu_capacity(rate, nsym), PSDU_FIELD_MAX)
    else:
        padded = length
    duration = 0
    if op == OP_DUR_ADD:
        duration = min(at.ceil_us(cycles + ppdu), DURATION_MAX)
    elif op == OP_DUR_SUB:
        duration = min(at.ceil_us(max(0, cycles - ppdu)), DURATION_MAX)
    return (0, nsym, ppdu, padded, 0, duration)


def slide_vectors(small):
    """Requests whose expected values are the slides' own figures. A build
    without the example's streams must refuse the rate instead."""
    vectors = []
    for line in SLIDES.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "control":
            rate = at.nonht(int(fields[1]))
            for length, time_us in zip(CONTROL_LENGTHS, fields[2:]):
                expected = (0, 0, us_to_cycles(time_us), 0, 0, 0)
                vectors.append((OP_TIME, rate, length, 0, expected, CHECK_ERROR | CHECK_PPDU,
                                "slide 17 %s Mb/s %d octets" % (fields[1], length)))
        elif fields[0] == "example":
            name, streams, mhz, mcs, gi, coding, length, preamble_us, time_us = fields[1:]
            rate = at.vht(int(mcs), int(streams), BW_BY_MHZ[int(mhz)], sgi=(gi == "short"),
                          ldpc=(coding == "ldpc"))
            time = us_to_cycles(time_us)
            symbol = at.SYM_SGI_CYC if gi == "short" else at.SYM_LGI_CYC
            nsym = (time - us_to_cycles(preamble_us)) // symbol
            assert nsym * symbol + us_to_cycles(preamble_us) == time
            label = "example %s PSDU %s" % (name, length)
            if not rate_ok(rate, small):
                for op in (OP_TIME, OP_DUR_ADD):
                    vectors.append((op, rate, int(length), 0, (1, 0, 0, 0, 0, 0), CHECK_ALL,
                                    label + " refused by the build"))
                continue
            vectors.append((OP_TIME, rate, int(length), 0, (0, nsym, time, 0, 0, 0),
                            CHECK_ERROR | CHECK_NSYM | CHECK_PPDU, label))
            duration = math.ceil(Fraction(time_us) + 16)
            vectors.append((OP_DUR_ADD, rate, int(length), at.SIFS_CYC, (0, nsym, time, 0, 0, duration),
                            CHECK_ERROR | CHECK_NSYM | CHECK_PPDU | CHECK_DUR, label + " plus SIFS"))
    return vectors


def random_rate(rng, small):
    """A rate of the build most of the time, and now and then one it lacks."""
    pick = rng.random()
    if pick < 0.2:
        return at.Rate(fmt=at.FMT_NON_HT, mcs=rng.randrange(8), nss=rng.randrange(1, 9),
                       bw=rng.randrange(8), sgi=rng.random() < 0.5, ldpc=rng.random() < 0.5)
    if pick < 0.88:
        while True:
            rate = at.vht(rng.randrange(10), rng.randrange(1, build_streams(small) + 1),
                          rng.choice(build_widths(small)), sgi=rng.random() < 0.5, ldpc=rng.random() < 0.5)
            if rate_ok(rate, small):
                return rate
    kind = rng.randrange(5)
    if kind == 0:
        return at.Rate(fmt=rng.choice([1, 3]), mcs=rng.randrange(16), nss=rng.randrange(1, 9),
                       bw=rng.randrange(8))
    if kind == 1:
        return at.Rate(fmt=at.FMT_NON_HT, mcs=rng.randrange(8, 16))
    if kind == 2:
        return at.vht(rng.randrange(10, 16), 1, at.BW_20)
    if kind == 3:
        return at.vht(rng.randrange(10), rng.randrange(build_streams(small) + 1, 9), at.BW_40)
    return at.vht(rng.randrange(10), rng.randrange(1, 5), rng.randrange(8))


def random_length(rng, rate, small):
    pick = rng.random()
    if pick < 0.3:
        return rng.randrange(0, 256)
    if pick < 0.55:
        return rng.randrange(0, at.PSDU_MAX_VHT + 1)
    if pick < 0.9 and rate_ok(rate, small):
        # Land on and next to a symbol boundary
        symbols = rng.randrange(1, 1600)
        length = (symbols * at.ndbps(rate) - at.SERVICE_BITS - at.tail_bits(rate)) // 8
        return max(0, min(PSDU_FIELD_MAX, length + rng.choice([-1, 0, 1])))
    return rng.randrange(0, PSDU_FIELD_MAX + 1)


def random_cycles(rng, op, rate, small):
    pick = rng.random()
    if op == OP_FIT and pick < 0.6 and rate_ok(rate, small):
        base = at.preamble_cycles(rate) + rng.randrange(0, 1600) * at.symbol_cycles(rate)
        return max(0, min(CYC_MAX, base + rng.choice([-1, 0, 1])))
    if pick < 0.3:
        return rng.randrange(0, 40000)
    if pick < 0.4:
        return rng.choice([0, 1, CYC_MAX, at.SIFS_CYC, at.PPDU_MAX_CYC])
    return rng.randrange(0, CYC_MAX + 1)


def random_vectors(rng, small):
    vectors = []
    for _ in range(RANDOM_COUNT):
        op = rng.choices([OP_TIME, OP_FIT, OP_DUR_ADD, OP_DUR_SUB], [4, 3, 2, 2])[0]
        rate = random_rate(rng, small)
        length = random_length(rng, rate, small) if op != OP_FIT else rng.randrange(0, 1 << 23)
        cycles = random_cycles(rng, op, rate, small)
        vectors.append((op, rate, length, cycles, expect(op, rate, length, cycles, small), CHECK_ALL,
                        "random op %d format %d mcs %d nss %d bw %d sgi %d ldpc %d" % (
                            op, rate.fmt, rate.mcs, rate.nss, rate.bw, rate.sgi, rate.ldpc)))
    return vectors


def write(path, vectors, rng):
    with open(path, "w") as out:
        for index, (op, rate, length, cycles, expected, mask, _) in enumerate(vectors):
            client = rng.choices([0, 1, 2], [1, 2, 3])[0]
            out.write("%d %d %d %x %d %d %x %s\n" % (
                client, op, index % 16, rate.pack(), length, cycles, mask,
                " ".join(str(value) for value in expected)))
    with open(str(path) + ".labels", "w") as out:
        for index, vector in enumerate(vectors):
            out.write("%d %s\n" % (index, vector[6]))


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    for small, name in ((False, "large"), (True, "small")):
        rng = random.Random(SEED + int(small))
        slides = slide_vectors(small)
        refused = sum(1 for v in slides if v[4][0])
        print("gen: %s build, %d vectors from the reference slides, %d refused for lack of streams"
              % (name, len(slides), refused))
        vectors = slides + random_vectors(rng, small)
        errors = sum(1 for v in vectors if v[4][0])
        combos = {(v[1].mcs, v[1].nss, v[1].bw, v[1].sgi, v[1].ldpc) for v in vectors
                  if v[1].fmt == at.FMT_VHT and not v[4][0]}
        every = {(mcs, nss, bw, sgi, ldpc) for mcs in range(10) for nss in range(1, build_streams(small) + 1)
                 for bw in build_widths(small) for sgi in (False, True) for ldpc in (False, True)
                 if at.vht_valid(mcs, nss, bw)}
        print("gen: %s build, %d of %d VHT rate, width, stream, GI and coding combinations drawn"
              % (name, len(combos & every), len(every)))
        if combos & every != every:
            print("gen: combinations missed: %s" % sorted(every - combos))
            sys.exit(1)
        path = outdir / ("vectors_%s.txt" % name)
        write(path, vectors, rng)
        print("gen: %s build, %d vectors, %d with a rate the build lacks, in %s"
              % (name, len(vectors), errors, path))


if __name__ == "__main__":
    main()
