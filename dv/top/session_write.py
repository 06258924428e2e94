"""Checks of session entry writes placed against granted exchanges

The testbench log names every setup of each session, every batch of MSDUs,
the cycle at which each round freed the medium and the cycle at which the
register port took each write. A calibration round with no write gives the
times of the exchange from the freed medium. Once the port has taken a write,
no PPDU with an MPDU of the earlier setup may have its start request rise, and
every MPDU the write finds held completes once with TXS_RETRY_LIMIT.
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import session_rewrite as sr  # noqa: E402
import tx_air as ta  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402

# An answer that ended this long before the take is merged before it
MERGE_MARGIN_CYC = 256
# The latest data request after a CTS or block ack, from its receive end
SIFS_REQUEST_CYC = 640
# A take this close before a start request is counted as landing just before it
NEAR_CYC = 12


class Log:
    def __init__(self, out_dir):
        self.setups = {}
        self.posts = []
        self.frees = {}
        self.places = {}
        self.writes = []
        self.cal = {}
        with open(os.path.join(out_dir, "swrite.txt")) as f:
            for line in f:
                p = line.split()
                if not p:
                    continue
                if p[0] == "SETUP":
                    self.setups[int(p[1])] = (int(p[2]), int(p[3]))
                elif p[0] == "POST":
                    self.posts.append(tuple(int(v) for v in p[1:6]))
                elif p[0] == "FREE":
                    self.frees[int(p[1])] = int(p[2])
                elif p[0] == "PLACE":
                    self.places[int(p[1])] = (p[3], int(p[4]), int(p[5]), int(p[6]))
                elif p[0] == "WRITE":
                    self.writes.append({"round": int(p[1]), "session": int(p[2]),
                                        "ssn": int(p[3]), "take": int(p[4]),
                                        "done": int(p[5]), "miss": int(p[6])})
                elif p[0] == "CAL":
                    self.cal[(p[1].replace("SWRITE_AT_", ""), int(p[2]))] = int(p[3])
        if not self.setups:
            raise ValueError("swrite.txt has no SETUP line")

    def round_of(self, c):
        """Round whose freed medium is the last at or before cycle c."""
        best = None
        for r, at in self.frees.items():
            if at <= c and (best is None or at > self.frees[best]):
                best = r
        return best

    def predicted(self, r, name, index):
        if (name, index) not in self.cal or r not in self.frees:
            return None
        return self.frees[r] + self.cal[(name, index)]


def place_name(kind, log, w):
    """Which part of the exchange a take landed in, against the calibrated times."""
    r, t = w["round"], w["take"]
    cal = {k: log.predicted(r, *k) for k in log.cal}

    def at(name, index):
        return cal.get((name, index))

    req0, end0, rxs0, rxe0, req1 = (at("REQ", 0), at("TXEND", 0), at("RXSTART", 0),
                                    at("RXEND", 0), at("REQ", 1))
    if None in (req0, end0, rxs0, rxe0, req1):
        return "unknown"
    if kind in ("rts", "txop"):
        if t < req0:
            return "before_first"
        if t < end0:
            return "first_air"
        if t < rxs0:
            return "answer_wait"
        if t < rxe0:
            return "answer_rx"
        if t < req1:
            return "after_answer"
        return "after_second"
    if t < req0 - NEAR_CYC:
        return "waiting"
    if t < req0:
        return "before_first"
    if t < req1 - NEAR_CYC:
        return "after_first"
    if t < req1:
        return "before_second"
    return "after_second"


def check(out_dir, name, kind, needed):
    report = ta.Report(name)
    try:
        log = Log(out_dir)
        words = ta.info_words(out_dir)
        sessions = int(ta.info_value(words, "sessions"))
        queued = ta.queued(out_dir)
        frames, psdus = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
        cpl_cycles = ta.completion_writes(out_dir)
        ends = sr.answers(out_dir)
        rxends = [int(f[0]) for k, f in ta.tf.phy_events(out_dir) if k == "RXEND"]
    except (OSError, ValueError, KeyError, IndexError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    tids = {s: log.setups[s][0] for s in log.setups}
    session_of_tid = {t: s for s, t in tids.items()}

    # Setups of each session: SSN, the take that started it and the take that ended it
    setups = {}
    for s in range(sessions):
        chain = [{"ssn": log.setups[s][1], "start": 0, "done": 0}]
        for w in log.writes:
            if w["session"] == s:
                chain[-1]["end"] = w["take"]
                chain[-1]["end_round"] = w["round"]
                chain.append({"ssn": w["ssn"], "start": w["take"], "done": w["done"]})
        setups[s] = chain

    # Posted MSDUs, each with the setup in force when it was posted
    msdu = {}
    for rnd, s, first, count, when in log.posts:
        earliest = max(i for i, st in enumerate(setups[s]) if st["done"] <= when)
        for i in range(first, first + count):
            cookie = 0xD000_0000 | (s << 16) | i
            msdu[cookie] = {"session": s, "index": i, "round": rnd, "earliest": earliest,
                            "setup": None, "sn": None, "sends": [], "cpl": []}
    for cookie in msdu:
        if cookie not in queued:
            report.error(f"cookie {cookie:08x} posted but not in the MSDU log")

    # Transmissions of every MSDU, by TID and body
    owner = {(m["tid"], m["body"]): c for c, m in queued.items()}
    mpdus_in = {}
    for f in frames:
        if f.hdr.fc0 == fr.FC_QOS_DATA:
            mpdus_in[f.psdu] = mpdus_in.get(f.psdu, 0) + 1
    for f in frames:
        if f.hdr.fc0 != fr.FC_QOS_DATA:
            continue
        cookie = owner.get((f.hdr.tid, f.body))
        if cookie is None or cookie not in msdu:
            report.error(f"PSDU {f.psdu}: TID {f.hdr.tid} SN {f.hdr.sn} carries a body of no "
                         f"posted MSDU")
            continue
        msdu[cookie]["sends"].append(f)
    for c in cpls:
        if c["cookie"] in msdu:
            msdu[c["cookie"]]["cpl"].append(c)
        else:
            report.error(f"completion in slot {c['slot']} of cookie {c['cookie']:08x}, never "
                         f"posted")

    # Give each MSDU its setup in ring order, from the SN it completed or went on air with.
    # An MSDU that had no SN when a write was taken moves to the new setup.
    for s in setups:
        next_sn = [st["ssn"] for st in setups[s]]
        last = 0
        for cookie in sorted(c for c in msdu if msdu[c]["session"] == s):
            m = msdu[cookie]
            sn = m["cpl"][0]["sn"] if m["cpl"] else (m["sends"][0].hdr.sn if m["sends"] else None)
            if sn is None:
                continue
            lo = max(m["earliest"], last)
            chosen = next((k for k in range(lo, len(setups[s]))
                           if sn == next_sn[k] % baseq.SN_MOD), None)
            if chosen is None:
                want = ", ".join(str(next_sn[k] % baseq.SN_MOD)
                                 for k in range(lo, min(lo + 2, len(setups[s]))))
                report.error(f"session {s} MSDU {m['index']} (round {m['round']}): SN {sn}, model "
                             f"the next SN of its setup or of a later one, in ring order ({want})")
                continue
            last = chosen
            m["setup"], m["sn"] = chosen, sn
            next_sn[chosen] += 1

    # Every MSDU against the take that ended its setup
    violations = {}
    outcome = {}
    for cookie, m in sorted(msdu.items()):
        if m["setup"] is None:
            if not m["cpl"]:
                report.error(f"session {m['session']} MSDU {m['index']} (round {m['round']}): "
                             f"never completed")
            continue
        s, k = m["session"], m["setup"]
        st = setups[s][k]
        end = st.get("end")
        what = f"session {s} MSDU {m['index']} (round {m['round']}, setup {k}, SN {m['sn']})"
        acked_at = None
        for f in m["sends"]:
            if f.hdr.sn != m["sn"]:
                report.error(f"{what}: sent with SN {f.hdr.sn} in PSDU {f.psdu}")
            if end is not None and f.request > end:
                violations.setdefault(st["end_round"], []).append(
                    f"PSDU {f.psdu} requested at cycle {f.request}, {f.request - end} cycles "
                    f"after the take, carries SN {f.hdr.sn}")
                report.error(f"{what}: PSDU {f.psdu} requested at cycle {f.request}, "
                             f"{f.request - end} cycles after the register port took the write "
                             f"at {end} that ended its setup")
            answer = ends.get(f.psdu)
            if answer is not None and sr.covers(answer, m["sn"], mpdus_in.get(f.psdu, 0) == 1):
                if acked_at is None:
                    acked_at = answer[0]
        if len(m["sends"]) > 1:
            report.error(f"{what}: sent {len(m['sends'])} times, the peer answers every PPDU "
                         f"and loses nothing")
        if end is None and not m["sends"]:
            report.error(f"{what}: never sent, and no write ended its setup")
        if len(m["cpl"]) != 1:
            report.error(f"{what}: {len(m['cpl'])} completions, model exactly 1")
            continue
        c = m["cpl"][0]
        if (c["sn"], c["ring"], c["msdus"]) != (m["sn"], 4 + s, 1):
            report.error(f"{what}: completion SN {c['sn']} ring {c['ring']} msdus {c['msdus']}, "
                         f"model SN {m['sn']} ring {4 + s} msdus 1")
        want_retries = min(max(len(m["sends"]) - 1, 0), 15)
        if c["retries"] != want_retries:
            report.error(f"{what}: retries {c['retries']}, model {want_retries} for "
                         f"{len(m['sends'])} transmissions")
        if end is None:
            allowed = (ta.TXS_OK,)
            why = "no write ended its setup and the peer answers every PPDU"
        elif acked_at is not None and acked_at < end - MERGE_MARGIN_CYC:
            allowed = (ta.TXS_OK,)
            why = f"acknowledged by an answer that ended at cycle {acked_at}"
        elif acked_at is not None and acked_at <= end:
            allowed = (ta.TXS_OK, ta.TXS_RETRY_LIMIT)
            why = "acknowledged just before the take"
        else:
            allowed = (ta.TXS_RETRY_LIMIT,)
            why = f"held when the register port took the write at cycle {end}"
        if c["status"] not in allowed:
            report.error(f"{what}: status {c['status']}, model "
                         f"{' or '.join(str(a) for a in allowed)} ({why})")
        written = min(cpl_cycles.get(c["slot"], [0]))
        if c["status"] == ta.TXS_RETRY_LIMIT and end is not None and written < end:
            report.error(f"{what}: completed TXS_RETRY_LIMIT at cycle {written}, before the take "
                         f"at {end}")
        outcome[cookie] = (c["status"], written)

    # No RTS or BlockAckReq for an earlier setup after its take
    for w in log.writes:
        nxt = log.frees.get(w["round"] + 1)
        for f in frames:
            if f.request <= w["take"] or (nxt is not None and f.request >= nxt):
                continue
            if f.hdr.fc0 == fr.FC_RTS and sessions == 1:
                violations.setdefault(w["round"], []).append(
                    f"RTS in PSDU {f.psdu} requested {f.request - w['take']} cycles after the take")
                report.error(f"round {w['round']}: RTS in PSDU {f.psdu} requested at cycle "
                             f"{f.request}, {f.request - w['take']} cycles after the take, with "
                             f"no MPDU of the new setup posted")
            if f.hdr.fc0 == fr.FC_BAR and session_of_tid.get(f.hdr.tid) == w["session"]:
                old = setups[w["session"]]
                if baseq.dist(f.hdr.sn, w["ssn"]) >= baseq.WIN_MAX:
                    report.error(f"round {w['round']}: BlockAckReq with SSN {f.hdr.sn} in PSDU "
                                 f"{f.psdu} after the take, outside the new setup at {w['ssn']}"
                                 f" ({len(old)} setups)")

    # Calibration: the exchange the sweep aims at
    first_round = [p for p in psdus if log.round_of(p.request_cycle) == 0]
    kinds = []
    for p in first_round:
        fs = [f for f in frames if f.psdu == p.index]
        kinds.append("RTS" if fs and fs[0].hdr.fc0 == fr.FC_RTS else
                     f"data x{sum(1 for f in fs if f.hdr.fc0 == fr.FC_QOS_DATA)}"
                     f"{' SIFS' if p.sifs_start else ''}")
    report.note(f"calibration round: {', '.join(kinds) or 'nothing'} on air; times from the "
                f"freed medium: " + ", ".join(f"{n} {i} +{v}" for (n, i), v in
                                              sorted(log.cal.items())))
    if kind == "rts" and kinds[:2] != ["RTS", "data x3 SIFS"]:
        report.error("calibration round: model an RTS and then the A-MPDU of 3 MPDUs SIFS after "
                     "the CTS")
    if kind == "txop" and kinds[:2] != ["data x3", "data x3 SIFS"]:
        report.error("calibration round: model an A-MPDU of 3 MPDUs and a TXOP continuation of "
                     "3 more SIFS after its block ack")
    if kind in ("rts", "txop") and len(rxends) and ("REQ", 1) in log.cal:
        gap = log.cal[("REQ", 1)] - log.cal.get(("RXEND", 0), 0)
        if not 0 < gap <= SIFS_REQUEST_CYC:
            report.error(f"calibration round: second request {gap} cycles after the first "
                         f"receive end, model within {SIFS_REQUEST_CYC}")

    # Each round: where the take landed, and what came of it
    reached = set()
    for w in log.writes:
        r = w["round"]
        place = place_name(kind, log, w)
        reached.add(place)
        free = log.frees[r]
        nxt = log.frees.get(r + 1, 1 << 62)
        seen = []
        for p in psdus:
            if free <= p.request_cycle < nxt:
                fs = [f for f in frames if f.psdu == p.index]
                label = "RTS" if fs and fs[0].hdr.fc0 == fr.FC_RTS else \
                    ("BAR" if fs and fs[0].hdr.fc0 == fr.FC_BAR else
                     "data " + "/".join(f"{f.hdr.tid}:{f.hdr.sn}" for f in fs
                                        if f.hdr.fc0 == fr.FC_QOS_DATA))
                seen.append(f"{label} req {p.request_cycle - w['take']:+d}")
        mine = [m for m in msdu.values() if m["session"] == w["session"] and
                m["setup"] is not None and
                setups[w["session"]][m["setup"]].get("end") == w["take"]]
        others = [m for m in msdu.values() if m["round"] == r and m["session"] != w["session"]]
        dropped = [outcome.get(0xD000_0000 | (m["session"] << 16) | m["index"]) for m in mine]
        drop_lat = [o[1] - w["take"] for o in dropped if o and o[0] == ta.TXS_RETRY_LIMIT]
        aim = log.places.get(r, ("?", 0, 0, 0))
        text = (f"round {r}: aimed {aim[0].replace('SWRITE_AT_', '')} {aim[1]} {aim[2]:+d}, "
                f"taken at +{w['take'] - free} ({place}); seen relative to the take: "
                f"{'; '.join(seen) or 'nothing'}; earlier setup: "
                f"{sum(1 for o in dropped if o and o[0] == ta.TXS_OK)} OK, {len(drop_lat)} "
                f"dropped{f' (completed {min(drop_lat)} to {max(drop_lat)} cycles after)' if drop_lat else ''}")
        if others:
            text += (f"; other session {sum(1 for m in others if len(m['cpl']) == 1 and m['cpl'][0]['status'] == ta.TXS_OK)}"
                     f" of {len(others)} OK")
        if r in violations:
            text += "; FAULT: " + "; ".join(violations[r])
        report.note(text)
    for place in needed:
        if place not in reached:
            report.error(f"no take landed at place '{place}', the sweep did not reach it")
    report.note(f"{len(msdu)} MSDUs, {len(log.writes)} writes, {len(psdus)} PSDUs, "
                f"{len(cpls)} completions, {len(violations)} rounds with a PPDU of an earlier "
                f"setup after the take")
    return report.finish()
