"""Pcap writing and tshark dissection"""

import shutil
import struct
import subprocess

LINKTYPE_RADIOTAP = 127

# Radiotap header with only the flags field, flags = FCS at end
RADIOTAP_FCS = struct.pack("<BBHIBxxx", 0, 0, 12, 0x00000002, 0x10)


def write(path, frames, timestamps_us=None):
    """Write MPDUs (FCS included) to a radiotap pcap."""
    with open(path, "wb") as out:
        out.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, LINKTYPE_RADIOTAP))
        for i, frame in enumerate(frames):
            t_us = timestamps_us[i] if timestamps_us else i
            record = RADIOTAP_FCS + bytes(frame)
            out.write(struct.pack("<IIII", t_us // 1000000, t_us % 1000000, len(record), len(record)))
            out.write(record)


def tshark_available():
    return shutil.which("tshark") is not None


def dissect(path, fields):
    """Run tshark over a pcap with FCS checking on, and return one dict of
    the requested fields per frame. Raises when tshark fails."""
    if not tshark_available():
        raise RuntimeError("tshark is not installed")
    cmd = ["tshark", "-r", path, "-o", "wlan.check_checksum:TRUE", "-T", "fields",
           "-E", "separator=\t", "-E", "occurrence=f"]
    for name in fields:
        cmd += ["-e", name]
    res = subprocess.run(cmd, capture_output=True, text=True, check=False)
    if res.returncode != 0:
        raise RuntimeError(f"tshark failed: {res.stderr.strip()}")
    rows = []
    for line in res.stdout.splitlines():
        values = line.split("\t")
        values += [""] * (len(fields) - len(values))
        rows.append(dict(zip(fields, values)))
    return rows


MPDU_FIELDS = [
    "frame.number",
    "wlan.fc.type_subtype",
    "wlan.fcs.status",
    "wlan.ra",
    "wlan.ta",
    "wlan.duration",
    "wlan.seq",
    "wlan.qos.tid",
    "wlan.qos.amsdupresent",
    "wlan.ba.control.ba_type",
    "wlan.ba.basic.tidinfo",
    "wlan.ba.bm",
    "wlan.fixed.ssc.sequence",
    "wlan.fixed.ssc",
]


def dissect_frames(path):
    return dissect(path, MPDU_FIELDS)


def fcs_good(row):
    """tshark reports a checked FCS as 1 (good) or 0 (bad), and 2 when unchecked."""
    return row.get("wlan.fcs.status") in ("1", "Good")


def int_field(row, name):
    value = row.get(name, "")
    if value == "":
        return None
    return int(value, 0)
