"""Transmit-side checks of top-level corner-case runs against the model"""

import os

from . import airtime as at
from . import frames as fr
from . import pcap
from . import tbfiles as tf


def _report(name, errors):
    for e in errors:
        print(f"check: ERROR {e}")
    print(f"{'PASS' if not errors else 'FAIL'} check_{name}")
    return 0 if not errors else 1


def _completions(out_dir):
    _, ring = tf.region(out_dir, "tx_cpl.txt")
    return [{"cookie": tf.field(e, 31, 0), "sn": tf.field(e, 43, 32), "status": tf.field(e, 47, 44),
             "retries": tf.field(e, 51, 48)} for e in tf.entries(ring) if tf.field(e, 63, 63)]


def _mpdus_at_peer(out_dir, peer, errors):
    """(PSDU index, header, MPDU) for every good MPDU to the peer, and a pcap."""
    out = []
    frames = []
    for psdu in tf.tx_psdus(out_dir):
        if psdu.rate.fmt != at.FMT_VHT:
            continue
        parsed = fr.parse_psdu(psdu.data, own_addrs=[peer])
        if parsed.bad_delimiters:
            errors.append(f"PSDU {psdu.index}: {parsed.bad_delimiters} bad delimiters")
        for mpdu in parsed.mpdus:
            frames.append(mpdu.data)
            if not mpdu.fcs_ok:
                errors.append(f"PSDU {psdu.index}: MPDU at {mpdu.offset} has a bad FCS")
                continue
            out.append((psdu.index, fr.parse_header(mpdu.data), mpdu.data))
    if frames:
        path = os.path.join(out_dir, "tx_mpdus.pcap")
        pcap.write(path, frames)
        bad = [r for r in pcap.dissect_frames(path) if not pcap.fcs_good(r)]
        if bad:
            errors.append(f"tshark finds {len(bad)} MPDUs with a bad FCS")
        print(f"check: tshark dissected {len(frames)} MPDUs")
    return out


def check_sn_wrap(out_dir, name):
    """Every MSDU acknowledged once under its SN across the wrap, with the
    peer's losses retried and counted."""
    errors = []
    info, msdus = tf.tx_msdus(out_dir)
    peer = tf.addr_hex(info["peer"])
    ssn = int(info["ssn"])
    words = open(os.path.join(out_dir, "tb_info.txt")).read().split()
    dropped = {int(w) for w in words[words.index("drop") + 1:]}
    by_sn = {(ssn + i) % 4096: (cookie, body) for i, (_, _, cookie, body) in enumerate(msdus)}

    # What the peer took, and the losses it made
    seen = {}
    for index, hdr, data in _mpdus_at_peer(out_dir, peer, errors):
        if hdr.fc0 != fr.FC_QOS_DATA or hdr.ra != peer:
            continue
        if hdr.sn not in by_sn:
            errors.append(f"PSDU {index}: SN {hdr.sn} was never queued")
            continue
        if data[hdr.header_len:-fr.FCS_LEN] != by_sn[hdr.sn][1]:
            errors.append(f"PSDU {index}: body of SN {hdr.sn} differs from its MSDU")
        seen.setdefault(hdr.sn, []).append((index, hdr.retry))
    drops = [int(f[1]) for kind, f in tf.phy_events(out_dir) if kind == "PEER_DROP"]
    if sorted(drops) != sorted(dropped):
        errors.append(f"the peer lost SNs {drops}, planned {sorted(dropped)}")
    for sn in by_sn:
        sends = seen.get(sn, [])
        want = 2 if sn in dropped else 1
        if len(sends) != want:
            errors.append(f"SN {sn} sent {len(sends)} times, model {want}")
        elif sn in dropped and not sends[1][1]:
            errors.append(f"retry of SN {sn} in PSDU {sends[1][0]} has Retry clear")
    first_index = min((sends[0][0] for sends in seen.values()), default=None)
    first_sns = [sn for sn, sends in seen.items() if sends[0][0] == first_index]
    print(f"check: {len(seen)} SNs at the peer, {len(first_sns)} in the first A-MPDU")

    # Completions: each MSDU once, acknowledged, with its retries
    cpls = _completions(out_dir)
    if len(cpls) != len(msdus):
        errors.append(f"{len(cpls)} completions, {len(msdus)} MSDUs queued")
    got = {}
    for c in cpls:
        got.setdefault(c["sn"], []).append(c)
    for sn, (cookie, _) in by_sn.items():
        entries = got.get(sn, [])
        if len(entries) != 1:
            errors.append(f"SN {sn}: {len(entries)} completions")
            continue
        c = entries[0]
        want_retries = 1 if sn in dropped else 0
        if c["cookie"] != cookie or c["status"] != 0 or c["retries"] != want_retries:
            errors.append(f"SN {sn}: completion cookie {c['cookie']:08x} status {c['status']} "
                          f"retries {c['retries']}, model {cookie:08x} 0 {want_retries}")
    return _report(name, errors)


def check_eof_pad(out_dir, name):
    """Every VHT PSDU: subframes up to the APEP length, then the model's EOF
    padding octet by octet up to the padded PSDU length."""
    errors = []
    info, msdus = tf.tx_msdus(out_dir)
    peer = tf.addr_hex(info["peer"])
    rate = at.Rate.unpack(int(info["rate"], 16))
    sent = [p for p in tf.tx_psdus(out_dir) if p.rate.fmt == at.FMT_VHT]
    if not sent:
        errors.append("no VHT PSDU sent")
    delivered = 0
    for psdu in sent:
        if psdu.rate != rate:
            errors.append(f"PSDU {psdu.index}: rate {psdu.rate}, want {rate}")
        want_len = at.psdu_padded(psdu.rate, psdu.apep)
        if psdu.psdu_length != want_len or len(psdu.data) != psdu.psdu_length:
            errors.append(f"PSDU {psdu.index}: length {psdu.psdu_length} ({len(psdu.data)} taken), "
                          f"model {want_len} for APEP {psdu.apep}")
            continue

        # Subframes fill the A-MPDU exactly
        pos = 0
        subframes = []
        while pos < psdu.apep:
            word = int.from_bytes(psdu.data[pos:pos + fr.DELIM_LEN], "little")
            length = fr.delimiter_length(word)
            if not fr.delimiter_good(word) or length == 0:
                errors.append(f"PSDU {psdu.index}: delimiter {word:08x} at {pos} inside the A-MPDU")
                break
            subframes.append((pos, word & 1, psdu.data[pos + fr.DELIM_LEN:pos + fr.DELIM_LEN + length]))
            pos += at.ampdu_subframe_len(length)
        if pos != psdu.apep:
            errors.append(f"PSDU {psdu.index}: subframes end at {pos}, APEP {psdu.apep}")
            continue
        for start, eof, mpdu in subframes:
            if eof != (len(subframes) == 1):
                errors.append(f"PSDU {psdu.index}: EOF {eof} on the subframe at {start} of {len(subframes)}")
            if not fr.fcs_ok(mpdu):
                errors.append(f"PSDU {psdu.index}: MPDU at {start} has a bad FCS")
            pad = psdu.data[start + fr.DELIM_LEN + len(mpdu):start + at.ampdu_subframe_len(len(mpdu))]
            if any(pad):
                errors.append(f"PSDU {psdu.index}: nonzero subframe padding after the MPDU at {start}")
        delivered += len(subframes)

        # EOF padding octet by octet
        want = fr.eof_pad(psdu.apep, psdu.psdu_length)
        got = psdu.data[psdu.apep:]
        if got != want:
            first = next(k for k in range(len(want)) if got[k] != want[k])
            errors.append(f"PSDU {psdu.index}: EOF padding differs at octet {psdu.apep + first}: "
                          f"got {got[first:first + 8].hex()}, model {want[first:first + 8].hex()}")
        print(f"check: PSDU {psdu.index}: {len(subframes)} MPDUs, APEP {psdu.apep}, "
              f"{psdu.psdu_length - psdu.apep} octets of EOF padding")
    _mpdus_at_peer(out_dir, peer, errors)
    if delivered != len(msdus):
        errors.append(f"{delivered} MPDUs sent, {len(msdus)} MSDUs queued")
    cpls = _completions(out_dir)
    if [c["status"] for c in cpls] != [0] * len(msdus):
        errors.append(f"completion statuses {[c['status'] for c in cpls]}")
    return _report(name, errors)
