"""Checks of the frame-kind and protected-receive tests of the top level

Each test logs the plain MPDUs its peer sent in kinds_sent.txt. The checks
seal them again with the reference model, decide what the block must do with
each under the rules of the interface specification, and compare that with
the completions, the host buffers and the counters.
"""

import os

from . import counters as cm
from . import crypto
from . import cryptocheck as cc
from . import frames as fr
from . import tbfiles as tf

SEC_HEADER = crypto.SECURITY_HEADER_LEN
SHORT_MIC = 8


def sent(out_dir):
    """Logged peer MPDUs: label, SN, PN (None when unprotected), the SPP flag
    the peer sealed with, and the plain octets without FCS."""
    out = []
    with open(os.path.join(out_dir, "kinds_sent.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts or parts[0] != "MPDU":
                continue
            pn = int(parts[3])
            out.append({"label": parts[1], "sn": int(parts[2]), "pn": None if pn < 0 else pn,
                        "spp": parts[4] == "1", "plain": bytes.fromhex(parts[5]) if len(parts) > 5 else b""})
    return out


def last_key(writes, slot):
    """The last write of a slot, or None."""
    found = [w for w in writes if w.slot == slot]
    return found[-1] if found else None


def delivered(plain, protected):
    """Host buffer contents and completion length of a delivered MPDU."""
    if not protected:
        return fr.add_fcs(plain), len(plain)
    length = crypto.header_len(plain)
    header = bytearray(plain[:length])
    header[1] |= fr.FLAG_PROTECTED
    return bytes(header) + plain[length:], len(plain)


def rx_status(mpdu, seal_write, slot_write, counted):
    """Status the block must give one protected MPDU, sealed by the peer with
    seal_write's key and its SPP flag, received under slot_write. counted
    collects the MIC failures that CNT_MIC_FAIL must count."""
    plain = mpdu["plain"]
    length = crypto.header_len(plain)
    frame = crypto.protect(seal_write.cipher, seal_write.key, plain[:length], plain[length:],
                           mpdu["pn"], mpdu.get("key_id", 0), mpdu["spp"])
    if mpdu.get("corrupt"):
        frame = frame[:-1] + bytes([frame[-1] ^ 0x01])
    if slot_write is None or not slot_write.valid:
        return cc.RXS_NO_KEY
    if len(frame) < length + SEC_HEADER + 1 + SHORT_MIC:
        return cc.RXS_MIC
    try:
        crypto.unprotect(slot_write.cipher, slot_write.key, frame, length, slot_write.spp)
    except Exception:
        counted.append(mpdu["sn"])
        return cc.RXS_MIC
    return cc.RXS_OK


def compare_completion(report, cpl, mpdu, status, station, tid, in_session, buffers, protected):
    """One completion against the model's outcome for its MPDU."""
    what = f"{mpdu['label']} SN {mpdu['sn']}"
    if cpl["status"] != status:
        report.error(f"{what}: status {cpl['status']}, model {status}")
    if cpl["in_session"] != in_session or cpl["station"] != station:
        report.error(f"{what}: in_session {cpl['in_session']} station {cpl['station']}, model "
                     f"{in_session} {station}")
    if tid is not None and cpl["tid"] != tid:
        report.error(f"{what}: TID {cpl['tid']}, model {tid}")
    if status != cc.RXS_OK or cpl["status"] != cc.RXS_OK:
        return
    data, length = delivered(mpdu["plain"], protected)
    if cpl["length"] != length:
        report.error(f"{what}: length {cpl['length']}, model {length}")
    held = buffers.get(cpl["buf"], b"")
    if held[:len(data)] != data:
        first = next((k for k in range(min(len(held), len(data))) if held[k] != data[k]),
                     min(len(held), len(data)))
        report.error(f"{what}: buffer {cpl['buf']} differs from the model at octet {first} of {len(data)}")


def compare_counters(report, out_dir, want, names):
    got = cm.read_dump(os.path.join(out_dir, "counters.txt"))
    for key in sorted(names):
        report.note(f"{key} model {want.get(key, 0)} read {got.get(key)}")
    for e in cm.compare(got, want, names):
        report.error(e)
