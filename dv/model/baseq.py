"""Block-ack originator and recipient reference model

Sequence numbers are 12 bits. Every comparison is made as a distance modulo
4,096, and a distance of 2,048 or more means "before".
"""

from dataclasses import dataclass, field

SN_MOD = 4096
HALF = 2048
WIN_MAX = 64

# Reorder answers, as ror_answer_e
STORE = "store"
DUPLICATE = "duplicate"
OLD = "old"
REFUSE = "refuse"

# Reorder slot states
EMPTY = "empty"
PENDING = "pending"
STORED = "stored"
DROPPED = "dropped"

# Receive completion status codes of the interface specification
RXS_OK = 0
RXS_WRITE_ERR = 1
RXS_MIC = 2
RXS_REPLAY = 3
RXS_ECC = 4
RXS_FLUSHED = 5
RXS_KEY_OLD = 6
RXS_TOO_LONG = 7

# Transmit completion status codes
TXS_OK = 0
TXS_RETRY_LIMIT = 1
TXS_LIFETIME = 2
TXS_FETCH_ERROR = 3


def dist(a, b):
    """Distance from b up to a, modulo 4,096."""
    return (a - b) % SN_MOD


def before(a, b):
    """True when SN a comes before SN b."""
    return dist(a, b) >= HALF


@dataclass
class Slot:
    state: str = EMPTY
    sn: int = 0
    cookie: object = None
    status: int = RXS_OK


@dataclass
class Release:
    """One in-order release from the reorder buffer toward the completion ring."""

    sn: int
    status: int
    cookie: object = None


class Recipient:
    """Recipient scoreboard and reorder buffer of one receive session."""

    def __init__(self, ssn=0, win_size=WIN_MAX, emit_holes=True):
        self.win_size = win_size
        self.win_start = ssn % SN_MOD
        self.received = set()
        self.head = ssn % SN_MOD
        self.slots = [Slot() for _ in range(WIN_MAX)]
        self.emit_holes = emit_holes
        self.released = []

    # Scoreboard

    def bitmap(self):
        """(SSN, 64-bit bitmap) that a block ack reports now."""
        bits = 0
        for sn in self.received:
            offset = dist(sn, self.win_start)
            if offset < WIN_MAX:
                bits |= 1 << offset
        return self.win_start, bits

    def _move_window(self, new_start):
        if dist(new_start, self.win_start) >= HALF or new_start == self.win_start:
            return
        self.win_start = new_start % SN_MOD
        self.received = {sn for sn in self.received if dist(sn, self.win_start) < WIN_MAX
                         and not before(sn, self.win_start)}

    # Offer and commit

    def _slot(self, sn):
        return self.slots[sn % WIN_MAX]

    def classify(self, sn):
        """Answer for an MPDU with SN sn, read only.

        As in the recipient scoreboard of the standard, an SN inside the
        window whose bit is set is a duplicate even after its release, and
        only an SN before WinStartR is old."""
        sn %= SN_MOD
        if before(sn, self.win_start):
            return OLD
        offset = dist(sn, self.win_start)
        slot = self._slot(sn)
        if offset < self.win_size and sn in self.received:
            return DUPLICATE
        if slot.state != EMPTY and slot.sn == sn:
            return DUPLICATE
        if slot.state != EMPTY:
            return REFUSE
        return STORE

    def offer(self, sn):
        """Prediction at sequence control: the answer the block should give."""
        return self.classify(sn)

    def commit(self, sn, cookie=None):
        """Good FCS: move the window for an SN beyond its end, classify, act."""
        sn %= SN_MOD
        if not before(sn, self.win_start):
            offset = dist(sn, self.win_start)
            if self.win_size <= offset < HALF:
                self._move_window(sn - self.win_size + 1)
        self._release()
        answer = self.classify(sn)
        if answer == STORE:
            slot = self._slot(sn)
            slot.state, slot.sn, slot.cookie, slot.status = PENDING, sn, cookie, RXS_OK
            self.received.add(sn)
        elif answer == DUPLICATE:
            self.received.add(sn)
        self._release()
        return answer

    def drain_result(self, sn, status=RXS_OK):
        """The drain wrote the MPDU to its host buffer (or failed to)."""
        slot = self._slot(sn)
        if slot.state != PENDING or slot.sn != sn % SN_MOD:
            raise ValueError(f"drain result for SN {sn} that is not pending")
        slot.state = STORED if status == RXS_OK else DROPPED
        slot.status = status
        self._release()

    def block_ack_req(self, ssn):
        """BlockAckReq: move WinStartR forward to ssn, never back."""
        self._move_window(ssn % SN_MOD)
        self._release()

    def hole_timeout(self):
        """The hole at the head timed out: pass the empty slots up to the next
        held MPDU, move WinStartR up to that MPDU, then release from it.

        WinStartR stops at the first held SN after the hole. The releases that
        follow move the head only."""
        if self._holds(self.head) or not self._holds_later():
            return False
        while not self._holds(self.head) and self._holds_later():
            self._pass_hole()
        if before(self.win_start, self.head):
            self._move_window(self.head)
        self._release()
        return True

    def teardown(self):
        """Session ended: release everything held in order, holes as flushed."""
        while self._holds_later():
            slot = self._slot(self.head)
            if not self._holds(self.head):
                self._pass_hole()
            elif slot.state == PENDING:
                raise ValueError("teardown with a pending drain")
            else:
                self._emit(slot)

    def _holds(self, sn):
        slot = self._slot(sn)
        return slot.state != EMPTY and slot.sn == sn % SN_MOD

    def _holds_later(self):
        return any(self._holds(self.head + offset) for offset in range(WIN_MAX))

    def _pass_hole(self):
        if self.emit_holes:
            self.released.append(Release(self.head, RXS_FLUSHED))
        self.head = (self.head + 1) % SN_MOD

    def _emit(self, slot):
        self.released.append(Release(slot.sn, slot.status, slot.cookie))
        slot.state = EMPTY
        slot.cookie = None
        self.head = (self.head + 1) % SN_MOD

    def _release(self):
        while True:
            slot = self._slot(self.head)
            if self._holds(self.head) and slot.state in (STORED, DROPPED):
                self._emit(slot)
            elif not self._holds(self.head) and before(self.head, self.win_start):
                self._pass_hole()
            else:
                return

    def take_released(self):
        out, self.released = self.released, []
        return out


@dataclass
class TxEntry:
    sn: int
    cookie: object = None
    state: str = "queued"
    retries: int = 0
    sends: int = 0


@dataclass
class TxCompletion:
    sn: int
    status: int
    retries: int
    cookie: object = None


@dataclass
class Originator:
    """Transmit scoreboard of one session."""

    ssn: int = 0
    win_size: int = WIN_MAX
    retry_limit: int = 7
    next_sn: int = None
    entries: dict = field(default_factory=dict)
    completions: list = field(default_factory=list)
    bar_due: bool = False

    def __post_init__(self):
        self.ssn %= SN_MOD
        if self.next_sn is None:
            self.next_sn = self.ssn

    def room(self):
        return self.win_size - dist(self.next_sn, self.ssn)

    def add(self, cookie=None):
        """Give the next SN to a new MPDU, or None when the window is full."""
        if self.room() <= 0:
            return None
        sn = self.next_sn
        self.entries[sn] = TxEntry(sn, cookie)
        self.next_sn = (self.next_sn + 1) % SN_MOD
        return sn

    def plan(self, limit=WIN_MAX):
        """SNs of the next aggregate: failed MPDUs first in SN order, then new."""
        order = sorted(self.entries, key=lambda sn: dist(sn, self.ssn))
        failed = [sn for sn in order if self.entries[sn].state == "failed"]
        new = [sn for sn in order if self.entries[sn].state == "queued"]
        return (failed + new)[:limit]

    def sent(self, sns):
        for sn in sns:
            entry = self.entries[sn]
            if entry.sends:
                entry.retries += 1
            entry.sends += 1
            entry.state = "inflight"

    def merge(self, ba_ssn, bitmap):
        """Merge a block ack (or an ACK as a one-bit bitmap)."""
        for sn in sorted(self.entries, key=lambda s: dist(s, self.ssn)):
            entry = self.entries[sn]
            if entry.state != "inflight":
                continue
            offset = dist(sn, ba_ssn)
            if offset < WIN_MAX and bitmap >> offset & 1:
                entry.state = "acked"
                self.completions.append(TxCompletion(sn, TXS_OK, min(entry.retries, 15), entry.cookie))
            else:
                self._fail(entry)
        self._advance()

    def timeout(self):
        """No block ack: every MPDU in flight failed, and a BlockAckReq is due."""
        for sn in sorted(self.entries, key=lambda s: dist(s, self.ssn)):
            if self.entries[sn].state == "inflight":
                self._fail(self.entries[sn])
        self.bar_due = True
        self._advance()

    def _fail(self, entry):
        if entry.sends > self.retry_limit:
            entry.state = "dropped"
            self.completions.append(TxCompletion(entry.sn, TXS_RETRY_LIMIT, min(entry.retries, 15),
                                                 entry.cookie))
            self.bar_due = True
        else:
            entry.state = "failed"

    def drop(self, sn, status):
        entry = self.entries[sn]
        entry.state = "dropped"
        self.completions.append(TxCompletion(sn, status, min(entry.retries, 15), entry.cookie))
        self.bar_due = True
        self._advance()

    def _advance(self):
        while self.ssn in self.entries and self.entries[self.ssn].state in ("acked", "dropped"):
            del self.entries[self.ssn]
            self.ssn = (self.ssn + 1) % SN_MOD
        for sn in [s for s, e in self.entries.items() if e.state in ("acked", "dropped")]:
            if before(sn, self.ssn):
                del self.entries[sn]

    def bar_ssn(self):
        self.bar_due = False
        return self.ssn

    def take_completions(self):
        out, self.completions = self.completions, []
        return out


# Lifetimes are timed on TSF bits 15:0, so the longest is half that range
LIFETIME_MAX_US = 32767


def lifetime_us(value):
    """Lifetime of a session or category ring entry in microseconds, None for none."""
    if value == 0:
        return None
    return min(value, LIFETIME_MAX_US)


def retry_limit(value):
    """Retry limit of a RETRY field, where 0 is taken as 1 and a value above 15 as 15."""
    return min(max(value, 1), 15)


@dataclass
class RingFrame:
    cookie: object
    expiry: object = None
    sends: int = 0


class RingOriginator:
    """Transmit state of one category ring: frames one at a time in ring order, each held to the
    short retry limit and to the ring's lifetime. Times are in cycles, and an expiry is the cycle
    at which the frame's lifetime ends."""

    def __init__(self, limit):
        self.limit = retry_limit(limit)
        self.frames = []
        self.completions = []

    def add(self, cookie, expiry):
        self.frames.append(RingFrame(cookie, expiry))

    def head(self):
        return self.frames[0] if self.frames else None

    def expired(self, cycle):
        """True when the head frame's lifetime has ended by this cycle."""
        head = self.head()
        return head is not None and head.expiry is not None and cycle >= head.expiry

    def expire(self):
        """Complete the head frame past its lifetime."""
        frame = self.frames.pop(0)
        self.completions.append(TxCompletion(None, TXS_LIFETIME, max(frame.sends - 1, 0),
                                             frame.cookie))

    def sent(self, acked):
        """One transmission of the head frame, acknowledged or not."""
        frame = self.frames[0]
        frame.sends += 1
        if acked:
            self.frames.pop(0)
            self.completions.append(TxCompletion(None, TXS_OK, frame.sends - 1, frame.cookie))
        elif frame.sends >= self.limit:
            self.frames.pop(0)
            self.completions.append(TxCompletion(None, TXS_RETRY_LIMIT, frame.sends - 1,
                                                 frame.cookie))

    def take_completions(self):
        out, self.completions = self.completions, []
        return out
