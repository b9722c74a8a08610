"""Scheduler model on its own, without a simulator"""

import itertools
import random

import pytest

from model import sched


@pytest.mark.parametrize("weights, bound, mask", [
    ((1, 1, 1, 1), 4, 0xF),
    ((2, 1, 1, 0), 4, 0x7),
    ((4, 2, 1, 1), 8, 0xF),
    ((15, 1, 1, 1), 4, 0xF),
    ((15, 15, 1, 1), 4, 0xF),
    ((15, 1, 1, 1), 8, 0xF),
    ((15, 15, 1, 1), 8, 0xF),
    ((4, 0, 0, 12), 8, 0xF),
])
def test_sched_model_shares(weights, bound, mask):
    """Waits within the bound and shares over 64 decisions within 5% of the long-run share."""
    requests = [mask] * 64
    sequence = sched.grant_sequence(weights, bound, requests)
    requesting = [b for b in range(4) if (mask >> b) & 1]
    shares = sched.shares(sequence)
    target = sched.expected_shares(weights, requesting, bound)
    longest = sched.longest_wait(sequence, requests)
    print(f"weights {weights} bound {bound}: {sequence}")
    print(f"longest wait {longest}, shares {shares}, long-run {target}")
    assert longest <= bound
    assert all(abs(s - t) <= 0.05 for s, t in zip(shares, target))


def test_sched_model_bound_weights():
    """Four requesting branches at a bound of 4 or more are served within the bound for any weights."""
    checked = 0
    for bound in (4, 5, 8, 15):
        for weights in itertools.product((0, 1, 2, 3, 7, 15), repeat=4):
            requests = [0xF] * 64
            longest = sched.longest_wait(sched.grant_sequence(weights, bound, requests), requests)
            assert longest <= bound, f"weights {weights}, bound {bound}: a wait of {longest} decisions"
            checked += 1
    print(f"{checked} weight sets and bounds checked")


def test_sched_model_bound_requests():
    """Random request patterns, weights and bounds of 4 or more keep every wait within the bound."""
    rng = random.Random(7)
    for _ in range(300):
        weights = [rng.randrange(16) for _ in range(4)]
        bound = rng.randrange(4, 16)
        requests = []
        mask = rng.randrange(16)
        for _ in range(96):
            if rng.random() < 0.1:
                mask ^= 1 << rng.randrange(4)
            requests.append(mask)
        sequence = sched.grant_sequence(weights, bound, requests)
        for slot, (branch, mask) in enumerate(zip(sequence, requests)):
            assert (branch is None) == (mask == 0), f"slot {slot}: {branch} with requests {mask:x}"
            assert branch is None or (mask >> branch) & 1, f"slot {slot}: branch {branch} does not request"
        longest = sched.longest_wait(sequence, requests)
        assert longest <= bound, f"weights {weights}, bound {bound}, requests {requests}: wait {longest}"


def test_sched_model_self_check():
    sched._check()
