#!/usr/bin/env python3
"""Check the service order and air-time shares of two stations under deficit round robin"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import drr  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402


def read_setup(out_dir):
    setup = {}
    with open(os.path.join(out_dir, "drr_two.txt")) as f:
        for line in f:
            parts = line.split()
            if parts:
                setup[parts[0]] = parts[1:]
    return setup


def main(out_dir):
    errors = []
    try:
        setup = read_setup(out_dir)
        psdus = tf.tx_psdus(out_dir)
    except (OSError, FileNotFoundError) as exc:
        print(f"check: ERROR {exc}")
        print("FAIL check_tx_drr_two")
        return 1
    quantum = int(setup["quantum_us"][0]) * at.CYC_PER_US
    names = {tf.addr_hex(setup["peer"][0]): "1", tf.addr_hex(setup["peer2"][0]): "2"}

    # Name the station of every data PPDU by the receiver of its first MPDU
    order = []
    times = {"1": [], "2": []}
    late = {"1": [], "2": []}
    for psdu in psdus:
        if psdu.rate.fmt != at.FMT_VHT:
            continue
        parsed = fr.parse_psdu(psdu.data)
        if not parsed.mpdus:
            errors.append(f"PSDU {psdu.index} carries no MPDU")
            continue
        receiver = parsed.mpdus[0].data[4:10]
        station = names.get(receiver)
        if station is None:
            errors.append(f"PSDU {psdu.index} to an unknown receiver {receiver.hex()}")
            continue
        order.append(station)
        times[station].append(at.ppdu_cycles(psdu.rate, psdu.psdu_length))
        late[station].append(parsed.zero_delimiters > 0)
    print(f"check: {len(order)} data PPDUs, {len(times['1'])} to station 1, "
          f"{len(times['2'])} to station 2")
    print(f"check: sent  {''.join(order)}")

    # The model replays each station's own PPDUs and gives the interleaving
    want = drr.service_order(times, quantum, late)
    print(f"check: model {''.join(want)}")
    if order != want:
        first = next((i for i in range(min(len(order), len(want))) if order[i] != want[i]),
                     min(len(order), len(want)))
        errors.append(f"service order differs from the model at PPDU {first}")

    # Air time while both stations had work
    if times["1"] and times["2"]:
        shared = drr.shared_air_time(order, times)
        longest = max(max(times["1"]), max(times["2"]))
        apart = abs(shared["1"] - shared["2"])
        print(f"check: air time while both had work: station 1 {shared['1'] / at.CYC_PER_US:.1f} us, "
              f"station 2 {shared['2'] / at.CYC_PER_US:.1f} us, apart {apart / at.CYC_PER_US:.1f} us, "
              f"bound {(quantum + longest) / at.CYC_PER_US:.1f} us")
        if apart > quantum + longest:
            errors.append(f"air times apart by {apart} cycles, more than a quantum and a PPDU")
    else:
        errors.append("a station sent nothing")

    for e in errors:
        print(f"check: ERROR {e}")
    print("PASS check_tx_drr_two" if not errors else f"FAIL check_tx_drr_two: {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
