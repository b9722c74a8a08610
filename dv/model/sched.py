"""Observation scheduler"""

from dataclasses import dataclass, field

MAX_BRANCHES = 4
AGE_MAX = 15
CREDIT_MIN = -128
CREDIT_WRAP = 64


@dataclass
class Grant:
    branch: int
    forced: bool


@dataclass
class Scheduler:
    """Decisions of sdf_obs_sched: smooth weighted round-robin with an earliest-deadline override."""
    num_branches: int = MAX_BRANCHES
    age: list = field(default_factory=lambda: [0] * MAX_BRANCHES)
    credit: list = field(default_factory=lambda: [0] * MAX_BRANCHES)
    active: list = field(default_factory=lambda: [False] * MAX_BRANCHES)

    def decide(self, requests, weights, bound):
        """One decision on a request mask; returns a Grant or None."""
        requested = [bool((requests >> b) & 1) and b < self.num_branches for b in range(MAX_BRANCHES)]
        requesting = [b for b in range(MAX_BRANCHES) if requested[b]]
        limit = max(1, bound)
        if not requesting:
            self.age = [0] * MAX_BRANCHES
            self.credit = [0] * MAX_BRANCHES
            self.active = [False] * MAX_BRANCHES
            return None

        # Take the effective age and credit
        same = all(requested[b] == self.active[b] for b in range(MAX_BRANCHES))
        age = [self.age[b] if requested[b] and self.active[b] else 0 for b in range(MAX_BRANCHES)]
        credit = [self.credit[b] if same else 0 for b in range(MAX_BRANCHES)]

        # Raise the credits
        total = sum(weights[b] for b in requesting)
        raised = {b: credit[b] + weights[b] for b in requesting}

        # Check the deadlines
        override = any(age[i] + sum(1 for j in requesting if age[j] >= age[i]) >= limit for i in requesting)
        oldest = min(requesting, key=lambda b: (-age[b], b))
        weighted = [b for b in requesting if weights[b] > 0]

        # Pick the branch
        if override or not weighted:
            branch = oldest
        else:
            branch = min(weighted, key=lambda b: (-raised[b], b))

        # Charge the grant and age the others
        value = {b: raised[b] - (total if b == branch else 0) for b in requesting}
        if max(value.values()) >= CREDIT_WRAP:
            value = {b: v - CREDIT_WRAP for b, v in value.items()}
        for b in range(MAX_BRANCHES):
            if requested[b]:
                self.credit[b] = max(value[b], CREDIT_MIN)
                self.age[b] = 0 if b == branch else min(age[b] + 1, AGE_MAX)
                self.active[b] = True
            else:
                self.credit[b] = 0
                self.age[b] = 0
                self.active[b] = False
        return Grant(branch, override or not weighted)


def grant_sequence(weights, bound, requests, num_branches=MAX_BRANCHES):
    """Granted branch (or None) of every decision, with requests a mask per decision."""
    scheduler = Scheduler(num_branches=num_branches)
    sequence = []
    for mask in requests:
        grant = scheduler.decide(mask, weights, bound)
        sequence.append(None if grant is None else grant.branch)
    return sequence


def waits(sequence, requests):
    """Decisions from each grant, or from the one before a request started, to the next grant."""
    found = {b: [] for b in range(MAX_BRANCHES)}
    since = [None] * MAX_BRANCHES
    for slot, (branch, mask) in enumerate(zip(sequence, requests)):
        for b in range(MAX_BRANCHES):
            if not (mask >> b) & 1:
                since[b] = None
            elif since[b] is None:
                since[b] = slot - 1
        if branch is not None:
            found[branch].append(slot - since[branch])
            since[branch] = slot
    return found


def longest_wait(sequence, requests):
    return max((max(w) for w in waits(sequence, requests).values() if w), default=0)


def shares(sequence, branches=MAX_BRANCHES):
    """Fraction of the granted decisions that each branch received."""
    granted = [b for b in sequence if b is not None]
    if not granted:
        return [0.0] * branches
    return [granted.count(b) / len(granted) for b in range(branches)]


def expected_shares(weights, requesting, bound):
    """Long-run shares p[i] = max(1 / B, (w[i] - d) / W) of a constant request set of at most B branches."""
    limit = max(1, bound)
    total = sum(weights[b] for b in requesting)
    if total == 0:
        return [1.0 / len(requesting) if b in requesting else 0.0 for b in range(MAX_BRANCHES)]

    # Hold branches at 1 / B until the rest, sharing the remainder by weight less d, stay above it
    held = set()
    while True:
        free = [b for b in requesting if b not in held]
        if not free:
            break
        offset = (sum(weights[b] for b in free) - total * (1.0 - len(held) / limit)) / len(free)
        low = {b for b in free if (weights[b] - offset) / total < 1.0 / limit}
        if not low:
            break
        held |= low
    result = [0.0] * MAX_BRANCHES
    for b in requesting:
        result[b] = 1.0 / limit if b in held else (weights[b] - offset) / total
    return result


def _check():
    """Quick self-check without numpy."""
    table = [((15, 1, 1, 1), 4, 0xF, (25, 25, 25, 25)),
             ((15, 15, 1, 1), 4, 0xF, (25, 25, 25, 25)),
             ((15, 1, 1, 1), 8, 0xF, (62.5, 12.5, 12.5, 12.5)),
             ((15, 15, 1, 1), 8, 0xF, (37.5, 37.5, 12.5, 12.5)),
             ((4, 0, 0, 12), 8, 0xF, (12.5, 12.5, 12.5, 62.5)),
             ((2, 1, 1, 0), 4, 0x7, (50, 25, 25, 0)),
             ((4, 2, 1, 1), 8, 0xF, (50, 25, 12.5, 12.5)),
             ((1, 1, 1, 1), 4, 0xF, (25, 25, 25, 25))]
    for weights, bound, mask, percent in table:
        requesting = [b for b in range(MAX_BRANCHES) if (mask >> b) & 1]
        want = expected_shares(weights, requesting, bound)
        assert all(abs(100 * w - p) < 1e-9 for w, p in zip(want, percent)), (weights, bound, want)
        requests = [mask] * 512
        sequence = grant_sequence(weights, bound, requests)
        longest = longest_wait(sequence, requests)
        got = shares(sequence)
        assert longest <= bound, (weights, bound, longest)
        assert all(abs(g - w) <= 0.02 for g, w in zip(got, want)), (weights, bound, got, want)
        print(f"weights {weights} bound {bound}: longest wait {longest}, "
              f"shares {[round(100 * s, 1) for s in got]} against {list(percent)}")

    # Bound 0 acts as 1, and nobody requesting leaves the decision empty
    assert grant_sequence((1, 1, 1, 1), 0, [0x1] * 8) == [0] * 8
    assert grant_sequence((1, 1, 1, 1), 4, [0, 0x2, 0]) == [None, 1, None]

    # More branches than the bound are served in turn, oldest first
    assert grant_sequence((1, 1, 1, 1), 2, [0xF] * 8) == [0, 1, 2, 3, 0, 1, 2, 3]
    print("scheduler model self-check passed")


if __name__ == "__main__":
    _check()
