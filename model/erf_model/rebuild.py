"""Every order in which a rebuild may read and decode its members."""

from dataclasses import dataclass
from functools import lru_cache

# slot phases
OUT, IN, DECODING, FAILED = "out", "in", "decoding", "failed"

# member outcomes of one read
READ_FAIL, FOLD, DECODE_FAIL = "read_fail", "fold", "decode_fail"


@dataclass(frozen=True)
class Path:
    """What one order of events leaves behind. Reads and decodes are (member, attempt) pairs, in sorted order."""
    reads: tuple
    decodes: tuple
    first_decode: tuple
    last_decode: tuple
    lost: bool
    late: frozenset  # reads still out when the job ends


@dataclass
class Walk:
    paths: frozenset
    prefix: tuple  # the reads that every order issues first, in issue order


def explore(survivors, budget_left, outcome):
    """All paths of a rebuild of survivors members (numbered in walk order) with budget_left reads to spend.

    outcome(member, attempt, position) gives READ_FAIL, FOLD or DECODE_FAIL for the read of that member at that
    position among the step's reads. The rules are those of the stripe rebuild in the interface specification. Two
    landing slots each hold one member. The first two members are read together. A slot asks for its next member when
    its own member was folded in or failed, but not while the other slot has a read out. A failed member is asked for
    again before any new member, and no new member is asked for while the other slot's member is on its second try.
    Slots that are free together read together. Members decode one at a time in landing order. A member that fails
    twice, or whose read does not fit in the budget, is lost, and the job ends once no member decode is running.

    Where the specification leaves a choice open, both are taken: a landed member may or may not start its decode
    after a loss, and the first read of a pair may or may not go out when the second does not fit in the budget.
    """

    @lru_cache(maxsize=None)
    def run(slots, walk, decoding, queue, issued, lost):
        branches = successors(slots, walk, decoding, queue, issued, lost)
        if not branches:
            raise RuntimeError(f"the rebuild walk stalls with slots {slots}")
        return merge(branches)

    # A branch is (reads, decodes, (paths, prefix)): the reads issued and decodes ended at once, and what follows.
    def merge(branches):
        paths, prefix = set(), None
        for reads, decodes, (tail_paths, tail_prefix) in branches:
            for path in tail_paths:
                paths.add(_extend(path, reads, decodes))
            whole = reads + tail_prefix
            prefix = whole if prefix is None else _common(prefix, whole)
        return frozenset(paths), prefix or ()

    def successors(slots, walk, decoding, queue, issued, lost):
        """A branch for every read that may land next and for the running decode's end."""
        branches = []
        for index, slot in enumerate(slots):
            if slot is None or slot[2] != OUT:
                continue
            member, attempt, _, position = slot
            result = outcome(member, attempt, position)
            changed = list(slots)
            if result == READ_FAIL:
                changed[index] = (member, attempt, FAILED, position)
                branches += settle(changed, walk, decoding, queue, issued, lost or attempt == 2)
            else:
                changed[index] = (member, attempt, IN, position)
                branches += settle(changed, walk, decoding, queue + (index,), issued, lost)
        if decoding is not None:
            member, attempt, _, position = slots[decoding]
            result = outcome(member, attempt, position)
            changed = list(slots)
            if result == FOLD:
                changed[decoding] = None
            else:
                changed[decoding] = (member, attempt, FAILED, position)
            branches += [(reads, ((member, attempt),) + decodes, tail)
                         for reads, decodes, tail in
                         settle(changed, walk, None, queue, issued, lost or (result != FOLD and attempt == 2))]
        return branches

    def settle(slots, walk, decoding, queue, issued, lost):
        """The actions that follow an event at once, as branches."""
        slots = tuple(slots)
        if lost:
            return [((), (), finish(slots, walk, decoding, queue, issued))]

        # decoder
        if decoding is None and queue:
            decoding, queue = queue[0], queue[1:]
            member, attempt, _, position = slots[decoding]
            slots = _with(slots, decoding, (member, attempt, DECODING, position))

        # asks, a re-read before a new member
        def out(index):
            return slots[index] is not None and slots[index][2] == OUT

        def second_try(index):
            return slots[index] is not None and slots[index][1] == 2 and slots[index][2] != FAILED

        rereads = [k for k in (0, 1) if slots[k] is not None and slots[k][2] == FAILED and not out(1 - k)]
        if rereads:
            asks = [(k, slots[k][0], 2) for k in rereads]
        else:
            free = [k for k in (0, 1) if slots[k] is None and not out(1 - k) and not second_try(1 - k)]
            asks = []
            for k in free:
                if walk + len(asks) < survivors:
                    asks.append((k, walk + len(asks), 1))
        if not asks:
            if walk >= survivors and slots == (None, None) and decoding is None:
                return [((), (), (frozenset([Path((), (), None, None, False, frozenset())]), ()))]
            return [((), (), run(slots, walk, decoding, queue, issued, False))]

        # a pair goes out only when both fit, and a read that does not fit loses its member
        fits = max(0, budget_left - issued)
        new_walk = walk + sum(1 for _, _, attempt in asks if attempt == 1)
        if len(asks) <= fits:
            head, changed = (), slots
            for k, member, attempt in asks:
                changed = _with(changed, k, (member, attempt, OUT, issued + len(head)))
                head += ((member, attempt),)
            return [(head, (), run(changed, new_walk, decoding, queue, issued + len(head), False))]
        branches = [((), (), finish(slots, new_walk, decoding, queue, issued))]
        if fits == 1 and len(asks) == 2:
            k, member, attempt = asks[0]
            changed = _with(slots, k, (member, attempt, OUT, issued))
            head = ((member, attempt),)
            branches.append((head, (), finish(changed, new_walk, decoding, queue, issued + 1)))
        return branches

    def finish(slots, walk, decoding, queue, issued):
        """A lost member ends the job after the running decode, and a landed member may still start its own."""
        late = frozenset((s[0], s[1]) for s in slots if s is not None and s[2] == OUT)
        if decoding is not None:
            member, attempt, _, _ = slots[decoding]
            done = _with(slots, decoding, None)
            tail = finish(done, walk, None, queue, issued)
            return _prepend_decode(tail, (member, attempt))
        ended = (frozenset([Path((), (), None, None, True, late)]), ())
        if not queue:
            return ended
        member, attempt, _, position = slots[queue[0]]
        running = _with(slots, queue[0], (member, attempt, DECODING, position))
        more = finish(running, walk, queue[0], queue[1:], issued)
        return (ended[0] | more[0], ())

    paths, prefix = merge(settle((None, None), 0, None, (), 0, False))
    return Walk(paths, prefix)


def _with(slots, index, value):
    changed = list(slots)
    changed[index] = value
    return tuple(changed)


def _common(first, second):
    size = 0
    while size < min(len(first), len(second)) and first[size] == second[size]:
        size += 1
    return first[:size]


def _extend(path, reads, decodes):
    """path with reads and decodes that came before it."""
    first = decodes[0] if decodes else path.first_decode
    last = path.last_decode if path.decodes else (decodes[-1] if decodes else None)
    return Path(tuple(sorted(path.reads + reads)), tuple(sorted(path.decodes + decodes)), first, last, path.lost,
                path.late)


def _prepend_decode(tail, decode):
    paths, prefix = tail
    return frozenset(_extend(path, (), (decode,)) for path in paths), prefix
