"""Checks of a transmit session whose entry is written again in mid-exchange

The run's log names every setup (its SSN and the cycles at which the register
port took the write and the window reported DONE) and every batch of MSDUs
posted. Each MSDU belongs to the setup in force when its SN was given, so an
MSDU posted before a write can move to the new setup when the block had not yet
planned it. The expected outcome of every MSDU follows from the answers the
peer model sent and from the write times alone.
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import baseq  # noqa: E402
from model import frames as fr  # noqa: E402

# An answer that ended this long before the write's command is merged before it
MERGE_MARGIN_CYC = 256
# A BlockAckReq of an earlier setup may still start this long after the window reported DONE
SEND_MARGIN_CYC = 16
# A write this close to a start request is counted as landing around the start
START_NEAR_CYC = 32


class Write:
    def __init__(self, fields):
        self.round = int(fields[0])
        self.label = fields[1]
        self.offset = int(fields[2])
        self.posted = int(fields[3])
        self.cmd = int(fields[4])
        self.done = int(fields[5])
        self.ssn = int(fields[6])


def read_log(out_dir):
    """(first SSN, writes, MSDU index to its round and post cycle, consumer index reads)."""
    writes, posts, indices, ssn = [], {}, [], None
    with open(os.path.join(out_dir, "rewrites.txt")) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "SETUP":
                ssn = int(parts[1])
            elif parts[0] == "WRITE":
                writes.append(Write(parts[1:]))
            elif parts[0] == "INDEX":
                indices.append(tuple(int(p) for p in parts[1:5]))
            elif parts[0] == "POST":
                rnd, first, count, when = (int(p) for p in parts[1:5])
                for i in range(first, first + count):
                    posts[i] = (rnd, when)
    if ssn is None:
        raise ValueError("rewrites.txt has no SETUP line")
    return ssn, writes, posts, indices


def answers(out_dir):
    """PSDU index to the answer the block received: (end cycle, kind, SSN, bitmap)."""
    out = {}
    pending = None
    waiting_end = None
    for kind, fields in ta.tf.phy_events(out_dir):
        if kind == "PEER_BA":
            pending = (int(fields[0]), "ba", int(fields[2]), int(fields[3], 16))
        elif kind == "PEER_ACK":
            pending = (int(fields[0]), "ack", 0, 1)
        elif kind in ("LOST", "RESP_LOST"):
            pending = None
        elif kind == "RESPONSE" and pending is not None:
            waiting_end, pending = pending, None
        elif kind == "RXEND" and waiting_end is not None:
            index, what, ssn, bitmap = waiting_end
            out[index] = (int(fields[0]), what, ssn, bitmap)
            waiting_end = None
    return out


def covers(answer, sn, single):
    _, what, ssn, bitmap = answer
    if what == "ack":
        return single
    offset = baseq.dist(sn, ssn)
    return offset < baseq.WIN_MAX and bool(bitmap >> offset & 1)


def place(write, psdus, ends):
    """Where a write's command fell against the data exchanges of the air."""
    c = write.cmd
    for p in psdus:
        answer_end = ends.get(p.index)
        if p.request_cycle <= c < p.request_cycle + START_NEAR_CYC:
            return "after_start", f"{c - p.request_cycle} cycles after a start request"
        if p.request_cycle <= c < p.end_cycle:
            return "air", f"on air, {c - p.request_cycle} cycles after the start request"
        if p.end_cycle <= c and answer_end is not None and c < answer_end:
            return "gap", f"{c - p.end_cycle} cycles after the PPDU end, before its answer ended"
    later = [p for p in psdus if p.request_cycle > c]
    if later and later[0].request_cycle - c <= START_NEAR_CYC:
        return "before_start", f"{later[0].request_cycle - c} cycles before a start request"
    earlier = [p for p in psdus if p.request_cycle <= c]
    if earlier:
        p = earlier[-1]
        answer_end = ends.get(p.index)
        if answer_end is not None and c >= answer_end:
            return "free", f"{c - answer_end} cycles after the last answer ended"
        return "free", f"{c - p.end_cycle} cycles after the last PPDU ended"
    return "free", "before any PPDU"


def check(out_dir, name, needed_places):
    report = ta.Report(name)
    try:
        words = ta.info_words(out_dir)
        tid = int(ta.info_value(words, "tid"))
        limit = baseq.retry_limit(int(ta.info_value(words, "retry_limit")))
        posted = int(ta.info_value(words, "msdus"))
        hw_index = int(ta.info_value(words, "hw_index"))
        ssn0, writes, posts, indices = read_log(out_dir)
        queued = ta.queued(out_dir)
        frames, psdus = ta.frames_on_air(out_dir, report)
        cpls = ta.completions(out_dir)
        cpl_cycles = ta.completion_writes(out_dir)
        ends = answers(out_dir)
    except (OSError, ValueError, KeyError, IndexError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    setups = [ssn0] + [w.ssn for w in writes]
    owner = ta.body_owner(queued)
    by_index = {m["index"]: cookie for cookie, m in queued.items()}
    if sorted(by_index) != list(range(posted)):
        report.error(f"{len(by_index)} MSDUs logged, the testbench posted {posted}")

    # Transmissions of every MSDU, and the PSDUs that carried data
    sends = {}
    data_psdus = {}
    mpdus_in = {}
    for f in frames:
        if f.hdr.fc0 != fr.FC_QOS_DATA or f.hdr.tid != tid:
            continue
        mpdus_in[f.psdu] = mpdus_in.get(f.psdu, 0) + 1
        cookie = owner.get(f.body)
        if cookie is None:
            report.error(f"PSDU {f.psdu}: SN {f.hdr.sn} carries a body of no queued MSDU")
            continue
        sends.setdefault(cookie, []).append(f)
    for p in psdus:
        if p.index in mpdus_in:
            data_psdus[p.index] = p
    data_list = [data_psdus[i] for i in sorted(data_psdus)]

    by_cookie = {}
    for c in cpls:
        by_cookie.setdefault(c["cookie"], []).append(c)
    for cookie, entries in by_cookie.items():
        if cookie not in queued:
            report.error(f"{len(entries)} completions of cookie {cookie:08x}, never queued")

    # Give each MSDU its setup in ring order, from the SN it completed or went on air with
    next_sn = list(setups)
    counts = [0] * len(setups)
    setup_of = {}
    last_setup = 0
    for index in range(posted):
        cookie = by_index.get(index)
        if cookie is None:
            continue
        entries = by_cookie.get(cookie, [])
        if len(entries) != 1:
            report.error(f"MSDU {index}: {len(entries)} completions, model exactly 1")
        sn = entries[0]["sn"] if entries else (sends[cookie][0].hdr.sn if cookie in sends else None)
        if sn is None:
            continue
        rnd, when = posts[index]
        earliest = sum(1 for w in writes if w.done <= when)
        chosen = None
        for s in range(max(earliest, last_setup), len(setups)):
            if sn == next_sn[s] % baseq.SN_MOD:
                chosen = s
                break
        if chosen is None:
            want = ", ".join(str(next_sn[s] % baseq.SN_MOD)
                             for s in range(earliest, min(earliest + 2, len(setups))))
            report.error(f"MSDU {index} (round {rnd}): SN {sn}, model the next SN of its setup "
                         f"or of a later one, in ring order ({want})")
            continue
        last_setup = chosen
        setup_of[cookie] = (chosen, sn)
        next_sn[chosen] += 1
        counts[chosen] += 1

    # Every MSDU against the answers and the write that ended its setup
    outcome = {}
    for cookie, (s, sn) in setup_of.items():
        index = queued[cookie]["index"]
        what = f"MSDU {index} (setup {s}, SN {sn})"
        entries = by_cookie.get(cookie, [])
        mine = sends.get(cookie, [])
        start = writes[s - 1].cmd if s > 0 else 0
        end_cmd = writes[s].cmd if s < len(writes) else None
        end_done = writes[s].done if s < len(writes) else None
        acked_at = None
        failed = 0
        for f in mine:
            if f.hdr.sn != sn:
                report.error(f"{what}: sent with SN {f.hdr.sn} in PSDU {f.psdu}")
            if f.request < start:
                report.error(f"{what}: PSDU {f.psdu} requested at cycle {f.request}, before the "
                             f"write at {start} that started its setup")
            if end_cmd is not None and f.request > end_cmd:
                report.error(f"{what}: PSDU {f.psdu} requested at cycle {f.request}, after the "
                             f"register port took the write that ended its setup at {end_cmd}")
            if acked_at is not None and f.request > acked_at:
                report.error(f"{what}: sent again in PSDU {f.psdu} after an answer ending at "
                             f"cycle {acked_at} acknowledged it")
            answer = ends.get(f.psdu)
            if answer is not None and covers(answer, sn, mpdus_in.get(f.psdu, 0) == 1):
                if acked_at is None:
                    acked_at = answer[0]
            else:
                failed += 1
        if len(entries) != 1:
            continue
        c = entries[0]
        written = min(cpl_cycles.get(c["slot"], [0]))
        want_retries = min(max(len(mine) - 1, 0), 15)
        if (c["sn"], c["ring"], c["msdus"]) != (sn, 4, 1):
            report.error(f"{what}: completion SN {c['sn']} ring {c['ring']} msdus {c['msdus']}")
        if c["retries"] != want_retries:
            report.error(f"{what}: retries {c['retries']}, model {want_retries} for "
                         f"{len(mine)} transmissions")
        if acked_at is not None and (end_cmd is None or acked_at < end_cmd - MERGE_MARGIN_CYC):
            allowed = (ta.TXS_OK,)
            why = f"acknowledged by an answer ending at cycle {acked_at}"
        elif acked_at is not None and acked_at <= end_done:
            allowed = (ta.TXS_OK, ta.TXS_RETRY_LIMIT)
            why = "acknowledged as its setup was written again"
        elif end_cmd is not None:
            allowed = (ta.TXS_RETRY_LIMIT,)
            why = f"held when its setup was written again at cycle {end_cmd}"
        else:
            allowed = (ta.TXS_OK,)
            why = "the peer answers every PPDU of the last setup"
        if c["status"] not in allowed:
            report.error(f"{what}: status {c['status']} after {len(mine)} transmissions, model "
                         f"{' or '.join(str(a) for a in allowed)} ({why})")
        elif c["status"] == ta.TXS_RETRY_LIMIT and end_cmd is not None and \
                written < end_cmd and failed < limit:
            report.error(f"{what}: completed TXS_RETRY_LIMIT at cycle {written}, before the write "
                         f"at {end_cmd}, after {failed} failed transmissions, model {limit}")
        outcome[cookie] = c["status"]

    # No BlockAckReq of an earlier setup once a write is done
    for f in frames:
        if f.hdr.fc0 != fr.FC_BAR or f.hdr.tid != tid:
            continue
        s = sum(1 for w in writes if w.done + SEND_MARGIN_CYC < f.request)
        if s == 0:
            continue
        given = counts[s] if s < len(counts) else 0
        if baseq.dist(f.hdr.sn, setups[s]) > given:
            report.error(f"PSDU {f.psdu}: BlockAckReq with SSN {f.hdr.sn} at cycle {f.request}, "
                         f"after the write that set SSN {setups[s]} was done")
    # The consumer index passes every slot once all completions so far are written
    for rnd, value, count, when in indices:
        if value != count % 65536:
            report.error(f"round {rnd}: consumer index {value} at cycle {when} with all {count} "
                         f"completions written, model {count}")
            break
    if hw_index != posted:
        report.error(f"consumer index {hw_index} at the end, model {posted}")

    # Where the writes landed, and which places the run reached
    reached = set()
    for k, w in enumerate(writes):
        kind, text = place(w, data_list, {i: e[0] for i, e in ends.items()})
        if kind == "free" and w.label in ("REWRITE_AT_READ", "REWRITE_AT_STAGED", "AGAIN"):
            kind = "busy"
        # A write aimed just before a start stops that start, so no request follows it
        if kind == "free" and w.label == "REWRITE_AT_START" and w.offset < 0:
            kind = "before_start"
            text = f"aimed {-w.offset} cycles before a start, which it stopped"
        reached.add(kind)
        old = [c for c, (s, _) in setup_of.items() if s == k]
        new = [c for c, (s, _) in setup_of.items() if s == k + 1]
        report.note(f"write {k} (round {w.round}, {w.label} {w.offset}, SSN {w.ssn}): {text}; "
                    f"setup {k}: {sum(1 for c in old if outcome.get(c) == ta.TXS_OK)} OK, "
                    f"{sum(1 for c in old if outcome.get(c) == ta.TXS_RETRY_LIMIT)} dropped; "
                    f"setup {k + 1} took {len(new)} MSDUs")
    for kind in needed_places:
        if kind not in reached:
            report.error(f"no write landed at place '{kind}', the sweep did not reach it")
    sent = sum(len(v) for v in sends.values())
    report.note(f"{posted} MSDUs, {len(writes)} writes, {len(data_list)} data PSDUs carrying "
                f"{sent} MPDUs, {len(cpls)} completions")
    return report.finish()
