#!/usr/bin/env python3
"""Check a transmit session written again just before the start request of its staged A-MPDU

The run's log gives the calibration rounds, the cycle in which the register
port took each TBL_CMD write, and the setup in force when each batch of MSDUs
was posted. Expected SNs, statuses and retries follow from the interface
specification: a setup gives SNs from its SSN in ring order, the write
completes the MPDUs still held with TXS_RETRY_LIMIT, and no PPDU whose start
request rises after the write carries an MPDU of the earlier setup.
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402

NAME = "tx_session_write_start"
RING = 4
MAX_OFFSET = 12


class Write:
    def __init__(self, fields):
        (self.round, self.asked, self.posted, self.take, self.done, self.ssn, self.fall,
         self.predicted) = (int(f) for f in fields)

    @property
    def offset(self):
        return self.predicted - self.take


def read_log(out_dir):
    """(first SSN, calibrations, writes, MSDU index to (round, setup))."""
    ssn, cals, writes, posts = None, [], [], {}
    with open(os.path.join(out_dir, "write_start.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "SETUP":
                ssn = int(parts[1])
            elif parts[0] == "CAL":
                cals.append(tuple(int(p) for p in parts[1:4]))
            elif parts[0] == "WRITE":
                writes.append(Write(parts[1:9]))
            elif parts[0] == "POST":
                rnd, first, count, _, setup = (int(p) for p in parts[1:6])
                for i in range(first, first + count):
                    posts[i] = (rnd, setup)
    if ssn is None:
        raise ValueError("write_start.txt has no SETUP line")
    return ssn, cals, writes, posts


def check(out_dir):
    report = ta.Report(NAME)
    try:
        words = ta.info_words(out_dir)
        tid = int(ta.info_value(words, "tid"))
        posted = int(ta.info_value(words, "msdus"))
        hw_index = int(ta.info_value(words, "hw_index"))
        ssn0, cals, writes, posts = read_log(out_dir)
        queued = ta.queued(out_dir)
        frames, psdus = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
        cpl_cycles = ta.completion_writes(out_dir)
        peer_rx = ta.events(out_dir, "PEER_RX")
    except (OSError, ValueError, KeyError, IndexError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    # The lead from the idle medium to the start request, measured without a write
    leads = [request - fall for _, fall, request in cals]
    if len(leads) < 2:
        report.error(f"{len(leads)} calibration rounds, model at least 2")
        return report.finish()
    if len(set(leads)) != 1:
        report.error(f"start request {leads} cycles after the idle medium, not repeated")
    lead = leads[-1]
    report.note(f"start request {lead} cycles after the medium went idle in "
                f"{len(leads)} calibration rounds")
    for w in writes:
        if w.predicted != w.fall + lead:
            report.error(f"round {w.round}: predicted request {w.predicted}, the lead gives "
                         f"{w.fall + lead}")

    # Setups: SSN and the take that started each, then every MSDU's setup and SN
    setups = [(ssn0, None)] + [(w.ssn, w) for w in writes]
    ender = {s: writes[s] for s in range(len(writes))}
    by_index = {m["index"]: cookie for cookie, m in queued.items()}
    if sorted(by_index) != list(range(posted)) or sorted(posts) != list(range(posted)):
        report.error(f"{len(by_index)} MSDUs logged and {len(posts)} posted, the testbench "
                     f"counted {posted}")
    want_sn, setup_of, given = {}, {}, [0] * len(setups)
    for index in sorted(by_index):
        cookie = by_index[index]
        s = posts.get(index, (0, 0))[1]
        want_sn[cookie] = (setups[s][0] + given[s]) % baseq.SN_MOD
        setup_of[cookie] = s
        given[s] += 1

    # Every data MPDU against the take of the write that ended its setup
    sends = {}
    owner = ta.body_owner(queued)
    for f in frames:
        if f.hdr.fc0 != fr.FC_QOS_DATA:
            continue
        cookie = owner.get(f.body)
        if cookie is None or f.hdr.tid != tid:
            report.error(f"PSDU {f.psdu}: SN {f.hdr.sn} TID {f.hdr.tid} carries no queued MSDU")
            continue
        s = setup_of[cookie]
        index = queued[cookie]["index"]
        sends.setdefault(cookie, []).append(f)
        if f.hdr.sn != want_sn[cookie]:
            report.error(f"MSDU {index} (setup {s}): sent with SN {f.hdr.sn} in PSDU {f.psdu}, "
                         f"model {want_sn[cookie]}")
        start = setups[s][1]
        if start is not None and f.request <= start.take:
            report.error(f"MSDU {index} (setup {s}): PSDU {f.psdu} requested at cycle "
                         f"{f.request}, not after the take at {start.take} that started its setup")
        end = ender.get(s)
        if end is not None and f.request > end.take:
            report.error(f"MSDU {index} (setup {s}, SN {f.hdr.sn}): PSDU {f.psdu} requested at "
                         f"cycle {f.request}, {f.request - end.take} cycles after the register "
                         f"port took the write that ended its setup (round {end.round}, N "
                         f"{end.offset}), and the write had completed it as dropped")

    # Every MSDU completes exactly once, as its setup's fate gives
    by_cookie = {}
    for c in cpls:
        by_cookie.setdefault(c["cookie"], []).append(c)
    for cookie, entries in by_cookie.items():
        if cookie not in queued:
            report.error(f"{len(entries)} completions of cookie {cookie:08x}, never queued")
    outcome = {}
    for cookie, s in setup_of.items():
        index = queued[cookie]["index"]
        what = f"MSDU {index} (setup {s}, SN {want_sn[cookie]})"
        entries = by_cookie.get(cookie, [])
        mine = sends.get(cookie, [])
        if len(entries) != 1:
            report.error(f"{what}: {len(entries)} completions, model exactly 1")
            continue
        c = entries[0]
        end = ender.get(s)
        held = end is not None and end.round == posts[index][0]
        if (c["sn"], c["ring"], c["msdus"]) != (want_sn[cookie], RING, 1):
            report.error(f"{what}: completion SN {c['sn']} ring {c['ring']} msdus {c['msdus']}")
        if len(mine) > 1:
            report.error(f"{what}: sent {len(mine)} times to a peer that answers every PPDU")
        want_retries = max(len(mine) - 1, 0)
        if c["retries"] != want_retries:
            report.error(f"{what}: retries {c['retries']}, model {want_retries} for "
                         f"{len(mine)} transmissions")
        if not held:
            allowed, why = (ta.TXS_OK,), "the peer acknowledges every PPDU"
            if not mine:
                report.error(f"{what}: never sent")
        elif mine and all(f.request <= end.take for f in mine):
            allowed = (ta.TXS_OK, ta.TXS_RETRY_LIMIT)
            why = f"on air from a request at or before the take at {end.take}"
        else:
            allowed = (ta.TXS_RETRY_LIMIT,)
            why = f"held when the register port took the write at cycle {end.take}"
        if c["status"] not in allowed:
            report.error(f"{what}: status {c['status']}, model "
                         f"{' or '.join(str(a) for a in allowed)} ({why})")
        if held and c["status"] == ta.TXS_RETRY_LIMIT:
            written = min(cpl_cycles.get(c["slot"], [0]))
            if written < end.take:
                report.error(f"{what}: completed TXS_RETRY_LIMIT at cycle {written}, before the "
                             f"take at {end.take}")
        outcome[cookie] = c["status"]

    # The peer's window of each setup, from the take on, takes no SN twice
    request_of = {p.index: p.request_cycle for p in psdus}
    recipients = [baseq.Recipient(ssn, win_size=baseq.WIN_MAX) for ssn, _ in setups]
    first_psdu = {}
    old_sns = {}
    for psdu, _, rx_tid, sn, _ in peer_rx:
        if rx_tid != tid:
            continue
        request = request_of.get(psdu)
        if request is None:
            report.error(f"peer took SN {sn} from PSDU {psdu}, which the PHY model did not record")
            continue
        s = sum(1 for w in writes if w.posted <= request)
        answer = recipients[s].commit(sn)
        if answer == baseq.DUPLICATE:
            report.error(f"the peer window of setup {s} took SN {sn} twice, in PSDU "
                         f"{first_psdu[(s, sn)]} and PSDU {psdu}")
        elif answer == baseq.STORE:
            recipients[s].drain_result(sn)
            first_psdu[(s, sn)] = psdu
        elif answer == baseq.OLD:
            old_sns.setdefault(s, []).append(sn)
    for s, sns in sorted(old_sns.items()):
        report.note(f"the peer window of setup {s} (SSN {setups[s][0]}) found SNs {sns} old")

    # One line per round: N, the take, the request and what went on air
    data_psdus = sorted({f.psdu for f in frames if f.hdr.fc0 == fr.FC_QOS_DATA})
    for rnd, fall, request in cals:
        report.note(f"calibration {rnd}: medium idle at cycle {fall}, start request at {request}")
    reached = set()
    for k, w in enumerate(writes):
        reached.add(w.offset)
        old = [c for c, s in setup_of.items()
               if s == k and posts[queued[c]["index"]][0] == w.round]
        late = sorted(f.hdr.sn for c in old for f in sends.get(c, []) if f.request > w.take)
        at_take = sorted(f.hdr.sn for c in old for f in sends.get(c, []) if f.request <= w.take)
        starts = [p for p in data_psdus if request_of[p] >= w.take]
        seen = f"first data request at {request_of[starts[0]]}" if starts else "no data request"
        if late:
            air = f"earlier setup's SNs {late} on air after the take"
        elif at_take:
            air = f"earlier setup's SNs {at_take} on air from a request at or before the take"
        else:
            air = "no PPDU of the earlier setup"
        dropped = sum(1 for c in old if outcome.get(c) == ta.TXS_RETRY_LIMIT)
        report.note(f"round {w.round}: N {w.offset}, TBL_CMD taken at cycle {w.take}, request "
                    f"predicted at {w.predicted}, {seen}; {air}; {dropped} of {len(old)} held "
                    f"MPDUs dropped, new setup at SSN {w.ssn}")
    for n in range(MAX_OFFSET + 1):
        if n not in reached:
            report.error(f"no round took the write {n} cycles before the predicted request")

    # The consumer index passes every slot
    if hw_index != posted:
        report.error(f"consumer index {hw_index} at the end, model {posted}")
    report.note(f"{posted} MSDUs, {len(writes)} writes, {len(data_psdus)} data PSDUs, "
                f"{len(cpls)} completions")
    return report.finish()


if __name__ == "__main__":
    sys.exit(check(sys.argv[1]))
