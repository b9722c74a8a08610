"""Observation scheduler"""

from dataclasses import dataclass, field

MAX_BRANCHES = 4
WEIGHT_MAX = 15
BOUND_MAX = 15


@dataclass
class Grant:
    slot: int
    branch: int
    rule: str


@dataclass
class Scheduler:
    """Grant sequence from the requests, weights and bound alone.

    Smooth weighted round-robin picks the branch, unless for some s at least s
    requesting branches are due within the next s slots, in which case the
    earliest deadline wins. A branch is due at its last grant, or at the slot
    in which its request started, plus the bound.
    """
    weights: tuple = (1, 1, 1, 1)
    bound: int = 4
    credit: list = field(default_factory=lambda: [0] * MAX_BRANCHES)
    deadline: list = field(default_factory=lambda: [None] * MAX_BRANCHES)
    slot: int = 0

    @property
    def effective_bound(self):
        return max(1, self.bound)

    def decide(self, requests):
        """Consume one slot and return the Grant, or None when nobody requests."""
        slot = self.slot
        self.slot += 1
        bound = self.effective_bound
        requesting = [b for b in range(MAX_BRANCHES) if (requests >> b) & 1]

        # Start or drop each branch's deadline and credit
        for b in range(MAX_BRANCHES):
            if b not in requesting:
                self.deadline[b] = None
                self.credit[b] = 0
            elif self.deadline[b] is None:
                self.deadline[b] = slot + bound
        if not requesting:
            return None

        # Add the weights
        total = 0
        for b in requesting:
            self.credit[b] += self.weights[b]
            total += self.weights[b]

        # Pick by deadline when the slack is gone, else by credit
        if self._urgent(requesting, slot):
            branch = min(requesting, key=lambda b: (self.deadline[b], b))
            rule = "deadline"
        else:
            branch = min(requesting, key=lambda b: (-self.credit[b], b))
            rule = "weight"

        # Charge the grant
        self.credit[branch] -= total
        self.deadline[branch] = slot + bound
        return Grant(slot, branch, rule)

    def _urgent(self, requesting, slot):
        due = sorted(self.deadline[b] - slot for b in requesting)
        return any(offset < s for s, offset in enumerate(due, start=1))


def grant_sequence(weights, bound, requests):
    """Granted branch (or None) of every slot, with requests a mask per slot."""
    scheduler = Scheduler(weights=tuple(weights), bound=bound)
    sequence = []
    for mask in requests:
        grant = scheduler.decide(mask)
        sequence.append(None if grant is None else grant.branch)
    return sequence


def waits(sequence, requests, bound):
    """Slots from each request start or grant to the next grant, per branch."""
    found = {b: [] for b in range(MAX_BRANCHES)}
    since = [None] * MAX_BRANCHES
    for slot, (branch, mask) in enumerate(zip(sequence, requests)):
        for b in range(MAX_BRANCHES):
            if not (mask >> b) & 1:
                since[b] = None
            elif since[b] is None:
                since[b] = slot
        if branch is not None:
            found[branch].append(slot - since[branch])
            since[branch] = slot
    return found


def shares(sequence, branches=MAX_BRANCHES):
    """Fraction of the granted slots that each branch received."""
    granted = [b for b in sequence if b is not None]
    if not granted:
        return [0.0] * branches
    return [granted.count(b) / len(granted) for b in range(branches)]


def expected_shares(weights, requesting, bound):
    """Long-run shares: every branch gets at least one over the bound, the rest goes by weight."""
    bound = max(1, bound)
    floor = 1.0 / bound
    result = {}
    rest = [b for b in requesting]
    left = 1.0

    # Lift a branch whose weighted share falls below the floor, until none does
    while rest:
        total = sum(weights[b] for b in rest)
        low = [b for b in rest if total == 0 or weights[b] * left / total < floor]
        if not low:
            for b in rest:
                result[b] = weights[b] * left / total
            break
        for b in low:
            result[b] = floor
            rest.remove(b)
            left -= floor
    return [result.get(b, 0.0) for b in range(MAX_BRANCHES)]


def _check():
    """Quick self-check without numpy."""
    all_four = [0xF] * 64
    cases = [((1, 1, 1, 1), 4, all_four),
             ((2, 1, 1, 0), 4, [0x7] * 64),
             ((4, 2, 1, 1), 8, all_four),
             ((15, 1, 1, 1), 4, all_four),
             ((15, 15, 1, 1), 4, all_four)]
    for weights, bound, requests in cases:
        sequence = grant_sequence(weights, bound, requests)
        requesting = [b for b in range(MAX_BRANCHES) if requests[0] >> b & 1]
        longest = max(max(w) for b, w in waits(sequence, requests, bound).items() if w)
        got = shares(sequence)
        want = expected_shares(weights, requesting, bound)
        assert longest <= bound, (weights, bound, longest)
        assert all(abs(g - w) <= 0.05 for g, w in zip(got, want)), (weights, got, want)
        print(f"weights {weights} bound {bound}: longest wait {longest}, "
              f"shares {[round(s, 3) for s in got]}, expected {[round(s, 3) for s in want]}")

    # Bound 0 acts as 1, so a lone branch is granted every slot
    assert grant_sequence((1, 1, 1, 1), 0, [0x1] * 8) == [0] * 8

    # Nobody requesting leaves the slot idle
    assert grant_sequence((1, 1, 1, 1), 4, [0, 0x2, 0]) == [None, 1, None]
    print("scheduler model self-check passed")


if __name__ == "__main__":
    _check()
