"""Air-time reference model

Every time is an integer count of 320 MHz cycles, so the figures of the
reference slides "Wireless LAN frame structure" come out exact.
"""

from dataclasses import dataclass

CYC_PER_US = 320
SIFS_CYC = 16 * CYC_PER_US
SLOT_CYC = 9 * CYC_PER_US
SYM_LGI_CYC = 1280
SYM_SGI_CYC = 1152
NONHT_PREAMBLE_CYC = 20 * CYC_PER_US
VHT_PREAMBLE_BASE_CYC = 36 * CYC_PER_US
VHT_LTF_CYC = 4 * CYC_PER_US
SERVICE_BITS = 16
TAIL_BITS = 6

PSDU_MAX_VHT = 4692480
PSDU_MAX_NONHT = 4095
PPDU_MAX_CYC = 5484 * CYC_PER_US

# Encodings of clm_pkg
FMT_NON_HT = 0
FMT_VHT = 2
BW_20, BW_40, BW_80, BW_160, BW_80P80 = range(5)
BW_NAMES = {BW_20: "20", BW_40: "40", BW_80: "80", BW_160: "160", BW_80P80: "80+80"}

# Control frame PSDU lengths in octets
ACK_LEN = 14
CTS_LEN = 14
RTS_LEN = 20
BBACK_LEN = 152
CBACK_LEN = 32
BAR_LEN = 24

# Non-HT rates in nonht_rate_e order: Mb/s and N_DBPS
NONHT_MBPS = [6, 9, 12, 18, 24, 36, 48, 54]
NONHT_NDBPS = [24, 36, 48, 72, 96, 144, 192, 216]

# VHT data subcarriers per channel width (80+80 counts both segments)
VHT_NSD = {BW_20: 52, BW_40: 108, BW_80: 234, BW_160: 468, BW_80P80: 468}

# VHT-MCS modulation bits per subcarrier and coding rate
VHT_NBPSCS = [1, 2, 2, 4, 4, 6, 6, 6, 8, 8]
VHT_RATE = [(1, 2), (1, 2), (3, 4), (1, 2), (3, 4), (2, 3), (3, 4), (5, 6), (3, 4), (5, 6)]

# Non-HT reference rate index of each VHT-MCS (same modulation and coding)
VHT_NONHT_REF = [0, 2, 3, 4, 5, 6, 7, 7, 7, 7]

# VHT-LTF symbols by spatial streams
VHT_NLTF = [0, 1, 2, 4, 4, 6, 6, 8, 8]

# Combinations the standard leaves out of the VHT rate tables
VHT_EXCLUDED = {
    (BW_80, 3, 6),
    (BW_80, 6, 9),
    (BW_80, 7, 6),
    (BW_160, 3, 9),
    (BW_80P80, 3, 9),
}

# Data bits per symbol an encoder carries at 600 Mb/s with short GI
BCC_ENCODER_BITS = 2160


@dataclass(frozen=True)
class Rate:
    """Rate selection, as phy_rate_t carries it."""

    fmt: int = FMT_VHT
    mcs: int = 0
    nss: int = 1
    bw: int = BW_20
    sgi: bool = False
    ldpc: bool = False

    def pack(self):
        """Pack into the 14 bits of phy_rate_t."""
        return ((self.fmt & 3) << 12 | (self.mcs & 15) << 8 | ((self.nss - 1) & 7) << 5
                | (self.bw & 7) << 2 | int(self.sgi) << 1 | int(self.ldpc))

    @staticmethod
    def unpack(bits):
        return Rate(fmt=(bits >> 12) & 3, mcs=(bits >> 8) & 15, nss=((bits >> 5) & 7) + 1,
                    bw=(bits >> 2) & 7, sgi=bool((bits >> 1) & 1), ldpc=bool(bits & 1))

    def __str__(self):
        if self.fmt == FMT_NON_HT:
            return f"non-HT {NONHT_MBPS[self.mcs]} Mb/s"
        return (f"VHT MCS {self.mcs} x{self.nss} {BW_NAMES[self.bw]} MHz "
                f"{'SGI' if self.sgi else 'LGI'} {'LDPC' if self.ldpc else 'BCC'}")


def nonht(mbps):
    """Rate for a non-HT data rate in Mb/s."""
    return Rate(fmt=FMT_NON_HT, mcs=NONHT_MBPS.index(mbps))


def vht(mcs, nss, bw, sgi=False, ldpc=False):
    return Rate(fmt=FMT_VHT, mcs=mcs, nss=nss, bw=bw, sgi=sgi, ldpc=ldpc)


def vht_valid(mcs, nss, bw):
    """True when the VHT rate tables define this MCS, stream count and width."""
    if not (0 <= mcs <= 9 and 1 <= nss <= 8 and bw in VHT_NSD):
        return False
    if (bw, nss, mcs) in VHT_EXCLUDED:
        return False
    num, den = VHT_RATE[mcs]
    return (VHT_NSD[bw] * VHT_NBPSCS[mcs] * nss * num) % den == 0


def vht_ncbps(mcs, nss, bw):
    return VHT_NSD[bw] * VHT_NBPSCS[mcs] * nss


def vht_ndbps(mcs, nss, bw):
    num, den = VHT_RATE[mcs]
    return vht_ncbps(mcs, nss, bw) * num // den


def vht_nes(mcs, nss, bw):
    """BCC encoders: one per 600 Mb/s at short GI, raised until both N_DBPS and
    N_CBPS divide evenly among the encoders."""
    ndbps = vht_ndbps(mcs, nss, bw)
    ncbps = vht_ncbps(mcs, nss, bw)
    nes = -(-ndbps // BCC_ENCODER_BITS)
    while ndbps % nes or ncbps % nes:
        nes += 1
    return nes


def ndbps(rate):
    if rate.fmt == FMT_NON_HT:
        return NONHT_NDBPS[rate.mcs]
    if not vht_valid(rate.mcs, rate.nss, rate.bw):
        raise ValueError(f"no VHT rate for {rate}")
    return vht_ndbps(rate.mcs, rate.nss, rate.bw)


def nes(rate):
    if rate.fmt == FMT_NON_HT:
        return 1
    return vht_nes(rate.mcs, rate.nss, rate.bw)


def tail_bits(rate):
    """Tail bits of the data field: none with LDPC."""
    if rate.fmt == FMT_VHT and rate.ldpc:
        return 0
    return TAIL_BITS * nes(rate)


def nsym(rate, psdu_len):
    """Data symbols for a PSDU of psdu_len octets."""
    bits = SERVICE_BITS + 8 * psdu_len + tail_bits(rate)
    return -(-bits // ndbps(rate))


def preamble_cycles(rate):
    if rate.fmt == FMT_NON_HT:
        return NONHT_PREAMBLE_CYC
    return VHT_PREAMBLE_BASE_CYC + VHT_NLTF[rate.nss] * VHT_LTF_CYC


def symbol_cycles(rate):
    if rate.fmt == FMT_VHT and rate.sgi:
        return SYM_SGI_CYC
    return SYM_LGI_CYC


def ppdu_cycles(rate, psdu_len):
    """Preamble plus data symbols, with no alignment of short-GI symbols."""
    return preamble_cycles(rate) + nsym(rate, psdu_len) * symbol_cycles(rate)


def ppdu_us(rate, psdu_len):
    return ppdu_cycles(rate, psdu_len) / CYC_PER_US


def psdu_capacity(rate, symbols):
    """Octets that symbols data symbols carry after SERVICE and tail."""
    bits = symbols * ndbps(rate) - SERVICE_BITS - tail_bits(rate)
    return max(0, bits // 8)


def psdu_padded(rate, psdu_len):
    """VHT PSDU length that fills N_SYM symbols, else psdu_len itself."""
    if rate.fmt != FMT_VHT:
        return psdu_len
    return psdu_capacity(rate, nsym(rate, psdu_len))


def psdu_max(rate):
    return PSDU_MAX_VHT if rate.fmt == FMT_VHT else PSDU_MAX_NONHT


def fit_length(rate, budget_cycles, cap=None):
    """Largest PSDU whose PPDU fits budget_cycles, 0 if nothing fits."""
    room = budget_cycles - preamble_cycles(rate)
    if room <= 0:
        return 0
    symbols = room // symbol_cycles(rate)
    length = min(psdu_capacity(rate, symbols), cap if cap is not None else psdu_max(rate))
    return max(0, length)


def ceil_us(cycles):
    """Whole microseconds, rounded up."""
    return -(-max(0, cycles) // CYC_PER_US)


def duration_add(rate, psdu_len, extra_cycles):
    """Duration field: ceil_us(extra + PPDU time)."""
    return ceil_us(extra_cycles + ppdu_cycles(rate, psdu_len))


def duration_sub(rate, psdu_len, extra_cycles):
    """Duration field: ceil_us(max(0, extra - PPDU time))."""
    return ceil_us(max(0, extra_cycles - ppdu_cycles(rate, psdu_len)))


def ctrl_cycles(rate_index, length):
    """Time of a control frame of length octets at a non-HT rate index."""
    return ppdu_cycles(Rate(fmt=FMT_NON_HT, mcs=rate_index), length)


def ack_cycles(rate_index):
    return ctrl_cycles(rate_index, ACK_LEN)


def cts_cycles(rate_index):
    return ctrl_cycles(rate_index, CTS_LEN)


def rts_cycles(rate_index):
    return ctrl_cycles(rate_index, RTS_LEN)


def bback_cycles(rate_index):
    return ctrl_cycles(rate_index, BBACK_LEN)


def cback_cycles(rate_index):
    return ctrl_cycles(rate_index, CBACK_LEN)


def bar_cycles(rate_index):
    return ctrl_cycles(rate_index, BAR_LEN)


def nonht_reference(rate):
    """Non-HT reference rate index of a received PPDU."""
    if rate.fmt == FMT_NON_HT:
        return rate.mcs
    return VHT_NONHT_REF[rate.mcs]


def response_rate(rx_rate, basic_rates):
    """Rate index of a response: the highest basic rate not above the reference
    rate, else the lowest basic rate. basic_rates has a bit per rate index, and
    an empty set answers at 6 Mb/s."""
    ref = nonht_reference(rx_rate)
    below = [i for i in range(8) if basic_rates >> i & 1 and i <= ref]
    if below:
        return max(below)
    basic = [i for i in range(8) if basic_rates >> i & 1]
    return min(basic) if basic else 0


def response_duration(rx_duration_us, resp_cycles):
    """Duration of a response: received Duration less SIFS and the response."""
    return ceil_us(max(0, rx_duration_us * CYC_PER_US - SIFS_CYC - resp_cycles))


def s_max_mbps(msdu_len, msdus_per_mpdu, mpdus, t_data_cycles, t_back_cycles,
               mean_backoff_slots=7.5, aifsn=2):
    """Saturated throughput of one station: payload bits over DIFS, mean backoff,
    data, SIFS and block ack. Returns Mb/s."""
    bits = 8 * msdu_len * msdus_per_mpdu * mpdus
    difs = SIFS_CYC + aifsn * SLOT_CYC
    cycles = difs + mean_backoff_slots * SLOT_CYC + t_data_cycles + SIFS_CYC + t_back_cycles
    return bits / (cycles / CYC_PER_US)


def ampdu_subframe_len(mpdu_len):
    """Delimiter, MPDU and padding to four octets."""
    return 4 + mpdu_len + (-mpdu_len % 4)


def table():
    """Every defined VHT rate: (bw, nss, mcs) -> (N_DBPS, N_ES)."""
    out = {}
    for bw in VHT_NSD:
        for nss in range(1, 9):
            for mcs in range(10):
                if vht_valid(mcs, nss, bw):
                    out[(bw, nss, mcs)] = (vht_ndbps(mcs, nss, bw), vht_nes(mcs, nss, bw))
    return out


def check_budget(rate, psdu_len):
    """Raise when a PSDU breaks the specification's PSDU or PPDU limits."""
    if psdu_len > psdu_max(rate):
        raise ValueError(f"PSDU {psdu_len} over the limit")
    if rate.fmt == FMT_VHT and ppdu_cycles(rate, psdu_len) > PPDU_MAX_CYC:
        raise ValueError(f"PPDU of {psdu_len} octets over 5,484 us")
    return True


def describe(rate, psdu_len):
    return (f"{rate}: PSDU {psdu_len}, N_SYM {nsym(rate, psdu_len)}, "
            f"{ppdu_us(rate, psdu_len):.1f} us")
