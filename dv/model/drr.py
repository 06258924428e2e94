"""Deficit round robin over the queues of one access category"""

from collections import deque


def service_order(queues, quantum, late=None):
    """Order in which the queues send their PPDUs.

    queues maps a queue name to the air times of its PPDUs, in the order the
    queue sends them, and lists the queues in the order they became active.
    A queue at the head of the list adds the quantum to its deficit and sends
    while the deficit is above zero, each PPDU taking its air time. A queue
    whose deficit is spent moves to the tail and keeps the remainder, and a
    queue with nothing left leaves the list.

    late maps a queue name to one flag per PPDU, set where that PPDU carries
    an MPDU as zero-length delimiters. The queue then sends the PPDU after it
    in the same turn, which was already planned, and moves to the tail with a
    deficit of at most zero.
    """
    late = late or {}
    left = {name: deque(times) for name, times in queues.items()}
    sent = {name: 0 for name in queues}
    deficit = {name: 0 for name in queues}
    active = deque(name for name in queues if left[name])
    order = []
    while active:
        name = active.popleft()
        deficit[name] += quantum
        yield_next = False
        while deficit[name] > 0 and left[name]:
            deficit[name] -= left[name].popleft()
            order.append(name)
            if yield_next:
                deficit[name] = min(deficit[name], 0)
                break
            flags = late.get(name, [])
            yield_next = sent[name] < len(flags) and flags[sent[name]]
            sent[name] += 1
        if left[name]:
            active.append(name)
    return order


def shared_air_time(order, times):
    """Air time of each queue up to the first PPDU after which another queue has
    nothing left to send, so that only rounds in which every queue took part
    count."""
    remaining = {name: order.count(name) for name in set(order)}
    total = {name: 0 for name in remaining}
    used = {name: 0 for name in remaining}
    for name in order:
        total[name] += times[name][used[name]]
        used[name] += 1
        remaining[name] -= 1
        if remaining[name] == 0:
            break
    return total
