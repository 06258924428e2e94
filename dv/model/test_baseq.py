#!/usr/bin/env python3
"""Block-ack model self-test"""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import baseq as bq  # noqa: E402

failures = []


def check(name, got, want):
    ok = got == want
    print(f"  {'ok ' if ok else 'BAD'} {name}: got {got}, want {want}")
    if not ok:
        failures.append(name)


def sns(releases, status=None):
    return [r.sn for r in releases if status is None or r.status == status]


def deliver(rx, sn_list, lost=()):
    """Commit each SN not lost, then drain it at once."""
    answers = {}
    for sn in sn_list:
        if sn in lost:
            continue
        answers[sn] = rx.commit(sn, cookie=sn)
        if answers[sn] == bq.STORE:
            rx.drain_result(sn)
    return answers


def test_wrap():
    print("window straddling 4,095")
    rx = bq.Recipient(ssn=4064)
    sent = [(4064 + i) % 4096 for i in range(64)]
    check("offer predicts store", [rx.offer(s) for s in sent[:3]], [bq.STORE] * 3)
    deliver(rx, sent)
    check("released in order across the wrap", sns(rx.take_released()), sent)
    check("block ack after the wrap", rx.bitmap(), (4064, 2**64 - 1))
    check("next SN 32 moves the window", rx.commit(32), bq.STORE)
    check("window start after SN 32", rx.bitmap()[0], 32 - 63 + 4096)

    tx = bq.Originator(ssn=4090, win_size=64)
    got = [tx.add(cookie=i) for i in range(10)]
    check("originator SNs across the wrap", got, [(4090 + i) % 4096 for i in range(10)])
    tx.sent(tx.plan())
    tx.merge(4090, 0b1111011111)
    check("completions for the acked MPDUs", [c.sn for c in tx.take_completions()],
          [4090, 4091, 4092, 4093, 4094, 0, 1, 2, 3])
    check("window held by the failed MPDU", tx.ssn, 4095)
    check("retry planned first", tx.plan()[:1], [4095])


def test_bar_past_buffered():
    print("BlockAckReq past buffered MPDUs, DR-2")
    rx = bq.Recipient(ssn=100)
    for sn in range(100, 112):
        if sn != 105:
            rx.commit(sn, cookie=sn)
    for sn in range(100, 111):
        if sn != 105:
            rx.drain_result(sn)
    check("released before the hole", sns(rx.take_released()), [100, 101, 102, 103, 104])
    rx.block_ack_req(120)
    out = rx.take_released()
    check("hole at 105 flushed by the BlockAckReq", sns(out, bq.RXS_FLUSHED), [105])
    check("stored ones after the hole released", sns(out, bq.RXS_OK), [106, 107, 108, 109, 110])
    check("head waits at pending 111", rx.head, 111)
    check("bitmap restarts at 120", rx.bitmap(), (120, 0))
    check("SN 175 refused while slot 47 holds 111", rx.offer(175), bq.REFUSE)
    check("SN 175 commit refused", rx.commit(175), bq.REFUSE)
    check("refused SN not acknowledged", rx.bitmap()[1] >> (175 - 120) & 1, 0)
    rx.drain_result(111)
    out = rx.take_released()
    check("111 released, holes to 120 flushed", (sns(out, bq.RXS_OK), sns(out, bq.RXS_FLUSHED)),
          ([111], list(range(112, 120))))
    check("SN 175 stored on retry", rx.commit(175), bq.STORE)
    check("old SN after the BlockAckReq", rx.offer(110), bq.OLD)

    rx = bq.Recipient(ssn=0)
    deliver(rx, range(8))
    rx.take_released()
    check("released SNs in the window are duplicates", [rx.commit(s) for s in range(4, 8)],
          [bq.DUPLICATE] * 4)
    check("duplicates keep their bits", rx.bitmap(), (0, 0xFF))
    check("nothing delivered twice", rx.take_released(), [])
    rx.commit(66)
    check("released SN behind WinStartR is old", rx.commit(2), bq.OLD)
    check("released SN at WinStartR is a duplicate", rx.commit(3), bq.DUPLICATE)
    check("nothing delivered twice after the move", sns(rx.take_released(), bq.RXS_OK), [])
    rx = bq.Recipient(ssn=0)
    rx.commit(0)
    rx.commit(1)
    check("duplicate of a pending MPDU", rx.offer(1), bq.DUPLICATE)


def test_dr3():
    print("hole timeout across the wrap, DR-3")
    rx = bq.Recipient(ssn=4064)
    sent = [(4064 + i) % 4096 for i in range(64)]
    deliver(rx, sent, lost={4070})
    check("head waits at the hole", (rx.head, sns(rx.take_released())), (4070, sent[:6]))
    check("timeout passes the hole", rx.hole_timeout(), True)
    out = rx.take_released()
    check("4070 flushed, the rest released", (sns(out, bq.RXS_FLUSHED), sns(out, bq.RXS_OK)),
          ([4070], sent[7:]))
    check("window start moved up to the first held SN", rx.bitmap(), (4071, (1 << 57) - 1))
    check("late retry of 4070 is old", rx.commit(4070), bq.OLD)
    check("4070 never acknowledged", rx.bitmap(), (4071, (1 << 57) - 1))
    check("real SN 38 stored in slot 38", rx.commit(38), bq.STORE)
    rx.drain_result(38)
    check("nothing released past the hole at 32", sns(rx.take_released()), [])
    deliver(rx, range(32, 38))
    check("32 to 38 released in order", sns(rx.take_released()), list(range(32, 39)))

    tx = bq.Originator(ssn=4064, retry_limit=2)
    for i in range(64):
        tx.add(cookie=i)
    tx.sent(tx.plan())
    bitmap = (2**64 - 1) & ~(1 << 6)
    tx.merge(4064, bitmap)
    done = tx.take_completions()
    check("63 acked", len(done), 63)
    for _ in range(2):
        tx.sent(tx.plan())
        tx.merge(32, 0)
    done = tx.take_completions()
    check("4070 dropped at the retry limit", [(c.sn, c.status, c.retries) for c in done],
          [(4070, bq.TXS_RETRY_LIMIT, 2)])
    check("window moves past the drop", tx.ssn, 32)
    check("BlockAckReq due with the new SSN", (tx.bar_due, tx.bar_ssn()), (True, 32))


def test_lossy_exchange():
    print("lossy exchange, every MSDU once and in order or dropped")
    rng = random.Random(2024)
    tx = bq.Originator(ssn=4000, retry_limit=6)
    rx = bq.Recipient(ssn=4000)
    total = 3000
    queued = list(range(total))
    delivered = []
    outcome = {}
    for rounds in range(20000):
        while queued and tx.room() > 0:
            tx.add(cookie=queued.pop(0))
        plan = tx.plan(limit=rng.randrange(1, 65))
        if not plan:
            if not queued:
                break
            continue
        tx.sent(plan)
        for sn in plan:
            if rng.random() < 0.08:
                continue
            if rx.commit(sn, cookie=tx.entries[sn].cookie) == bq.STORE:
                rx.drain_result(sn)
        if rng.random() < 0.03:
            rx.hole_timeout()
        if rng.random() < 0.04:
            tx.timeout()
            rx.block_ack_req(tx.bar_ssn())
        else:
            tx.merge(*rx.bitmap())
            if tx.bar_due:
                rx.block_ack_req(tx.bar_ssn())
        delivered += [r.cookie for r in rx.take_released() if r.status == bq.RXS_OK]
        for c in tx.take_completions():
            outcome[c.cookie] = c.status
    rx.block_ack_req(tx.ssn)
    delivered += [r.cookie for r in rx.take_released() if r.status == bq.RXS_OK]
    check("every MSDU resolved at the originator", len(outcome), total)
    check("no duplicate delivery", len(delivered), len(set(delivered)))
    check("delivery in order", delivered, sorted(delivered))
    acked_missing = [c for c, s in outcome.items() if s == bq.TXS_OK and c not in delivered]
    check("every acked MSDU delivered", acked_missing, [])
    print(f"  {len(delivered)} delivered, "
          f"{sum(1 for s in outcome.values() if s != bq.TXS_OK)} dropped, {rounds} rounds")


def test_ring_lifetime():
    print("category ring frames against the ring's lifetime and the short retry limit")
    check("lifetime 0 is none", bq.lifetime_us(0), None)
    check("lifetime above 32,767 is 32,767", bq.lifetime_us(40000), 32767)
    check("retry limit 0 is 1", bq.retry_limit(0), 1)
    ring = bq.RingOriginator(limit=3)
    for cookie, expiry in ((10, 1000), (11, 1000), (12, None), (13, 5000)):
        ring.add(cookie, expiry)
    ring.sent(acked=True)
    ring.sent(acked=False)
    ring.sent(acked=False)
    check("head not expired before its lifetime", ring.expired(999), False)
    check("head expired at its lifetime", ring.expired(1000), True)
    ring.expire()
    for _ in range(3):
        ring.sent(acked=False)
    ring.sent(acked=True)
    got = [(c.cookie, c.status, c.retries) for c in ring.take_completions()]
    check("completions in ring order", got, [(10, bq.TXS_OK, 0), (11, bq.TXS_LIFETIME, 1),
                                             (12, bq.TXS_RETRY_LIMIT, 2), (13, bq.TXS_OK, 0)])


def main():
    for test in (test_wrap, test_bar_past_buffered, test_dr3, test_lossy_exchange,
                 test_ring_lifetime):
        try:
            test()
        except Exception as exc:
            failures.append(f"{test.__name__}: {exc}")
            print(f"  BAD {test.__name__} raised {exc!r}")
    if failures:
        print(f"FAIL test_baseq: {len(failures)} checks failed: {', '.join(failures)}")
        sys.exit(1)
    print("PASS test_baseq")


if __name__ == "__main__":
    main()
