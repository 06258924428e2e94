"""Saturated goodput measured from a testbench run"""

from . import airtime as at
from . import frames as fr
from . import tbfiles as tf

AIFSN = 2
CW = 15
SLOT_TOLERANCE_CYC = 32
MSDU_LEN = 1500
MIN_BACKOFFS = 30
SLIDE_PSDU = {1: 76200, 3: 15400}
SLIDE_S_MAX = {1: 896.73, 3: 198.84}


def msdus_in(psdu):
    """MSDUs carried by the good MPDUs of a PSDU."""
    count = 0
    for parsed in fr.parse_psdu(psdu.data).mpdus:
        if not parsed.fcs_ok:
            continue
        hdr = fr.parse_header(parsed.data)
        body = parsed.data[hdr.header_len:-fr.FCS_LEN]
        count += len(fr.parse_amsdu(body)) if hdr.amsdu else 1
    return count


def check(out_dir, example):
    data = [p for p in tf.tx_psdus(out_dir) if p.rate.fmt == at.FMT_VHT]
    rxends = [int(f[0]) for kind, f in tf.phy_events(out_dir) if kind == "RXEND"]
    if len(data) < 3:
        print(f"goodput: ERROR only {len(data)} data PPDUs")
        print(f"FAIL check_goodput_ex{example}")
        return 1

    # Response end after each data PPDU. Only the last PPDU may lack one, when the run
    # stops before its block ack.
    ends = []
    for psdu in data:
        later = [c for c in rxends if c > psdu.end_cycle]
        ends.append(later[0] if later else None)
    failed = [k for k in range(len(data) - 1) if ends[k] is None]
    if failed:
        print(f"goodput: ERROR no block ack after data PPDUs {failed}, the run is not failure free")
        print(f"FAIL check_goodput_ex{example}")
        return 1

    # Split every gap into AIFS, whole slots and the start tolerance
    aifs = at.SIFS_CYC + AIFSN * at.SLOT_CYC
    backoffs = []
    bad_gaps = 0
    for k in range(1, len(data)):
        gap = data[k].preamble_cycle - ends[k - 1]
        slots, rest = divmod(gap - aifs, at.SLOT_CYC)
        if gap < aifs or rest > SLOT_TOLERANCE_CYC or slots > CW:
            bad_gaps += 1
            print(f"goodput: gap {k} of {gap} cycles is not AIFS plus 0 to {CW} slots "
                  f"({slots} slots and {rest} cycles)")
        backoffs.append(slots)
    if len(backoffs) < MIN_BACKOFFS:
        print(f"goodput: ERROR backoff measured after {len(backoffs)} data PPDUs, "
              f"at least {MIN_BACKOFFS} needed")
        print(f"FAIL check_goodput_ex{example}")
        return 1
    mean_backoff = sum(backoffs) / len(backoffs)

    # Goodput over whole exchanges after the first
    last = max(k for k in range(len(data)) if ends[k] is not None)
    bits = sum(8 * MSDU_LEN * msdus_in(data[k]) for k in range(1, last + 1))
    cycles = ends[last] - ends[0]
    measured = bits / (cycles / at.CYC_PER_US)

    rate = data[0].rate
    msdus_per_mpdu = 5 if example == 1 else 1
    t_data = at.ppdu_cycles(rate, SLIDE_PSDU[example])
    t_back = at.cback_cycles(at.response_rate(rate, 0xFF))
    s_max = at.s_max_mbps(MSDU_LEN, msdus_per_mpdu, 10, t_data, t_back, mean_backoff, AIFSN)
    slide = at.s_max_mbps(MSDU_LEN, msdus_per_mpdu, 10, t_data, t_back, 7.5, AIFSN)
    error = abs(measured - s_max) / s_max

    # Compare the mean draw with CW/2, using the spread of a uniform draw over 0 to CW
    spread = (((CW + 1) ** 2 - 1) / 12) ** 0.5
    standard_error = spread / len(backoffs) ** 0.5
    mean_ok = abs(mean_backoff - CW / 2) <= 3 * standard_error
    print(f"goodput: {len(data)} PPDUs, mean backoff {mean_backoff:.2f} slots over {len(backoffs)} gaps")
    print(f"goodput: {bad_gaps} gaps outside AIFS plus 0 to {CW} slots, mean backoff "
          f"{'within' if mean_ok else 'outside'} {CW / 2} +- {3 * standard_error:.2f}")
    print(f"goodput: measured {measured:.2f} Mb/s, S_max {s_max:.2f} Mb/s at the measured backoff, "
          f"{slide:.2f} at 7.5 (slides {SLIDE_S_MAX[example]})")
    print(f"goodput: difference {100 * error:.2f}%, limit 1%")
    ok = error <= 0.01 and bad_gaps == 0 and mean_ok
    print(f"{'PASS' if ok else 'FAIL'} check_goodput_ex{example}")
    return 0 if ok else 1
