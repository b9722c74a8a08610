"""Scheduler model on its own, without a simulator"""

import itertools

import pytest

from model import sched


def all_requesting(count, slots=64):
    return [(1 << count) - 1] * slots


@pytest.mark.parametrize("weights, bound, branches", [
    ((1, 1, 1, 1), 4, 4),
    ((2, 1, 1, 0), 4, 3),
    ((4, 2, 1, 1), 8, 4),
    ((15, 1, 1, 1), 4, 4),
    ((15, 15, 1, 1), 4, 4),
])
def test_sched_model_cases(weights, bound, branches):
    requests = all_requesting(branches)
    sequence = sched.grant_sequence(weights, bound, requests)
    longest = max(max(w) for w in sched.waits(sequence, requests, bound).values() if w)
    shares = sched.shares(sequence)
    target = sched.expected_shares(weights, list(range(branches)), bound)
    print(f"weights {weights} bound {bound}: {sequence}")
    print(f"longest wait {longest}, shares {shares}, expected {target}")
    assert longest <= bound
    assert all(abs(s - t) <= 0.05 for s, t in zip(shares, target))


def test_sched_model_bound_exhaustive():
    """Weight sets of four requesting branches keep every wait within a bound of at least 4."""
    checked = 0
    for bound in (4, 5, 8, 15):
        for weights in itertools.product((0, 1, 2, 3, 7, 15), repeat=4):
            requests = all_requesting(4, 64)
            sequence = sched.grant_sequence(weights, bound, requests)
            waits = sched.waits(sequence, requests, bound)
            longest = max(max(w) for w in waits.values() if w)
            assert longest <= bound, f"weights {weights}, bound {bound}: a wait of {longest} slots"
            checked += 1
    print(f"{checked} weight sets and bounds checked")


def test_sched_model_requests_change():
    """Branches that start and stop requesting are served within the bound from their start."""
    requests = [0x1] * 5 + [0xF] * 20 + [0x6] * 10 + [0x0] * 3 + [0x9] * 10
    sequence = sched.grant_sequence((3, 1, 2, 1), 4, requests)
    for slot, (branch, mask) in enumerate(zip(sequence, requests)):
        assert (branch is None) == (mask == 0), f"slot {slot}: {branch} with requests {mask:x}"
        assert branch is None or (mask >> branch) & 1, f"slot {slot}: branch {branch} does not request"
    longest = max(max(w) for w in sched.waits(sequence, requests, 4).values() if w)
    assert longest <= 4


def test_sched_model_self_check():
    sched._check()
