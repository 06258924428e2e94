"""NAV reference model and the checks of the top-level NAV tests

The NAV is set from the Duration of a good frame whose RA is not the own
address, when that runs longer than the NAV left. A CF-End resets it. An RTS
that set it arms the RTS rule: when no reception starts within 2 x SIFS + CTS
time + 2 slots of the RTS end, the NAV is reset at that point. The CTS time
is that of a 14-octet CTS at the response rate of the RTS.
"""

from . import airtime as at
from . import frames as fr
from . import tbfiles as tf

BASIC_RATES = 0x15
CTS_LEN = 14
AIFSN_VO = 2
CWMIN_VO = 3
# The NAV counts whole microseconds, and a TXOP start may be up to 32 cycles
# past its slot boundary
QUANTUM = at.CYC_PER_US
SLOT_TOLERANCE = 32


def rts_timeout(rate):
    """Cycles from the end of an RTS to the NAV reset of the RTS rule."""
    cts_rate = at.Rate(fmt=at.FMT_NON_HT, mcs=at.response_rate(rate, BASIC_RATES))
    return 2 * at.SIFS_CYC + at.ppdu_cycles(cts_rate, CTS_LEN) + 2 * at.SLOT_CYC


class Nav:
    """NAV of the block, driven by the receptions in time order."""

    def __init__(self, mac):
        self.mac = mac
        self.end = 0
        self.deadline = None
        self.resets = []

    def advance(self, cycle):
        """Apply an RTS-rule reset due at or before cycle."""
        if self.deadline is not None and self.deadline <= cycle:
            if self.end > self.deadline:
                self.end = self.deadline
                self.resets.append(("rts", self.deadline))
            self.deadline = None

    def reception(self, rxstart, rxend, rate, frames):
        """One reception: frames is a list of good MPDUs (bytes, FCS included)."""
        self.advance(rxstart)
        self.deadline = None
        for frame in frames:
            hdr = fr.parse_header(frame)
            if hdr.ra == self.mac:
                continue
            if hdr.fc0 == fr.FC_CF_END:
                if self.end > rxend:
                    self.resets.append(("cf_end", rxend))
                self.end = min(self.end, rxend)
                self.deadline = None
                continue
            if hdr.duration & 0x8000:
                continue
            until = rxend + hdr.duration * at.CYC_PER_US
            if until > self.end:
                self.end = until
                self.deadline = rxend + rts_timeout(rate) if hdr.fc0 == fr.FC_RTS else None

    def busy_at(self, cycle):
        self.advance(cycle)
        return self.end > cycle


def receptions(out_dir):
    """Every reception in order: (rxstart, rxend, rate, good MPDUs or None).
    The test logs its own PPDUs in cnt_air.txt; the peer's responses are
    not logged, and their frames are left out (None)."""
    logged = {}
    with open(f"{out_dir}/cnt_air.txt") as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == "PPDU":
                logged[int(parts[4])] = (at.Rate.unpack(int(parts[1], 16)), bytes.fromhex(parts[5]))
    out = []
    start = None
    for kind, fields in tf.phy_events(out_dir):
        if kind == "RXSTART":
            start = int(fields[0])
        elif kind == "RXEND":
            end = int(fields[0])
            if end in logged:
                rate, data = logged.pop(end)
                if rate.fmt == at.FMT_NON_HT:
                    frames = [data] if fr.fcs_ok(data) else []
                else:
                    frames = [m.data for m in fr.parse_psdu(data).mpdus if m.fcs_ok]
                out.append((start, end, rate, frames))
            else:
                out.append((start, end, None, None))
    if logged:
        raise ValueError(f"{len(logged)} logged PPDUs have no receive end")
    return out


def check(out_dir, name, report):
    """CTS answers and TXOP starts against the NAV model; returns the model's
    counts of CTS frames sent and withheld."""
    words = open(f"{out_dir}/tb_info.txt").read().split()
    mac = tf.addr_hex(words[words.index("mac") + 1])
    nav = Nav(mac)
    sent = tf.tx_psdus(out_dir)
    events = receptions(out_dir)
    cts_sent = 0
    cts_nav = 0
    timeline = sorted([(e[0], "rx", e) for e in events] + [(p.request_cycle, "tx", p) for p in sent],
                      key=lambda item: item[0])
    last_busy_end = 0
    for cycle, kind, item in timeline:
        if kind == "rx":
            rxstart, rxend, rate, frames = item
            if frames is None:
                nav.advance(rxstart)
                nav.deadline = None
                last_busy_end = max(last_busy_end, rxend)
                continue
            nav.reception(rxstart, rxend, rate, frames)
            last_busy_end = max(last_busy_end, rxend)
            for frame in frames:
                hdr = fr.parse_header(frame)
                if hdr.fc0 != fr.FC_RTS or hdr.ra != mac:
                    continue
                if abs(nav.end - rxend) < 2 * QUANTUM:
                    report.error(f"RTS ending at {rxend} meets the NAV end {nav.end}, stimulus too tight")
                    continue
                busy = nav.end > rxend
                answers = [p for p in sent if p.sifs_start and p.data[:1] == bytes([fr.FC_CTS])
                           and rxend < p.preamble_cycle <= rxend + at.SIFS_CYC + 64]
                report.note(f"RTS ending at {rxend}: model NAV {'set' if busy else 'idle'} "
                            f"(end {nav.end}), {len(answers)} CTS")
                if busy:
                    cts_nav += 1
                    if answers:
                        report.error(f"CTS at {answers[0].preamble_cycle} to the RTS ending at "
                                     f"{rxend}, model NAV set until {nav.end}")
                else:
                    cts_sent += 1
                    if not answers:
                        report.error(f"no CTS to the RTS ending at {rxend}, model NAV idle")
            continue

        # A start outside SIFS waits for the NAV, then AIFS and at most CWmin slots
        psdu = item
        last_busy_end = max(last_busy_end, 0)
        if psdu.sifs_start:
            last_busy_end = max(last_busy_end, psdu.end_cycle)
            continue
        nav.advance(psdu.request_cycle)
        if nav.end - QUANTUM > psdu.request_cycle:
            report.error(f"TXOP start requested at {psdu.request_cycle} while the model NAV runs "
                         f"to {nav.end}")
        free = max(nav.end, last_busy_end)
        aifs = at.SIFS_CYC + AIFSN_VO * at.SLOT_CYC
        low = free + aifs - QUANTUM
        high = free + aifs + CWMIN_VO * at.SLOT_CYC + SLOT_TOLERANCE + QUANTUM
        gap = psdu.preamble_cycle - free
        report.note(f"TXOP start at {psdu.preamble_cycle}, {gap} cycles after the medium was free "
                    f"at {free} (model window {aifs} to {high - free})")
        if not low <= psdu.preamble_cycle <= high:
            report.error(f"TXOP start at {psdu.preamble_cycle} is {gap} cycles after the model's "
                         f"free medium at {free}, window {aifs - QUANTUM} to {high - free}")
        last_busy_end = max(last_busy_end, psdu.end_cycle)
    report.note(f"NAV resets in the model: {nav.resets}")
    if not any(not p.sifs_start for p in sent):
        report.error("no TXOP start was seen")
    return cts_sent, cts_nav, nav.resets
