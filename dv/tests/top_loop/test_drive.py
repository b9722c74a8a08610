"""Closed loop at full drive on every branch of the default build"""

from pathlib import Path

import pytest

from common.sim import CheckFailed
from drive_tests import ACLR_GAIN_DB, ADAPTATIONS, EXTRA_BRANCH, LOUDER_ADAPTATIONS, LOWER_LAG_BRANCH


@pytest.fixture(scope="module")
def drive():
    from common.sim import run_figures, run_top
    return run_figures(run_top, "drive_tests", Path(__file__).parent, 4, build_name="fixes-drive",
                       testcase="full_drive_every_branch")


def check_branch(figures, branch):
    """Failures of one branch's ten adaptations from identity."""
    accepted, slots, gain = figures["accepted"][branch], figures["slots"][branch], figures["gain_db"][branch]
    print(f"branch {branch}: {accepted} accepted in {slots} slots, ACLR lowered by {gain:.1f} dB", flush=True)
    failures = []
    if accepted < ADAPTATIONS:
        failures.append(f"branch {branch}: {accepted} adaptations in {slots} slots")
    if not gain >= ACLR_GAIN_DB:
        failures.append(f"branch {branch}: ACLR lowered by {gain:.1f} dB")
    return failures


def test_drive(drive):
    """Branches 0, 2 and 3 are accepted ten times and lower their ACLR by 20 dB, and branch 0 is accepted four
    times after the extra carrier."""
    failures = []
    for branch in range(4):
        if branch != LOWER_LAG_BRANCH:
            failures += check_branch(drive["every_branch"], branch)
    extra = drive["extra_carrier"]
    print(f"branch {EXTRA_BRANCH}: {extra['accepted']} accepted in {extra['slots']} slots with the extra carrier",
          flush=True)
    if extra["accepted"] < LOUDER_ADAPTATIONS:
        failures.append(f"branch {EXTRA_BRANCH}: {extra['accepted']} adaptations in {extra['slots']} slots after "
                        f"the extra carrier")
    if failures:
        raise CheckFailed("; ".join(failures))


def test_drive_lower_lag_branch(drive):
    """Branch 1, whose loop delay lies 0.575 sample past a whole sample, is accepted ten times, lowers its ACLR by
    20 dB and learns its held delay through a delay probe."""
    figures = drive["every_branch"]
    failures = check_branch(figures, LOWER_LAG_BRANCH)
    print(f"branch {LOWER_LAG_BRANCH}: held delay {figures['held_samples']} samples, "
          f"{'valid' if figures['held_valid'] else 'not valid'}", flush=True)
    if not figures["held_valid"]:
        failures.append(f"branch {LOWER_LAG_BRANCH}: no held delay learned")
    if failures:
        raise CheckFailed("; ".join(failures))


@pytest.mark.xfail(reason="known issue: with the extra carrier at unity gain the actuator clamps the peaks of "
                          "branch 0, which stays short of 20 dB below its identity ACLR", strict=True,
                   raises=CheckFailed)
def test_drive_extra_carrier(drive):
    """Adaptations to an extra carrier bring branch 0 20 dB below its identity ACLR."""
    gain = drive["extra_carrier"]["gain_db"]
    print(f"branch {EXTRA_BRANCH}: ACLR {gain:.1f} dB below identity with the extra carrier", flush=True)
    if not gain >= ACLR_GAIN_DB:
        raise CheckFailed(f"branch {EXTRA_BRANCH}: ACLR {gain:.1f} dB below identity with the extra carrier")
