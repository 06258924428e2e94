"""Readers for the files the top-level testbench writes"""

from dataclasses import dataclass
import os

from . import airtime as at


@dataclass
class TxPsdu:
    """One PSDU the block sent, as the PHY model recorded it."""

    index: int
    request_cycle: int
    preamble_cycle: int
    rate: at.Rate
    apep: int
    psdu_length: int
    sifs_start: bool
    data: bytes

    @property
    def end_cycle(self):
        return self.preamble_cycle + at.ppdu_cycles(self.rate, self.psdu_length)


def _path(out_dir, name):
    path = os.path.join(out_dir, name)
    if not os.path.exists(path):
        raise FileNotFoundError(f"the testbench wrote no {name}")
    return path


def tx_psdus(out_dir):
    out = []
    with open(_path(out_dir, "tx_psdu.txt")) as f:
        for line in f:
            parts = line.split()
            if len(parts) < 7:
                continue
            out.append(TxPsdu(int(parts[0]), int(parts[1]), int(parts[2]),
                              at.Rate.unpack(int(parts[3], 16)), int(parts[4]), int(parts[5]),
                              parts[6] == "1", bytes.fromhex(parts[7]) if len(parts) > 7 else b""))
    return out


def phy_events(out_dir):
    """(kind, fields) tuples in file order."""
    out = []
    with open(_path(out_dir, "phy_events.txt")) as f:
        for line in f:
            parts = line.split()
            if parts:
                out.append((parts[0], parts[1:]))
    return out


def rx_records(out_dir):
    """What the peer sent, in order: ("PSDU", rate, data, [(index, sn, body_len,
    seed, flags)]), ("BAR", ssn) and ("WAIT", cycles)."""
    out = []
    mpdus = []
    with open(_path(out_dir, "rx_psdu.txt")) as f:
        for line in f:
            parts = line.split()
            if parts[0] == "MPDU":
                values = [int(p) for p in parts[1:]]
                mpdus.append(tuple(values + [0] * (5 - len(values))))
            elif parts[0] == "PSDU":
                out.append(("PSDU", at.Rate.unpack(int(parts[1], 16)), bytes.fromhex(parts[3]), mpdus))
                mpdus = []
            elif parts[0] == "BAR":
                out.append(("BAR", int(parts[1])))
            elif parts[0] == "WAIT":
                out.append(("WAIT", int(parts[1])))
    return out


def rx_psdus(out_dir):
    """PSDUs the peer sent: (rate, data, [(index, sn, body_len, seed, flags)])."""
    return [r[1:] for r in rx_records(out_dir) if r[0] == "PSDU"]


def tx_msdus(out_dir):
    """(info dict, [(index, length, cookie, body)])."""
    info = {}
    msdus = []
    with open(_path(out_dir, "tx_msdus.txt")) as f:
        for line in f:
            parts = line.split()
            if parts[0] == "INFO":
                info = dict(zip(parts[1::2], parts[2::2]))
            elif parts[0] == "MSDU":
                body = bytes.fromhex(parts[4]) if len(parts) > 4 else b""
                msdus.append((int(parts[1]), int(parts[2]), int(parts[3], 16), body))
    return info, msdus


def region(out_dir, name):
    """(address, bytes) of a host memory dump."""
    with open(_path(out_dir, name)) as f:
        head = f.readline().split()
        data = bytes.fromhex("".join(line.strip() for line in f))
    return int(head[0], 16), data[:int(head[1])]


def entries(data, size=16):
    """Split a ring dump into little-endian integers."""
    return [int.from_bytes(data[i:i + size], "little") for i in range(0, len(data), size)]


def field(value, hi, lo):
    return (value >> lo) & ((1 << (hi - lo + 1)) - 1)


def phase_entries(out_dir, name):
    """Transmit completion entries of a ring dump from slot 0 up to the first
    one without phase 1 (bit 63)."""
    _, ring = region(out_dir, name)
    out = []
    for e in entries(ring):
        if not field(e, 63, 63):
            break
        out.append(e)
    return out


def addr_hex(value):
    """A 48-bit address field (octet 0 in bits 7:0) as bytes."""
    return int(value, 16).to_bytes(6, "little")
