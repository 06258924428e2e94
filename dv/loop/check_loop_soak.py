#!/usr/bin/env python3
"""Check a loopback run: delivery of every MSDU and the resync rate."""

import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

from dv.model import crypto  # noqa: E402
from dv.model import frames as fr  # noqa: E402

HOSTS = {"ap": 0, "client": 1}
LINK_SENDER = {"down": "ap", "up": "client"}
PEER = {"ap": "client", "client": "ap"}
TX_BUF_BASE = 0x0200_0000
MSDU_STRIDE = 0x200
SIFS_CYC = 5120
RESYNC_TARGET = 0.99
TXS = {0: "ok", 1: "retry limit", 2: "lifetime", 3: "fetch error", 4: "key replaced",
       5: "ecc", 6: "too long", 7: "group sent"}
RXS_OK = 0
RXS_FLUSHED = 5
CIPHERS = {0: crypto.CCMP_128, 1: crypto.GCMP_256}
CIPHER_NAMES = {crypto.CCMP_128: "CCMP-128", crypto.GCMP_256: "GCMP-256"}


def body_octet(host, session, index, k):
    if k == 0:
        return host
    if k == 1:
        return session
    if k == 2:
        return (index >> 8) & 0xFF
    if k == 3:
        return index & 0xFF
    return (index * 29 + session * 71 + host * 113 + k * 11 + ((k * k) >> 5)) & 0xFF


def expected_body(host, session, index, length):
    return bytes(body_octet(host, session, index, k) for k in range(length))


class Run:
    def __init__(self, path):
        self.info = {}
        self.msdus = {h: {} for h in HOSTS}
        self.ppdus = {link: [] for link in LINK_SENDER}
        self.corrupt = defaultdict(list)
        self.cut = set()
        self.early = {link: [] for link in LINK_SENDER}
        self.same_slot = {link: [] for link in LINK_SENDER}
        self.tx_cpls = {h: [] for h in HOSTS}
        self.rx_cpls = {h: [] for h in HOSTS}
        self.slverr = {h: [] for h in HOSTS}
        self.counters = {}
        self.keys = {h: {} for h in HOSTS}
        self.tb_errors = []
        self.end = None
        with open(path) as f:
            for line in f:
                self.take(line.split())

    def take(self, p):
        if not p:
            return
        kind = p[0]
        if kind == "INFO":
            self.info = dict(zip(p[1::2], p[2::2]))
        elif kind == "MSDU":
            self.msdus[p[1]][(int(p[2]), int(p[3]))] = int(p[4])
        elif kind == "PPDU":
            data = bytes.fromhex(p[11]) if len(p) > 11 else b""
            self.ppdus[p[1]].append(dict(
                id=int(p[2]), request=int(p[3]), preamble=int(p[4]), end=int(p[5]),
                rate=int(p[6], 16), apep=int(p[7]), length=int(p[8]), sifs=p[9] == "1",
                heard=p[10] == "1", data=data))
        elif kind == "CORRUPT":
            self.corrupt[(p[1], int(p[2]))].append((p[3], int(p[4]), int(p[5])))
        elif kind == "CUT":
            self.cut.add((p[1], int(p[2])))
        elif kind == "EARLY":
            self.early[p[1]].append((int(p[2]), int(p[3]), int(p[4])))
        elif kind == "SAMESLOT":
            self.same_slot[p[1]].append((int(p[2]), int(p[3])))
        elif kind == "TXCPL":
            self.tx_cpls[p[1]].append(dict(cycle=int(p[2]), cookie=int(p[3], 16), sn=int(p[4]),
                                           status=int(p[5]), retries=int(p[6])))
        elif kind == "RXCPL":
            self.rx_cpls[p[1]].append(dict(
                cycle=int(p[2]), status=int(p[3]), in_session=int(p[4]), tid=int(p[5]),
                sn=int(p[6]), length=int(p[7]), buf=int(p[8]),
                data=None if p[9] == "-" else bytes.fromhex(p[9])))
        elif kind == "SLVERR":
            host = p[1].replace("_mem", "")
            self.slverr[host].append((int(p[2]), int(p[3], 16)))
        elif kind == "KEY":
            cipher = CIPHERS[int(p[4])]
            key = int(p[5], 16).to_bytes(32, "little")[:crypto.KEY_LEN[cipher]]
            self.keys[p[1]][int(p[3])] = (cipher, key)
        elif kind == "COUNTERS":
            self.counters[p[1]] = [int(v) for v in p[2:]]
        elif kind == "ERROR":
            self.tb_errors.append(" ".join(p[1:]))
        elif kind == "END":
            self.end = int(p[1])


def is_vht(rate):
    return (rate >> 12) & 3 == 2


def air_copy(run, link, ppdu):
    data = bytearray(ppdu["data"])
    for kind, offset, bit in run.corrupt.get((link, ppdu["id"]), []):
        if kind == "DELIM":
            data[offset + bit // 8] ^= 1 << (bit % 8)
        else:
            data[offset] ^= 1 << bit
    return bytes(data)


def find_response(run, link, ppdu):
    """The reverse link's PPDU that starts SIFS after this one, if any."""
    reverse = "up" if link == "down" else "down"
    for other in run.ppdus[reverse]:
        if other["sifs"] and other["request"] > ppdu["preamble"] and \
                ppdu["end"] <= other["preamble"] <= ppdu["end"] + SIFS_CYC + 8:
            return other
        if other["preamble"] > ppdu["end"] + SIFS_CYC + 8:
            break
    return None


def check_protected(run, link, ppdu, mpdu, air):
    """Decrypt one protected MPDU as sent with the sender's key of its key ID, and
    compare the plaintext with the MSDU queued. Returns an error text or None."""
    sender = LINK_SENDER[link]
    where = f"{link} PPDU {ppdu['id']}: MPDU at {mpdu.offset}"
    frame = mpdu.data[:-4]
    hdr = fr.parse_header(frame)
    pn, key_id = crypto.parse_security_header(frame[hdr.header_len:hdr.header_len + 8])
    if key_id not in run.keys[sender]:
        return f"{where}: key ID {key_id} has no key at {sender}"
    cipher, key = run.keys[sender][key_id]
    try:
        _, _, body = crypto.unprotect(cipher, key, frame, hdr.header_len)
    except crypto.InvalidTag:
        return f"{where}: {CIPHER_NAMES[cipher]} MIC does not match"
    key_msdu = (body[1], body[2] << 8 | body[3]) if len(body) >= 4 else None
    queued = run.msdus[sender]
    if key_msdu not in queued or body != expected_body(HOSTS[sender], key_msdu[0], key_msdu[1],
                                                       queued[key_msdu]):
        return f"{where}: plaintext does not match a queued MSDU"
    first = air.setdefault((link, hdr.tid, hdr.sn), (pn, key_id))
    if first != (pn, key_id):
        return f"{where}: TID {hdr.tid} SN {hdr.sn} sent again with PN {pn}, first PN {first[0]}"
    air["count", CIPHER_NAMES[cipher]] = air.get(("count", CIPHER_NAMES[cipher]), 0) + 1
    return None


def check_psdus(run, errors):
    """Sent PSDUs are well formed, protected payloads decrypt to their MSDUs,
    and resync is judged after each corrupted delimiter."""
    cases = []
    air = {}
    for link, ppdus in run.ppdus.items():
        for ppdu in ppdus:
            if not is_vht(ppdu["rate"]):
                continue
            parsed = fr.parse_psdu(ppdu["data"])
            if parsed.bad_delimiters:
                errors.append(f"{link} PPDU {ppdu['id']}: {parsed.bad_delimiters} bad delimiters as sent")
            for m in parsed.mpdus:
                if not m.fcs_ok:
                    errors.append(f"{link} PPDU {ppdu['id']}: MPDU at {m.offset} sent with a bad FCS")
                elif m.data[0] == fr.FC_QOS_DATA and m.data[1] & fr.FLAG_PROTECTED:
                    problem = check_protected(run, link, ppdu, m, air)
                    if problem:
                        errors.append(problem)
            for kind, offset, _ in run.corrupt.get((link, ppdu["id"]), []):
                if kind != "DELIM":
                    continue
                later = [m for m in parsed.mpdus if m.offset > offset]
                if not later:
                    cases.append(dict(link=link, ppdu=ppdu["id"], offset=offset, target=None,
                                      result="no MPDU follows"))
                    continue
                target = later[0]
                hdr = fr.parse_header(target.data)
                case = dict(link=link, ppdu=ppdu["id"], offset=offset, target=target.offset,
                            tid=hdr.tid, sn=hdr.sn)
                if not ppdu["heard"] or (link, ppdu["id"]) in run.cut:
                    case["result"] = "not heard"
                    cases.append(case)
                    continue
                response = find_response(run, link, ppdu)
                if response is None or len(response["data"]) != 32 or response["data"][0] != fr.FC_BA:
                    case["result"] = "miss"
                    case["cause"] = "no block ack answered the PPDU"
                else:
                    _, _, tid, ssn, bitmap = fr.block_ack_fields(response["data"])
                    offset_sn = (hdr.sn - ssn) % 4096
                    if tid != hdr.tid:
                        case["result"] = "miss"
                        case["cause"] = f"block ack for TID {tid}"
                    elif offset_sn >= 2048:
                        # An SN below the window is old and never acknowledged, so the block
                        # ack cannot show whether it was received
                        case["result"] = "old SN"
                    elif offset_sn >= 64:
                        case["result"] = "miss"
                        case["cause"] = f"SN {hdr.sn} beyond the block ack window at {ssn}"
                    elif bitmap >> offset_sn & 1:
                        case["result"] = "hit"
                    elif not any(bitmap >> ((fr.parse_header(m.data).sn - ssn) % 4096) & 1
                                 for m in parsed.mpdus if (fr.parse_header(m.data).sn - ssn) % 4096 < 64):
                        # The block ack takes none of the PPDU's MPDUs, so it tells nothing of the resync
                        case["result"] = "none acknowledged"
                    else:
                        case["result"] = "miss"
                        case["cause"] = f"bit {offset_sn} clear in the block ack at SSN {ssn}"
                cases.append(case)
    for (tag, name), count in sorted((k, v) for k, v in air.items() if k[0] == "count"):
        print(f"check: {count} {name} MPDUs on air decrypted by the reference and matched")
    return cases


def check_delivery(run, errors, notes):
    """Every MSDU delivered once and in order, or reported dropped."""
    summary = {}
    for sender in HOSTS:
        receiver = PEER[sender]
        host_id = HOSTS[sender]
        queued = run.msdus[sender]
        status = {}
        cpl_cycle = {}
        cpl_sn = {}
        for cpl in run.tx_cpls[sender]:
            key = ((cpl["cookie"] >> 16) & 0xFFF, cpl["cookie"] & 0xFFFF)
            if cpl["cookie"] >> 28 != host_id or key not in queued:
                errors.append(f"{sender}: completion for unknown cookie {cpl['cookie']:08x}")
                continue
            if key in status:
                errors.append(f"{sender}: second completion for MSDU {key}")
                continue
            status[key] = cpl["status"]
            cpl_cycle[key] = cpl["cycle"]
            cpl_sn[key] = cpl["sn"]

        delivered = {}
        last_index = {}
        tally = defaultdict(int)
        for cpl in run.rx_cpls[receiver]:
            if cpl["status"] == RXS_FLUSHED:
                continue
            if cpl["status"] != RXS_OK:
                notes.append(f"{receiver}: receive completion status {cpl['status']} for TID {cpl['tid']} SN {cpl['sn']}")
                continue
            frame = cpl["data"]
            where = f"{receiver}: delivery of TID {cpl['tid']} SN {cpl['sn']} at cycle {cpl['cycle']}"
            if frame is None or len(frame) != cpl["length"] + 4:
                errors.append(f"{where}: buffer length does not match the completion")
                tally["corrupted"] += 1
                continue
            # A decrypted MPDU is written as its header and plaintext, without the FCS
            protected = bool(frame[1] & fr.FLAG_PROTECTED)
            if protected:
                frame = frame[:cpl["length"]]
            elif not fr.fcs_ok(frame):
                errors.append(f"{where}: FCS of the delivered MPDU is bad")
                tally["corrupted"] += 1
                continue
            hdr = fr.parse_header(frame)
            if frame[0] != fr.FC_QOS_DATA or hdr.tid != cpl["tid"] or hdr.sn != cpl["sn"]:
                errors.append(f"{where}: header does not match the completion")
                tally["corrupted"] += 1
                continue
            body = frame[hdr.header_len:] if protected else frame[hdr.header_len:-4]
            tally["protected" if protected else "plain"] += 1
            if len(body) < 4 or body[0] != host_id:
                errors.append(f"{where}: body does not come from {sender}")
                continue
            key = (body[1], body[2] << 8 | body[3])
            if key not in queued:
                errors.append(f"{where}: MSDU {key} was never queued")
                tally["corrupted"] += 1
                continue
            want = expected_body(host_id, key[0], key[1], queued[key])
            if body != want:
                errors.append(f"{where}: MSDU {key} corrupted")
                tally["corrupted"] += 1
                tally["corrupted octets"] += abs(len(body) - len(want)) + sum(
                    1 for a, b in zip(body, want) if a != b)
                continue
            if key[0] != hdr.tid:
                errors.append(f"{where}: MSDU {key} delivered on TID {hdr.tid}")
            if key in delivered:
                errors.append(f"{where}: MSDU {key} delivered twice")
                tally["duplicates"] += 1
                continue
            if key[0] in last_index and key[1] <= last_index[key[0]]:
                errors.append(f"{where}: MSDU {key} out of order after index {last_index[key[0]]}")
                tally["out of order"] += 1
            last_index[key[0]] = key[1]
            delivered[key] = cpl["cycle"]
            if key in cpl_sn and cpl_sn[key] != hdr.sn:
                errors.append(f"{where}: MSDU {key} completed at the sender with SN {cpl_sn[key]}")

        counts = defaultdict(int)
        for key in queued:
            if key not in status:
                errors.append(f"{sender}: MSDU {key} never completed")
                tally["unaccounted"] += 1
                continue
            counts[TXS.get(status[key], str(status[key]))] += 1
            if status[key] == 0 and key not in delivered:
                errors.append(f"{sender}: MSDU {key} acknowledged (SN {cpl_sn[key]}) but never delivered")
                tally["unaccounted"] += 1
            elif status[key] != 0 and key in delivered:
                text = (f"{sender}: MSDU {key} (SN {cpl_sn[key]}) reported {TXS.get(status[key])} "
                        f"at cycle {cpl_cycle[key]} and delivered at cycle {delivered[key]}")
                if delivered[key] > cpl_cycle[key]:
                    errors.append(text + ", after the drop")
                else:
                    notes.append(text)
            elif status[key] not in (0, 1, 2, 3):
                errors.append(f"{sender}: MSDU {key} completed with status {status[key]}")

        for _, addr in run.slverr[sender]:
            if addr < TX_BUF_BASE:
                continue
            slot = (addr - TX_BUF_BASE) // MSDU_STRIDE
            key = (slot // 512, slot % 512)
            if key in status and status[key] != 3:
                notes.append(f"{sender}: buffer read of MSDU {key} answered SLVERR, completed {TXS.get(status[key])}")
        dropped = {name: n for name, n in counts.items() if name != "ok"}
        in_order = len(delivered) - tally["out of order"]
        print(f"check: {sender} to {receiver}: {len(queued)} MSDUs queued, {in_order} delivered once "
              f"and in order ({tally['protected']} decrypted, {tally['plain']} plaintext), "
              f"{sum(dropped.values())} reported dropped {dropped}, {tally['unaccounted']} unaccounted, "
              f"{tally['duplicates']} duplicates, {tally['out of order']} out of order, "
              f"{tally['corrupted']} corrupted ({tally['corrupted octets']} octets)")
        summary[sender] = (len(queued), len(delivered), dict(counts))
    return summary


def main(out_dir):
    path = os.path.join(out_dir, "loop_log.txt")
    if not os.path.exists(path):
        print(f"FAIL check_loop: no {path}")
        return 1
    run = Run(path)
    errors = [f"testbench: {e}" for e in run.tb_errors]
    notes = []
    if run.end is None:
        errors.append("the run log has no end")
    print(f"check: {run.info.get('mode')} run of {run.info.get('msdus')} MSDUs each way, "
          f"{sum(len(v) for v in run.ppdus.values())} PPDUs")

    cases = check_psdus(run, errors)
    summary = check_delivery(run, errors, notes)
    for sender, (queued, delivered, counts) in summary.items():
        print(f"check: {sender} to {PEER[sender]}: {queued} MSDUs queued, {delivered} delivered, "
              f"completions {counts}")
    for link, early in run.early.items():
        if early:
            print(f"check: {link}: {len(early)} PPDUs started sooner than SIFS plus two slots "
                  f"after the medium went idle (first at cycle {early[0][1]}, {early[0][2]} cycles)")
    for link, starts in run.same_slot.items():
        if starts:
            print(f"check: {link}: {len(starts)} starts requested in the cycle CCA rose, collisions "
                  f"in one slot (first at cycle {starts[0][1]})")

    counted = [c for c in cases if c["result"] in ("hit", "miss")]
    hits = sum(1 for c in counted if c["result"] == "hit")
    skipped = len(cases) - len(counted)
    if counted:
        rate = hits / len(counted)
        reasons = defaultdict(int)
        for c in cases:
            if c["result"] not in ("hit", "miss"):
                reasons[c["result"]] += 1
        print(f"check: resync {hits} of {len(counted)} corrupted delimiters, {100 * rate:.1f}% "
              f"(target {100 * RESYNC_TARGET:.0f}%), {skipped} not counted {dict(reasons)}")
        for c in counted:
            if c["result"] == "miss":
                print(f"check: resync miss: {c['link']} PPDU {c['ppdu']}, delimiter at PSDU offset "
                      f"{c['offset']}, next MPDU at {c['target']} (TID {c['tid']} SN {c['sn']}): {c['cause']}")
        if rate < RESYNC_TARGET:
            errors.append(f"resync rate {100 * rate:.1f}% below {100 * RESYNC_TARGET:.0f}%")
    elif run.info.get("mode") != "smoke":
        errors.append("no corrupted delimiter was counted")

    for n in notes[:50]:
        print(f"check: note: {n}")
    if len(notes) > 50:
        print(f"check: note: {len(notes) - 50} more notes")
    for e in errors[:100]:
        print(f"check: ERROR {e}")
    if len(errors) > 100:
        print(f"check: {len(errors) - 100} more errors")
    name = f"loop_{run.info.get('mode')}"
    if errors:
        print(f"FAIL {name}: {len(errors)} errors")
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else "."))
