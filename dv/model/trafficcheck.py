"""Checks of mixed transmit traffic: PSDU framing against the TXVECTOR, and
every MSDU delivered once or dropped at its retry limit

The testbench tags the first four octets of every MSDU body with its cookie,
so each MPDU the peer receives names the MSDU it carries. Expected SNs, bodies
and framing come from the queued MSDUs and the reference model.
"""

import os
import struct

from . import airtime as at
from .cryptocheck import Report
from . import frames as fr
from . import tbfiles as tf

TXS_OK = 0
TXS_RETRY_LIMIT = 1
COOKIE_OCTETS = 4


def read_log(out_dir):
    """stress.txt: INFO fields, sessions by ring, category rings, phases and the end line."""
    info, sessions, phases, end = {}, {}, [], {}
    with open(os.path.join(out_dir, "stress.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "INFO":
                info = dict(zip(parts[1::2], parts[2::2]))
            elif parts[0] == "SESSION":
                ring, station, tid, ssn = (int(p) for p in parts[1:5])
                sessions[ring] = {"station": station, "tid": tid, "ssn": ssn}
            elif parts[0] == "PHASE":
                phases.append(tuple(int(p) for p in parts[1:5]))
            elif parts[0] == "END":
                end = {"cycle": int(parts[1]), "underruns": int(parts[3])}
    return info, sessions, phases, end


def queued_msdus(out_dir):
    """Cookie to (ring, index, station, tid, body)."""
    out = {}
    with open(os.path.join(out_dir, "tx_msdus.txt")) as f:
        for line in f:
            parts = line.split()
            if len(parts) < 8 or parts[0] != "MSDU":
                continue
            out[int(parts[3], 16)] = {"index": int(parts[1]), "body": bytes.fromhex(parts[4]),
                                      "ring": int(parts[5]), "station": int(parts[6]),
                                      "tid": int(parts[7])}
    return out


def walk_vht(psdu, report):
    """Subframes of a VHT PSDU read strictly: ("mpdu", offset, data, eof) and
    ("late", offset, delimiters) runs. Returns them with the A-MPDU length
    before EOF padding."""
    data = psdu.data
    items = []
    pos = 0
    apep = 0
    padding = False
    where = f"PSDU {psdu.index}"
    while pos + fr.DELIM_LEN <= len(data):
        (word,) = struct.unpack("<I", data[pos:pos + fr.DELIM_LEN])
        if not fr.delimiter_good(word):
            report.error(f"{where}: bad delimiter {word:08x} at octet {pos}")
            return items, apep
        length = fr.delimiter_length(word)
        eof = bool(word & 1)
        if length == 0:
            if eof:
                padding = True
            elif padding:
                report.error(f"{where}: zero-length delimiter without EOF at octet {pos}, "
                             f"inside the EOF padding")
            else:
                if items and items[-1][0] == "late" and items[-1][1] + 4 * items[-1][2] == pos:
                    items[-1] = ("late", items[-1][1], items[-1][2] + 1)
                else:
                    items.append(("late", pos, 1))
                apep = pos + fr.DELIM_LEN
            pos += fr.DELIM_LEN
            continue
        if padding:
            report.error(f"{where}: MPDU of {length} octets at octet {pos}, after EOF padding")
        if pos + fr.DELIM_LEN + length > len(data):
            report.error(f"{where}: MPDU of {length} octets at octet {pos} runs past the PSDU")
            return items, apep
        items.append(("mpdu", pos, bytes(data[pos + fr.DELIM_LEN:pos + fr.DELIM_LEN + length]),
                      eof))
        pos += fr.DELIM_LEN + length
        pad = -pos % 4
        if any(data[pos:pos + pad]):
            report.error(f"{where}: nonzero subframe padding at octet {pos}")
        pos += pad
        apep = pos
    if any(data[pos:]):
        report.error(f"{where}: nonzero octets after the last EOF delimiter")
    return items, apep


def check_psdu(psdu, report):
    """Framing of one PSDU against its TXVECTOR. Returns the data MPDUs with a
    good FCS and the late runs."""
    where = f"PSDU {psdu.index}"
    if len(psdu.data) != psdu.psdu_length:
        report.error(f"{where}: {len(psdu.data)} octets taken, TXVECTOR psdu_length "
                     f"{psdu.psdu_length}")
    if psdu.rate.fmt == at.FMT_NON_HT:
        if not fr.fcs_ok(psdu.data):
            report.error(f"{where}: non-HT frame with a bad FCS")
            return [], []
        return [psdu.data], []
    items, apep = walk_vht(psdu, report)
    if psdu.apep != apep:
        report.error(f"{where}: TXVECTOR apep_length {psdu.apep}, A-MPDU ends at octet {apep}")
    want = at.psdu_padded(psdu.rate, psdu.apep)
    if psdu.psdu_length != want:
        report.error(f"{where}: psdu_length {psdu.psdu_length}, model {want} for APEP "
                     f"{psdu.apep}")
    mpdus = [i for i in items if i[0] == "mpdu"]
    late = [i for i in items if i[0] == "late"]
    for _, offset, data, eof in mpdus:
        if eof != (len(mpdus) == 1 and not late):
            report.error(f"{where}: MPDU at octet {offset} has EOF {int(eof)} in an A-MPDU of "
                         f"{len(mpdus)} MPDUs and {len(late)} late subframes")
        if not fr.fcs_ok(data):
            report.error(f"{where}: MPDU at octet {offset} has a bad FCS")
    return [m[2] for m in mpdus if fr.fcs_ok(m[2])], late


def completions(out_dir):
    _, ring = tf.region(out_dir, "tx_cpl.txt")
    return [{"cookie": tf.field(e, 31, 0), "sn": tf.field(e, 43, 32), "status": tf.field(e, 47, 44),
             "retries": tf.field(e, 51, 48), "ring": tf.field(e, 60, 52),
             "msdus": tf.field(e, 79, 64)}
            for e in tf.entries(ring) if tf.field(e, 63, 63)]


def check(out_dir, name):
    report = Report(name)
    try:
        info, sessions, phases, end = read_log(out_dir)
        queued = queued_msdus(out_dir)
        psdus = tf.tx_psdus(out_dir)
        cpls = completions(out_dir)
    except (OSError, ValueError, KeyError, IndexError) as exc:
        report.error(f"cannot read the run's files: {exc}")
        return report.finish()
    addr = {1: tf.addr_hex(info["peer"]), 2: tf.addr_hex(info["peer2"])}
    if not end:
        report.error("the testbench wrote no END line")
    elif end["underruns"]:
        report.error(f"{end['underruns']} cycles of transmit underrun")

    # Framing and deliveries, PSDU by PSDU
    delivered = {}
    per_phase = {p[0]: {"psdus": 0, "late_runs": 0, "late_delims": 0, "mpdus": 0} for p in phases}
    for psdu in psdus:
        mpdus, late = check_psdu(psdu, report)
        phase = None
        for p in phases:
            if psdu.request_cycle >= p[1]:
                phase = p[0]
        data_mpdus = 0
        for mpdu in mpdus:
            hdr = fr.parse_header(mpdu)
            if hdr.ftype != 2:
                continue
            data_mpdus += 1
            body = mpdu[hdr.header_len:-fr.FCS_LEN]
            cookie = int.from_bytes(body[:COOKIE_OCTETS], "little")
            msdu = queued.get(cookie)
            where = f"PSDU {psdu.index} SN {hdr.sn}"
            if msdu is None or body != msdu["body"]:
                report.error(f"{where}: body of {len(body)} octets matches no queued MSDU")
                continue
            delivered.setdefault(cookie, []).append(psdu.index)
            if hdr.ra != addr[msdu["station"]]:
                report.error(f"{where}: RA {hdr.ra.hex()}, station {msdu['station']} is "
                             f"{addr[msdu['station']].hex()}")
            if hdr.tid != msdu["tid"]:
                report.error(f"{where}: TID {hdr.tid}, queued with {msdu['tid']}")
            session = sessions.get(msdu["ring"])
            if session and hdr.sn != (session["ssn"] + msdu["index"]) % 4096:
                report.error(f"{where}: MSDU {msdu['index']} of ring {msdu['ring']}, model SN "
                             f"{(session['ssn'] + msdu['index']) % 4096}")
        if phase is not None and (data_mpdus or late):
            s = per_phase[phase]
            s["psdus"] += 1
            s["late_runs"] += len(late)
            s["late_delims"] += sum(r[2] for r in late)
            s["mpdus"] += data_mpdus
    for cookie, where in delivered.items():
        if len(where) > 1:
            report.error(f"MSDU {cookie:08x} delivered {len(where)} times, in PSDUs {where}")

    # Completions: every MSDU once, acknowledged or dropped at its retry limit
    seen = {}
    for c in cpls:
        seen.setdefault(c["cookie"], []).append(c)
    for cookie, msdu in queued.items():
        got = seen.get(cookie, [])
        what = f"MSDU {cookie:08x} (ring {msdu['ring']} index {msdu['index']})"
        if len(got) != 1:
            report.error(f"{what}: {len(got)} completions")
            continue
        c = got[0]
        if c["ring"] != msdu["ring"] or c["msdus"] != 1:
            report.error(f"{what}: completion ring {c['ring']} msdus {c['msdus']}")
        session = sessions.get(msdu["ring"])
        if session and c["sn"] != (session["ssn"] + msdu["index"]) % 4096:
            report.error(f"{what}: completion SN {c['sn']}")
        if c["status"] == TXS_OK and cookie not in delivered:
            report.error(f"{what}: completed TXS_OK, never received whole by the peer")
        elif c["status"] == TXS_RETRY_LIMIT and cookie in delivered:
            report.error(f"{what}: completed TXS_RETRY_LIMIT after the peer received it")
        elif c["status"] not in (TXS_OK, TXS_RETRY_LIMIT):
            report.error(f"{what}: status {c['status']}")
    for cookie in seen:
        if cookie not in queued:
            report.error(f"completion for unknown cookie {cookie:08x}")

    # Figures
    for p in phases:
        s = per_phase[p[0]]
        report.note(f"step {p[0]}, host latency {p[2]} to {p[3]} cycles: {s['psdus']} data PSDUs, "
                    f"{s['mpdus']} MPDUs received, {s['late_runs']} late subframes "
                    f"({s['late_delims']} zero-length delimiters)")
    ok = sum(1 for c in cpls if c["status"] == TXS_OK)
    dropped = sum(1 for c in cpls if c["status"] == TXS_RETRY_LIMIT)
    retried = sum(1 for c in cpls if c["retries"])
    report.note(f"{len(queued)} MSDUs queued, {len(cpls)} completions: {ok} acknowledged, "
                f"{dropped} dropped at the retry limit, {retried} retried; {len(psdus)} PSDUs")
    return report.finish()
