"""What the PHY model saw the block send, frame by frame, for the transmit checks"""

from dataclasses import dataclass
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402
from model import trafficcheck as tc  # noqa: E402
from model.cryptocheck import Report, info_words, info_value  # noqa: E402, F401

TXS_OK = 0
TXS_RETRY_LIMIT = 1
TXS_LIFETIME = 2
TXS_FETCH_ERROR = 3
CPL_BASE = 0x40_0000

# A lifetime starts at the first read of the descriptor, which the testbench sees as the read
# address. The data comes back at most 64 cycles later, and lifetimes are timed in whole
# microseconds of the TSF.
READ_SLACK_CYC = 64 + 2 * at.CYC_PER_US


@dataclass
class Frame:
    """One MPDU with a good FCS that the block put on air."""

    psdu: int
    request: int
    preamble: int
    end: int
    sifs_start: bool
    vht: bool
    late_runs: int
    data: bytes
    hdr: fr.Header

    @property
    def body(self):
        return self.data[self.hdr.header_len:-fr.FCS_LEN]


def first_reads(out_dir):
    """Cycle of the first read of each descriptor slot, from desc_reads.txt."""
    reads = {}
    with open(os.path.join(out_dir, "desc_reads.txt")) as f:
        for line in f:
            parts = line.split()
            if parts and parts[0] == "READ":
                reads[int(parts[1])] = int(parts[2])
    return reads


def frames_on_air(out_dir, report):
    """Every good MPDU in PSDU order, after the framing checks of each PSDU."""
    out = []
    psdus = tf.tx_psdus(out_dir)
    for psdu in psdus:
        mpdus, late = tc.check_psdu(psdu, report)
        for data in mpdus:
            out.append(Frame(psdu.index, psdu.request_cycle, psdu.preamble_cycle, psdu.end_cycle,
                             psdu.sifs_start, psdu.rate.fmt != 0, len(late), data,
                             fr.parse_header(data)))
    return out, psdus


def late_psdus(out_dir, report):
    """Indices of the PSDUs that hold zero-length delimiters for a late MPDU."""
    out = []
    for psdu in tf.tx_psdus(out_dir):
        if psdu.rate.fmt == 0:
            continue
        items, _ = tc.walk_vht(psdu, report)
        if any(item[0] == "late" for item in items):
            out.append(psdu.index)
    return out


def queued(out_dir):
    """Cookie to the queued MSDU: index, body, ring, station and tid."""
    return tc.queued_msdus(out_dir)


def body_owner(msdus):
    """Body to cookie, for naming the frame an MPDU carries."""
    return {m["body"]: cookie for cookie, m in msdus.items()}


def completions(out_dir, name="tx_cpl.txt", phase=1):
    """Completion entries of one ring pass, with their slot and TSF."""
    _, ring = tf.region(out_dir, name)
    out = []
    for slot, e in enumerate(tf.entries(ring)):
        if tf.field(e, 63, 63) != phase:
            continue
        out.append({"slot": slot, "cookie": tf.field(e, 31, 0), "sn": tf.field(e, 43, 32),
                    "status": tf.field(e, 47, 44), "retries": tf.field(e, 51, 48),
                    "ring": tf.field(e, 60, 52), "msdus": tf.field(e, 79, 64),
                    "tsf": tf.field(e, 127, 96)})
    return out


def completion_writes(out_dir):
    """Completion slot to the cycles of its writes, from the host memory log."""
    out = {}
    with open(os.path.join(out_dir, "mem_writes.txt")) as f:
        for line in f:
            parts = line.split()
            if len(parts) < 4 or parts[0] != "W" or int(parts[2]) != 1:
                continue
            addr = int(parts[3], 16)
            if CPL_BASE <= addr < CPL_BASE + 0x10000:
                out.setdefault((addr - CPL_BASE) // 16, []).append(int(parts[1]))
    return out


def events(out_dir, kind):
    """Integer fields of every PHY model event of one kind."""
    return [[int(v) for v in fields] for k, fields in tf.phy_events(out_dir) if k == kind]


def peer_answers(out_dir):
    """The peer's block acks by PSDU, as (SSN, bitmap), and the PSDUs it acknowledged."""
    block_acks = {}
    acks = set()
    for kind, fields in tf.phy_events(out_dir):
        if kind == "PEER_BA":
            block_acks[int(fields[0])] = (int(fields[2]), int(fields[3], 16))
        elif kind == "PEER_ACK":
            acks.add(int(fields[0]))
    return block_acks, acks
