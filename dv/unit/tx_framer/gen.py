#!/usr/bin/env python3
"""Write framer test vectors: staging contents, plans and control frames."""

import json
import random
import sys
from pathlib import Path

from scapy.layers.dot11 import Dot11, Dot11QoS

STG_BLOCKS = 512
BLOCK_BYTES = 256
WORD_BYTES = 8

FMT_NON_HT = 0
FMT_VHT = 2

STATE_STAGED = 0
STATE_LATE = 1
STATE_FAILED = 2
TXS_FETCH_ERROR = 3
TXS_KEY_REPLACED = 4

CTRL_KINDS = {"ack": 0, "cts": 1, "ba": 2, "rts": 3, "bar": 4}

# A PHY that pulls each symbol in one burst, from one symbol before it starts on air: cycles
# from the start to the first pull, words a symbol and cycles a symbol. VHT takes the shortest
# preamble (40 us) at the large build's peak rate, 1,560 octets in a 3.6 us symbol, and non-HT
# 20 us and 27 octets in a 4 us symbol at 54 Mb/s.
VHT_PEAK_SYMBOLS = (40 * 320 - 1152, 195, 1152)
NONHT_PEAK_SYMBOLS = (20 * 320 - 1280, 4, 1280)
CTRL_SRC_CA = 0
CTRL_SRC_RSP = 1

OWN = "02:00:00:00:00:01"
PEER = "02:00:00:00:00:42"
BSSID = "02:00:00:00:00:01"

rng = random.Random(20261)


def mac_int(text):
    return int.from_bytes(bytes.fromhex(text.replace(":", "")), "little")


class Writer:
    def __init__(self):
        self.lines = []
        self.cases = []
        self.free = list(range(STG_BLOCKS))

    def stage(self, octets):
        """Place octets in a fresh block chain and return its first block."""
        words = (len(octets) + WORD_BYTES - 1) // WORD_BYTES
        nblocks = (words * WORD_BYTES + BLOCK_BYTES - 1) // BLOCK_BYTES
        blocks = rng.sample(self.free, nblocks)
        for b in blocks:
            self.free.remove(b)
        # Fill the unused tail of the last word with noise, which the framer must clear
        padded = octets + bytes(rng.randrange(256) for _ in range(words * WORD_BYTES - len(octets)))
        for w in range(words):
            block = blocks[w // 32]
            addr = block * 32 + (w % 32)
            value = int.from_bytes(padded[w * 8:(w + 1) * 8], "little")
            self.lines.append(f"STG {addr} {value:016x} 0")
        for a, b in zip(blocks, blocks[1:]):
            self.lines.append(f"LINK {a} {b}")
        return blocks

    def mark_uncorrectable(self, blocks, word):
        block = blocks[word // 32]
        addr = block * 32 + (word % 32)
        for i in range(len(self.lines) - 1, -1, -1):
            parts = self.lines[i].split()
            if parts[0] == "STG" and int(parts[1]) == addr:
                self.lines[i] = f"STG {addr} {parts[2]} 1"
                break

    def release_all(self):
        self.free = list(range(STG_BLOCKS))


def data_mpdu(sn, body_len, tid=5):
    hdr = Dot11(type=2, subtype=8, ID=0, addr1=PEER, addr2=OWN, addr3=BSSID, SC=sn << 4)
    frame = hdr / Dot11QoS(TID=tid)
    body = bytes([0xAA, 0xAA, 0x03, 0, 0, 0, 0x08, 0x00])
    body += bytes(rng.randrange(256) for _ in range(max(0, body_len - len(body))))
    return bytes(frame) + body[:body_len]


def mgmt_mpdu(sn, body_len):
    hdr = Dot11(type=0, subtype=13, ID=0, addr1=PEER, addr2=OWN, addr3=BSSID, SC=sn << 4)
    return bytes(hdr) + bytes(rng.randrange(256) for _ in range(body_len))


def plan_case(w, fmt, mpdus, extra, name, duration=None, ac=1, session=3):
    """mpdus: list of dicts with octets (no FCS), state, retry, unc_word, status."""
    duration = rng.randrange(40, 5000) if duration is None else duration
    if fmt == FMT_VHT:
        psdu = sum(4 + len(m["octets"]) + 4 + (-(len(m["octets"]) + 4) % 4) for m in mpdus) + extra
    else:
        psdu = len(mpdus[0]["octets"]) + 4
    w.lines.append(f"PLAN {fmt} {psdu} {duration} {len(mpdus)} {ac} {session}")
    for m in mpdus:
        blocks = w.stage(m["octets"]) if m["state"] != STATE_FAILED else [rng.randrange(STG_BLOCKS)]
        if m.get("unc_word") is not None:
            w.mark_uncorrectable(blocks, m["unc_word"])
        m["blocks"] = blocks if m["state"] == STATE_STAGED else []
        length = len(m["octets"]) + 4
        w.lines.append(f"MPDU {m['state']} {m['sn']} {length} {int(m['retry'])} {blocks[0]} "
                       f"{m.get('status', 0)}")
    # A non-HT frame that is not staged whole has no delimiters to stand in for it, so its
    # PPDU is never started and only its end is reported, as withdrawn
    unstarted = fmt == FMT_NON_HT and mpdus[0]["state"] != STATE_STAGED
    return {"type": "plan", "name": name, "fmt": fmt, "psdu": psdu, "duration": duration,
            "session": session, "withdrawn": unstarted,
            "mpdus": [{"octets": m["octets"].hex(), "state": m["state"], "sn": m["sn"],
                       "retry": m["retry"], "unc": m.get("unc_word") is not None,
                       "status": m.get("status", 0), "blocks": m["blocks"]} for m in mpdus]}


def ctrl_case(w, kind, src, name):
    dur = rng.randrange(0, 32768)
    tid = rng.randrange(8)
    ssn = rng.randrange(4096)
    bitmap = rng.getrandbits(64)
    w.lines.append(f"CTRL {src} {CTRL_KINDS[kind]} {dur} {mac_int(PEER):012x} {mac_int(OWN):012x} "
                   f"{tid} {ssn} {bitmap:016x}")
    return {"type": "ctrl", "name": name, "kind": kind, "src": src, "duration": dur,
            "ra": PEER, "ta": OWN, "tid": tid, "ssn": ssn, "bitmap": bitmap}


def group(w, items, simultaneous=False, late=False, busy=None, symbols=None):
    if symbols is not None:
        w.lines.append("SYMBOLS {} {} {}".format(*symbols))
    if late:
        w.lines.append("LATE")
        for item in items:
            item["withdrawn"] = True
    if busy is not None:
        w.lines.append(f"BUSY {busy}")
        for item in items:
            item["withdrawn"] = True
            item["requeued"] = True
    w.lines.append(f"GO {len(items)} {int(simultaneous)}")
    w.cases.append({"simultaneous": simultaneous, "items": items})
    w.release_all()


def mpdu(sn, body_len, state=STATE_STAGED, retry=False, unc_word=None, status=0):
    return {"octets": data_mpdu(sn, body_len), "state": state, "sn": sn, "retry": retry,
            "unc_word": unc_word, "status": status}


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    w = Writer()

    print("gen: directed A-MPDUs")
    # Every tail length and pad, chains over several blocks, EOF padding with a partial dword
    group(w, [plan_case(w, FMT_VHT, [mpdu(100 + i, n) for i, n in
                                     enumerate([30, 31, 32, 33, 34, 35, 36, 37, 600, 1504])],
                        13, "vht_tails_eof")])
    group(w, [plan_case(w, FMT_VHT, [mpdu(7, 1600, retry=True)], 27, "vht_single_eof")])
    group(w, [plan_case(w, FMT_VHT, [mpdu(200, 300), mpdu(201, 700, state=STATE_LATE),
                                     mpdu(202, 41),
                                     mpdu(203, 90, state=STATE_FAILED, status=TXS_FETCH_ERROR),
                                     mpdu(204, 500)], 8, "vht_late_failed")])
    group(w, [plan_case(w, FMT_VHT, [mpdu(300, 200), mpdu(301, 900, unc_word=40),
                                     mpdu(302, 77)], 0, "vht_uncorrectable")])
    group(w, [plan_case(w, FMT_VHT, [mpdu(4095, 1500), mpdu(0, 1500, retry=True)], 4,
                        "vht_sn_wrap")])

    print("gen: non-HT single MPDUs")
    mg = {"octets": mgmt_mpdu(55, 61), "state": STATE_STAGED, "sn": 55, "retry": False}
    group(w, [plan_case(w, FMT_NON_HT, [mg], 0, "nonht_mgmt")])
    qd = mpdu(56, 1500)
    group(w, [plan_case(w, FMT_NON_HT, [qd], 0, "nonht_data")])

    print("gen: control frames")
    for kind in ["ack", "cts", "rts", "bar", "ba"]:
        src = CTRL_SRC_RSP if kind in ("ack", "cts", "ba") else CTRL_SRC_CA
        group(w, [ctrl_case(w, kind, src, f"ctrl_{kind}")])

    print("gen: control frames withdrawn while the PHY holds off")
    group(w, [ctrl_case(w, "ba", CTRL_SRC_RSP, "late_ba")], late=True)
    group(w, [ctrl_case(w, "rts", CTRL_SRC_CA, "late_rts")], late=True)
    group(w, [ctrl_case(w, "ack", CTRL_SRC_RSP, "after_late_ack")])

    print("gen: response ahead of a waiting start")
    items = [plan_case(w, FMT_VHT, [mpdu(400, 120), mpdu(401, 64)], 4, "prio_plan"),
             ctrl_case(w, "rts", CTRL_SRC_CA, "prio_rts"),
             ctrl_case(w, "ba", CTRL_SRC_RSP, "prio_ba")]
    group(w, items, simultaneous=True)

    print("gen: random A-MPDUs")
    for n in range(100):
        count = rng.randrange(1, 12)
        sn0 = rng.randrange(4096)
        ms = []
        for i in range(count):
            state = rng.choices([STATE_STAGED, STATE_LATE, STATE_FAILED], [8, 1, 1])[0]
            body = rng.choice([rng.randrange(1, 64), rng.randrange(64, 1600),
                               rng.randrange(1600, 7900)])
            unc = None
            words = (26 + body + 7) // 8
            if state == STATE_STAGED and rng.random() < 0.1:
                unc = rng.randrange(words)
            status = rng.choice([TXS_FETCH_ERROR, TXS_KEY_REPLACED]) if state == STATE_FAILED else 0
            ms.append(mpdu((sn0 + i) % 4096, body, state, rng.random() < 0.3, unc, status))
        extra = rng.choice([0, 1, 2, 3, 4, 5, 11, 64, 301])
        group(w, [plan_case(w, FMT_VHT, ms, extra, f"random_{n}")])

    print("gen: non-HT frames that fail their staging or key checks")
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(57, 300, STATE_LATE)], 0, "nonht_key_late")])
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(58, 900, STATE_FAILED, status=TXS_FETCH_ERROR)], 0,
                        "nonht_fetch_error", ac=0, session=2)])
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(59, 64, STATE_FAILED, status=TXS_KEY_REPLACED)],
                        0, "nonht_key_replaced")])
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(60, 700)], 0, "nonht_after_unstarted")])
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(61, 200, STATE_LATE)], 0, "nonht_unstarted_sim"),
              ctrl_case(w, "ack", CTRL_SRC_RSP, "nonht_unstarted_ack")], simultaneous=True)

    print("gen: non-HT starts given back for a medium busy after the win")
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(62, 400)], 0, "nonht_busy_before")], busy=1)
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(62, 400)], 0, "nonht_after_busy_before")])
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(63, 90)], 0, "nonht_busy_at_take")], busy=0)
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(63, 90)], 0, "nonht_after_busy_at_take")])
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(64, 300, STATE_LATE)], 0, "nonht_busy_unstaged")],
          busy=0)
    w.cases[-1]["items"][0]["requeued"] = False

    print("gen: a PHY that pulls each symbol in one burst")
    # 64-octet MSDUs without A-MSDU, the shortest MPDUs of every tail length, then every size
    # with late and failed MPDUs among them
    group(w, [plan_case(w, FMT_VHT, [mpdu(1000 + i, 64) for i in range(64)], 300,
                        "symbols_64")], symbols=VHT_PEAK_SYMBOLS)
    group(w, [plan_case(w, FMT_VHT, [mpdu(1100 + i, 1 + i % 40) for i in range(120)], 57,
                        "symbols_tiny")], symbols=VHT_PEAK_SYMBOLS)
    for n in range(6):
        ms = []
        for i in range(rng.randrange(4, 14)):
            state = rng.choices([STATE_STAGED, STATE_LATE, STATE_FAILED], [8, 1, 1])[0]
            body = rng.choice([rng.randrange(1, 64), 64, rng.randrange(64, 1600),
                               rng.randrange(1600, 4000)])
            status = TXS_FETCH_ERROR if state == STATE_FAILED else 0
            ms.append(mpdu((1300 + 16 * n + i) % 4096, body, state, False, None, status))
        group(w, [plan_case(w, FMT_VHT, ms, rng.choice([0, 3, 301, 1999]), f"symbols_mix_{n}")],
              symbols=VHT_PEAK_SYMBOLS)
    group(w, [plan_case(w, FMT_NON_HT, [mpdu(1400, 1500)], 0, "symbols_nonht")],
          symbols=NONHT_PEAK_SYMBOLS)

    (out / "cmds.txt").write_text("\n".join(w.lines + ["END"]) + "\n")
    (out / "cases.json").write_text(json.dumps(w.cases, indent=1))
    print(f"gen: {len(w.cases)} groups, {len(w.lines)} lines")


if __name__ == "__main__":
    main()
