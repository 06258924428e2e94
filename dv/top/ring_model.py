"""Reference model and checks of category-ring bursts

The testbench logs every frame it queues (ring_frames.txt), every completion
the host takes and every slot it hands back (ring_cpl.txt), and the PHY model
logs the PSDUs on air and the responses it lost. The model walks the frames in
ring order and gives each its transmissions, SN and completion from the
interface specification. The timing checks take the air times from the
air-time model.
"""

from dataclasses import dataclass
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tx_air as ta  # noqa: E402
from model import airtime as at  # noqa: E402
from model import frames as fr  # noqa: E402
from model import tbfiles as tf  # noqa: E402

TXS_OK = 0
TXS_RETRY_LIMIT = 1
TXS_LIFETIME = 2
TXS_FETCH_ERROR = 3
TXS_KEY_REPLACED = 4
TXS_TOO_LONG = 6
TXS_GROUP_SENT = 7
STATUS_NAMES = {0: "OK", 1: "RETRY_LIMIT", 2: "LIFETIME", 3: "FETCH_ERROR", 4: "KEY_REPLACED",
                5: "ECC", 6: "TOO_LONG", 7: "GROUP_SENT"}

FAULT_NONE = 0
FAULT_DESC = 1
FAULT_LONG = 2
FAULT_BUF = 3
FAULT_SLOW = 4

CPL_BASE = 0x40_0000
ACK_MATCH_SLACK_CYC = 64

# The TXOP budget runs from the win, and the preamble of a TXOP's first PPDU may
# start up to 32 cycles after the slot boundary of the win
WIN_TO_PREAMBLE_CYC = 32


@dataclass
class RingFrame:
    """One frame the testbench queued, with its planted fault."""

    index: int
    cookie: int
    ring: int
    slot: int
    descs: int
    tid: int
    group: bool
    no_ack: bool
    fault: int
    station: int
    length: int
    body: bytes

    @property
    def solicits(self):
        return not (self.group or self.no_ack)


def read_frames(out_dir):
    out = []
    with open(os.path.join(out_dir, "ring_frames.txt")) as f:
        for line in f:
            p = line.split()
            if len(p) < 12 or p[0] != "FRAME":
                continue
            out.append(RingFrame(int(p[1]), int(p[2], 16), int(p[3]), int(p[4]), int(p[5]),
                                 int(p[6]), p[7] == "1", p[8] == "1", int(p[9]), int(p[10]),
                                 int(p[11]), bytes.fromhex(p[12]) if len(p) > 12 else b""))
    return out


def read_cpls(out_dir):
    """Completions the host took in ring order, and the cycles it handed slots back."""
    cpls, gives = [], []
    with open(os.path.join(out_dir, "ring_cpl.txt")) as f:
        for line in f:
            p = line.split()
            if p and p[0] == "CPL":
                e = int(p[4], 16)
                cpls.append({"n": int(p[1]), "slot": int(p[2]), "taken": int(p[3]),
                             "cookie": tf.field(e, 31, 0), "sn": tf.field(e, 43, 32),
                             "status": tf.field(e, 47, 44), "retries": tf.field(e, 51, 48),
                             "ring": tf.field(e, 60, 52), "phase": tf.field(e, 63, 63),
                             "msdus": tf.field(e, 79, 64)})
            elif p and p[0] == "GIVE":
                gives.append((int(p[1]), int(p[2])))
    return cpls, gives


def lost_psdus(words):
    if "lost" not in words:
        return set()
    start = words.index("lost") + 1
    end = words.index("lost_end", start)
    return {int(w) for w in words[start:end]}


def flow_key(frame):
    """SN counter of a ring frame: per station and TID for QoS data."""
    return (frame.station, frame.tid)


@dataclass
class Expected:
    frame: RingFrame
    sn: int
    sends: int
    status: int
    cookie: int
    msdus: int


def model(frames, lost, limit):
    """Transmissions in air order, as (frame, attempt), and completions in ring order.
    Only frames without late or replaced-key faults are modelled exactly."""
    counters = {}
    air, cpls = [], []
    psdu = 0
    for f in frames:
        if f.fault == FAULT_DESC:
            cpls.append(Expected(f, 0, 0, TXS_FETCH_ERROR, 0, 1))
            continue
        sn = counters.get(flow_key(f), 0)
        counters[flow_key(f)] = (sn + 1) % 4096
        if f.fault == FAULT_LONG:
            cpls.append(Expected(f, sn, 0, TXS_TOO_LONG, f.cookie, f.descs))
            continue
        sends = 0
        while True:
            air.append((f, sends))
            sends += 1
            failed = psdu in lost
            psdu += 1
            if not f.solicits:
                status = TXS_GROUP_SENT
                break
            if not failed:
                status = TXS_OK
                break
            if sends >= max(1, min(limit, 15)):
                status = TXS_RETRY_LIMIT
                break
        cpls.append(Expected(f, sn, sends, status, f.cookie, f.descs))
    return air, cpls


def model_carried(frames, carried, lost, limit):
    """Air order and completions of one ring's frames, where carried maps a
    frame to the PSDUs that carried it whole, in order. A transmission fails
    when the PSDU that carried it lost its response, so losses may be planted
    by frame rather than by PSDU index."""
    counters = {}
    air, cpls = [], []
    for f in frames:
        sn = counters.get(flow_key(f), 0)
        counters[flow_key(f)] = (sn + 1) % 4096
        psdus = carried.get(f.index, [])
        sends = 0
        while True:
            air.append(f.index)
            failed = sends < len(psdus) and psdus[sends] in lost
            sends += 1
            if not f.solicits:
                status = TXS_GROUP_SENT
                break
            if not failed:
                status = TXS_OK
                break
            if sends >= limit:
                status = TXS_RETRY_LIMIT
                break
        cpls.append(Expected(f, sn, sends, status, f.cookie, f.descs))
    return air, cpls


def response_cycles(rate, basic_rates):
    return at.ack_cycles(at.response_rate(rate, basic_rates))


def duration_model(frame, rate, basic_rates):
    if not frame.solicits:
        return 0
    return at.ceil_us(at.SIFS_CYC + response_cycles(rate, basic_rates))


class Run:
    """Everything one ring-burst run logged, read once."""

    def __init__(self, out_dir, report):
        self.out_dir = out_dir
        self.report = report
        self.words = ta.info_words(out_dir)
        self.txop_cyc = int(ta.info_value(self.words, "txop_us")) * at.CYC_PER_US
        self.limit = int(ta.info_value(self.words, "retry_limit"))
        self.basic_rates = int(ta.info_value(self.words, "basic_rates"))
        self.cpl_exp = int(ta.info_value(self.words, "cpl_exp"))
        self.lost = lost_psdus(self.words)
        self.frames = read_frames(out_dir)
        self.cpls, self.gives = read_cpls(out_dir)
        self.on_air, self.psdus = ta.frames_on_air(out_dir, report)
        self.rxends = [e[0] for e in ta.events(out_dir, "RXEND")]
        self.peer = tf.addr_hex(ta.info_value(self.words, "peer"))
        by_body = {}
        for f in self.frames:
            by_body.setdefault(f.body, f)
        self.by_body = by_body

    def frame_of(self, mpdu):
        return self.by_body.get(mpdu.body)

    def answer(self, psdu):
        """Receive end of the response that answered a PSDU, or None."""
        ends = [e for e in self.rxends
                if psdu.end_cycle < e <= psdu.end_cycle + at.SIFS_CYC
                + response_cycles(psdu.rate, self.basic_rates) + ACK_MATCH_SLACK_CYC]
        return ends[0] if ends else None


def check_air(run, want_air):
    """Whole frames on air, one per PSDU, in the model's order, each with the
    model's header fields."""
    report = run.report
    got = []
    for m in run.on_air:
        if m.hdr.ftype != 2:
            report.error(f"PSDU {m.psdu}: frame control {m.hdr.fc0:02x}, want data")
            continue
        if sum(1 for g in run.on_air if g.psdu == m.psdu) != 1:
            report.error(f"PSDU {m.psdu} carries more than one MPDU")
        got.append(m)
    names = [run.frame_of(m).index if run.frame_of(m) else None for m in got]
    want = [f.index for f, _ in want_air]
    if names != want:
        report.error(f"frames on air {names}, model {want}")
    sn_of = {}
    return got, names, sn_of


def check_headers(run, got, expected):
    """Retry only on a frame that was on air before, the model's SN, RA, TID,
    ack policy and Duration on every transmission."""
    report = run.report
    sn_model = {e.frame.index: e.sn for e in expected}
    seen = {}
    for m in got:
        f = run.frame_of(m)
        if f is None:
            report.error(f"PSDU {m.psdu}: body of {len(m.body)} octets matches no queued frame")
            continue
        before = seen.get(f.index, 0)
        seen[f.index] = before + 1
        where = f"PSDU {m.psdu} (frame {f.index}, transmission {before + 1})"
        if m.hdr.retry != (before > 0):
            report.error(f"{where}: Retry {int(m.hdr.retry)}, model {int(before > 0)}")
        if m.hdr.sn != sn_model.get(f.index):
            report.error(f"{where}: SN {m.hdr.sn}, model {sn_model.get(f.index)}")
        if m.hdr.tid != f.tid:
            report.error(f"{where}: TID {m.hdr.tid}, queued {f.tid}")
        ra = fr.BROADCAST if f.group else run.peer
        if m.hdr.ra != ra:
            report.error(f"{where}: RA {m.hdr.ra.hex()}, model {ra.hex()}")
        if m.hdr.ack_policy != (fr.ACK_NO_ACK if f.no_ack else fr.ACK_NORMAL):
            report.error(f"{where}: ack policy {m.hdr.ack_policy}, descriptor no_ack "
                         f"{int(f.no_ack)}")
        psdu = run.psdus[m.psdu]
        want = duration_model(f, psdu.rate, run.basic_rates)
        if m.hdr.duration != want:
            report.error(f"{where}: Duration {m.hdr.duration}, model {want}")
    return seen


def check_txops(run, packing=True):
    """Continuations SIFS after the ACK of the frame before, never after a lost
    ACK or a frame that solicits no response, every TXOP of more than one PSDU
    within the limit, and no TXOP ended while the next frame would have fit."""
    report = run.report
    txops = []
    for k, psdu in enumerate(run.psdus):
        mpdus = [m for m in run.on_air if m.psdu == psdu.index]
        frame = run.frame_of(mpdus[0]) if mpdus else None
        solicits = frame.solicits if frame else True
        answer = run.answer(psdu) if solicits else None
        if answer is not None and psdu.index in run.lost:
            report.error(f"PSDU {psdu.index}: the peer lost its response, yet one ended at {answer}")
        end = answer
        if end is None:
            end = psdu.end_cycle
            if solicits:
                end += at.SIFS_CYC + response_cycles(psdu.rate, run.basic_rates)
        entry = {"psdu": psdu, "frame": frame, "solicits": solicits, "answer": answer, "end": end}
        if not psdu.sifs_start or not txops:
            if psdu.sifs_start:
                report.error(f"PSDU {psdu.index} starts the run with sifs_start set")
            txops.append([entry])
            continue
        prev = txops[-1][-1]
        if prev["answer"] is None:
            why = "solicits no response" if not prev["solicits"] else "got no response"
            report.error(f"PSDU {psdu.index} continues a TXOP after PSDU {prev['psdu'].index}, "
                         f"which {why}")
        else:
            gap = psdu.preamble_cycle - prev["answer"]
            if gap != at.SIFS_CYC:
                report.error(f"PSDU {psdu.index}: continuation {gap} cycles after the ACK, want "
                             f"{at.SIFS_CYC}")
        txops[-1].append(entry)

    for t, txop in enumerate(txops):
        start = txop[0]["psdu"].preamble_cycle
        span = txop[-1]["end"] - start
        names = [e["frame"].index if e["frame"] else None for e in txop]
        report.note(f"TXOP {t}: PSDUs {[e['psdu'].index for e in txop]} frames {names}, "
                    f"{span / at.CYC_PER_US:.1f} us of {run.txop_cyc // at.CYC_PER_US} us")
        if run.txop_cyc and len(txop) > 1 and span > run.txop_cyc:
            report.error(f"TXOP {t} of PSDUs {[e['psdu'].index for e in txop]} lasts {span} "
                         f"cycles, limit {run.txop_cyc}")
        if not packing or t + 1 >= len(txops):
            continue
        last = txop[-1]
        nxt = txops[t + 1][0]
        if last["answer"] is None or nxt["frame"] is None:
            continue
        need = at.ppdu_cycles(nxt["psdu"].rate, nxt["psdu"].psdu_length)
        if nxt["solicits"]:
            need += at.SIFS_CYC + response_cycles(nxt["psdu"].rate, run.basic_rates)
        fit_end = last["answer"] + at.SIFS_CYC + need
        if run.txop_cyc and fit_end - start + WIN_TO_PREAMBLE_CYC <= run.txop_cyc:
            report.error(f"TXOP {t} ends after PSDU {last['psdu'].index}, yet frame "
                         f"{nxt['frame'].index} (PSDU {nxt['psdu'].index}) fits in it: "
                         f"{(fit_end - start) / at.CYC_PER_US:.1f} us of "
                         f"{run.txop_cyc // at.CYC_PER_US} us")
    return txops


def check_completions(run, expected):
    """One completion per frame in ring order with the model's fields."""
    report = run.report
    got = [(c["cookie"], STATUS_NAMES.get(c["status"], c["status"]), c["retries"], c["ring"],
            c["msdus"], c["sn"]) for c in run.cpls]
    want = [(e.cookie, STATUS_NAMES[e.status], max(0, min(e.sends - 1, 15)), e.frame.ring,
             e.msdus, e.sn) for e in expected]
    for k in range(max(len(got), len(want))):
        g = got[k] if k < len(got) else None
        w = want[k] if k < len(want) else None
        if g != w:
            report.error(f"completion {k} (cookie, status, retries, ring, msdus, sn) {g}, "
                         f"model {w}")


def completion_writes(out_dir):
    """Cycle and slot of every completion write, in order."""
    out = []
    with open(os.path.join(out_dir, "mem_writes.txt")) as f:
        for line in f:
            p = line.split()
            if len(p) < 4 or p[0] != "W" or int(p[2]) != 1:
                continue
            addr = int(p[3], 16)
            if CPL_BASE <= addr < CPL_BASE + 0x10000:
                out.append((int(p[1]), (addr - CPL_BASE) // 16))
    return out


def check_no_overwrite(run):
    """Write n lands in slot n mod size, and never before the host handed back
    the slot's previous entry."""
    report = run.report
    size = 1 << run.cpl_exp
    writes = completion_writes(run.out_dir)
    for n, (cycle, slot) in enumerate(writes):
        if slot != n % size:
            report.error(f"completion write {n} at cycle {cycle} in slot {slot}, want {n % size}")
        if n < size:
            continue
        handed = [c for index, c in run.gives if index >= n - size + 1]
        if not handed or handed[0] > cycle:
            report.error(f"completion write {n} at cycle {cycle} into slot {slot} before the host "
                         f"handed back entry {n - size}")
    return writes


def check_hw_index(run):
    hw = int(ta.info_value(run.words, "hw_index"))
    slots = int(ta.info_value(run.words, "slots"))
    if hw != slots % 65536:
        run.report.error(f"consumer index {hw} after every completion, want {slots}")


def check_ring_burst(out_dir, name, packing=True):
    report = ta.Report(name)
    try:
        run = Run(out_dir, report)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()
    want_air, expected = model(run.frames, run.lost, run.limit)
    got, _, _ = check_air(run, want_air)
    check_headers(run, got, expected)
    check_txops(run, packing)
    check_completions(run, expected)
    check_no_overwrite(run)
    check_hw_index(run)
    report.note(f"{len(run.frames)} frames, {len(run.psdus)} PSDUs, {len(run.cpls)} completions, "
                f"responses lost for PSDUs {sorted(run.lost)}")
    return report.finish()


def check_protected_ring(out_dir, name, packing=False, extra=None):
    """Protected ring frames and key writes: every frame on air opens under the
    key its slot held at the request, nothing goes out under a replaced key,
    first transmissions under each key take its PNs in ring order, a
    retransmission keeps its PN, and a frame on air under a replaced key and
    not acknowledged completes TXS_KEY_REPLACED and is not sent again."""
    from model import crypto  # noqa: E402
    from model import cryptocheck as cc  # noqa: E402

    report = ta.Report(name)
    try:
        run = Run(out_dir, report)
        stations = int(ta.info_value(run.words, "stations"))
        station = int(ta.info_value(run.words, "station"))
        rekey = int(ta.info_value(run.words, "rekey"))
        rekey_start = int(ta.info_value(run.words, "rekey_start"))
        writes = cc.key_writes(out_dir)
    except (OSError, ValueError, KeyError) as exc:
        report.error(f"cannot read the run: {exc}")
        return report.finish()

    def slot_of(hdr, key_id):
        if fr.is_group(hdr.ra):
            return crypto.group_slot(stations, key_id)
        return crypto.pairwise_slot(station, key_id)

    sent = cc.sent_data(out_dir, report, writes, slot_of)
    by_body = {f.body: f for f in run.frames}
    sends = {}
    order = []
    for s in sorted(sent, key=lambda s: (s.psdu.index, s.offset)):
        if s.opened is None:
            continue
        f = by_body.get(s.opened.body)
        if f is None:
            report.error(f"{s.where}: plaintext of {len(s.opened.body)} octets matches no frame")
            continue
        sends.setdefault(f.index, []).append(s)
        order.append(f.index)
    report.note(f"key writes end at cycle {rekey}; frames in air order {order}")
    if order != sorted(order):
        report.error(f"frames on air {order}, a later frame ahead of an earlier one")

    # Nothing under a replaced key once the write was taken
    for index, ss in sends.items():
        for s in ss:
            if s.psdu.request_cycle >= rekey_start and not s.opened.current:
                report.error(f"{s.where} (frame {index}): requested at {s.psdu.request_cycle}, "
                             f"after the key write began at {rekey_start}, under the replaced "
                             f"key (PN {s.opened.pn})")

    # Retry only on a frame on air before, PN kept under one key, never again after a rekey
    for index, ss in sends.items():
        if not run.frames[index].solicits and len(ss) > 1:
            report.error(f"frame {index} solicits no response, yet went out whole {len(ss)} "
                         f"times, in PSDUs {[s.psdu.index for s in ss]}")
        for k, s in enumerate(ss):
            if s.hdr.retry != (k > 0):
                report.error(f"{s.where} (frame {index}): Retry {int(s.hdr.retry)}, model "
                             f"{int(k > 0)}")
            if k and s.opened.write is ss[0].opened.write and s.opened.pn != ss[0].opened.pn:
                report.error(f"{s.where} (frame {index}): PN {s.opened.pn}, first PN "
                             f"{ss[0].opened.pn}")
            if k and s.opened.write is not ss[k - 1].opened.write:
                report.error(f"{s.where} (frame {index}): on air under a replaced key in PSDU "
                             f"{ss[k - 1].psdu.index} and sent again under the new one")

    # First transmissions under each key in ring order take its PNs from the first
    for w in writes:
        firsts = sorted((ss[0] for ss in sends.values() if ss[0].opened.write is w),
                        key=lambda s: by_body[s.opened.body].index)
        pns = [s.opened.pn for s in firsts]
        want = list(range(w.tx_pn, w.tx_pn + len(firsts)))
        if pns != want:
            report.error(f"slot {w.slot} key written at cycle {w.cycle}: PNs {pns} in ring order, "
                         f"model {want}")
        elif firsts:
            report.note(f"slot {w.slot} key written at cycle {w.cycle}: frames "
                        f"{[by_body[s.opened.body].index for s in firsts]} took PNs {pns}")

    # Completions in ring order with the model's status
    expected = []
    for f in run.frames:
        ss = sends.get(f.index, [])
        if not f.solicits:
            status = TXS_GROUP_SENT
        elif ss and run.answer(run.psdus[ss[-1].psdu.index]) is not None:
            status = TXS_OK
        elif ss and ss[-1].opened.write is not [w for w in writes
                                                 if w.slot == ss[-1].opened.write.slot][-1]:
            status = TXS_KEY_REPLACED
        else:
            status = TXS_RETRY_LIMIT
        report.note(f"frame {f.index}: {len(ss)} transmissions, model {STATUS_NAMES[status]}")
        expected.append((f.cookie, STATUS_NAMES[status], max(0, len(ss) - 1), f.ring))
    got = [(c["cookie"], STATUS_NAMES.get(c["status"], c["status"]), c["retries"], c["ring"])
           for c in run.cpls]
    if got != expected:
        report.error(f"completions (cookie, status, retries, ring) {got}, model {expected}")
    for f in run.frames:
        if f.solicits and f.index not in sends:
            report.error(f"frame {f.index} never went on air whole")
    if extra is not None:
        extra(run, sends, writes)
    check_txops(run, packing)
    check_no_overwrite(run)
    check_hw_index(run)
    return report.finish()
