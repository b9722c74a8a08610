"""Configure a branch in soft reset, stream carriers and compare the DAC with the model"""

import numpy as np

from cocotb.triggers import ClockCycles

from model import branch as branch_model
from model import combiner
from .program import load_lut, program_branch, swap

# Clocks are counted from the release, the pready clock of the write that clears
# SOFT_RESET. The branch clear goes low in that clock, dac_valid rises one clock
# later, and the NCO phases are 0 this many clocks after the release.
PHASE_ZERO_AFTER_RELEASE = 23
DAC_VALID_AFTER_RELEASE = 1

# The monitor's first window starts with the pair at its input in the release clock
PROTECT_WINDOW_AFTER_RELEASE = 0
TAIL_PERIODS = 80

# The flush ends 21 clocks after the release, and the cadence picks one of the next three
FIRST_ACCEPT_AFTER_RELEASE = (22, 23, 24)


async def configure(env, branch, config, lut_sets=()):
    """Hold the branch in soft reset and write every setting and LUT set."""
    regs = env.regs
    await regs.write_branch(branch, "BR_CTRL", 1)
    await program_branch(regs, branch, config)
    for lut in lut_sets:
        await load_lut(regs, branch, lut)
        await swap(regs, branch)


async def stream(env, branches, stimuli, configs, extra_clocks=260):
    """Load every enabled carrier, release soft reset and wait until the DAC has shown it all.

    stimuli[b][c] holds complex integer samples, with NaN for a gap that leaves tvalid
    low for one cadence clock. Returns the first accepting clock per branch.
    """
    bench = env.bench
    starts = {}
    longest = 0
    for b in branches:
        for c in range(4):
            if configs[b].carriers[c].enable:
                samples = np.asarray(stimuli[b][c], dtype=np.complex128)
                valid = ~np.isnan(samples)
                assert valid[0], "a stimulus must not start with a gap"
                samples = np.where(valid, samples, 0)
                lane = bench.lane(b, c)
                starts[(b, c)] = (len(lane.accepted), len(lane.gaps_taken))
                lane.load(samples.real.astype(np.int64), samples.imag.astype(np.int64), valid)
                longest = max(longest, len(samples))
    releases = env.releases
    env.release_errors = {}
    for b in branches:
        await env.regs.write_branch(b, "BR_CTRL", 0)
        releases[b] = env.apb.completed
    await ClockCycles(env.dut.clk, 3 * (longest + TAIL_PERIODS) + branch_model.documented_latency() + extra_clocks)

    first = {}
    for b in branches:
        # dac_valid rises in the pready clock of the write that clears SOFT_RESET
        rises = [r for r in bench.valid_rises[b] if r >= releases[b] - 8]
        if not rises or rises[0] != releases[b] + DAC_VALID_AFTER_RELEASE:
            env.release_errors[b] = (f"branch {b}: SOFT_RESET cleared with pready in clock {releases[b]}, "
                                     f"dac_valid rose in {rises[:1]}")
            env.log.warning(env.release_errors[b])
        accepted = [bench.lane(b, c).accepted[starts[(b, c)][0]] for c in range(4)
                    if configs[b].carriers[c].enable and len(bench.lane(b, c).accepted) > starts[(b, c)][0]]
        first[b] = min(accepted) if accepted else None

        # The first sample is taken at the first cadence-0 clock after the flush
        if first[b] is not None and first[b] - releases[b] not in FIRST_ACCEPT_AFTER_RELEASE:
            env.log.error(f"branch {b}: first sample taken {first[b] - releases[b]} clocks after the "
                          f"release, expected one of {FIRST_ACCEPT_AFTER_RELEASE}")
            first[b] = None
        if len(set(accepted)) > 1:
            env.log.error(f"branch {b}: carriers took their first sample at clocks {accepted}")
            first[b] = None
        for c in range(4):
            if configs[b].carriers[c].enable:
                lane = bench.lane(b, c)
                taken = sorted(lane.accepted[starts[(b, c)][0]:] + lane.gaps_taken[starts[(b, c)][1]:])
                steps = np.diff(taken)
                if len(taken) != len(stimuli[b][c]) or np.any(steps != 3):
                    env.log.error(f"branch {b} carrier {c}: {len(taken)} of {len(stimuli[b][c])} "
                                  f"samples taken, steps {sorted(set(steps.tolist()))}")
                    first[b] = None
    return first


def model_dac(config, stimulus, origin, retunes=None, gain_steps=None, group_steps=None, syncs=None,
              stale_marks=None):
    """Model DAC samples per bus clock for a stimulus that starts at the first period after a flush.

    origin is the first handshake clock less the clock of NCO phase 0. Zeros follow the
    stimulus, as the carriers underflow once their samples run out. stale_marks lists
    (bus clock, BR_CFR_STALE mask) as run_cfr() takes them.
    """
    stimulus = [np.concatenate([np.nan_to_num(np.asarray(s, dtype=np.complex128)), np.zeros(TAIL_PERIODS)])
                for s in stimulus]
    phase0 = [(2 * config.carriers[c].freq * (combiner.LATENCY + origin)) % (1 << 32) for c in range(4)]
    bus = combiner.combine(stimulus, config, phase0=phase0, window_start=-origin - combiner.LATENCY,
                           retunes=retunes, gain_steps=gain_steps, group_steps=group_steps, syncs=syncs)
    release = -origin - PHASE_ZERO_AFTER_RELEASE
    window = release + PROTECT_WINDOW_AFTER_RELEASE - combiner.LATENCY - branch_model.monitor_offset()
    return branch_model.run_branch(bus, config, protect_window_start=window, stale_marks=stale_marks)


def recorded(env, branch):
    clocks, samples = env.bench.dac(branch)
    return {int(clock): pair for clock, pair in zip(clocks, samples.reshape(-1, 2))}


def mismatches(dac, first, latency, expected):
    got = np.array([dac.get(first + latency + u, [np.nan, np.nan]) for u in range(len(expected))])
    missing = int(np.sum(np.isnan(got.real[:, 0])))
    wrong = np.nonzero(np.any(got != expected, axis=1))[0]
    return wrong, got, missing


def phase_origin(env, branch, first):
    """t1 - T0, with t1 the first handshake and T0 the clock of NCO phase 0 after the release."""
    release = env.releases.get(branch)
    if release is None or first is None:
        return None
    return first - release - PHASE_ZERO_AFTER_RELEASE


def matching_latencies(env, branch, first, config, stimulus, latencies):
    """Every latency at which the DAC matches the model exactly."""
    origin = phase_origin(env, branch, first) if first is not None else None
    if origin is None:
        return []
    dac = recorded(env, branch)
    expected = model_dac(config, stimulus, origin).dac.reshape(-1, 2)
    found = []
    for latency in latencies:
        wrong, _, missing = mismatches(dac, first, latency, expected)
        if len(wrong) == 0:
            found.append(latency)
    return found


def compare(env, branch, first, config, stimulus, label, **changes):
    """Bit-true comparison of one branch's DAC with the model; returns (ok, result, details)."""
    latency = branch_model.documented_latency()
    origin = phase_origin(env, branch, first) if first is not None else None
    if origin is None:
        detail = f"{label}: branch {branch} has no aligned first handshake after a release"
        env.log.error(detail)
        return False, None, detail
    dac = recorded(env, branch)
    result = model_dac(config, stimulus, origin, **changes)
    expected = result.dac.reshape(-1, 2)
    wrong, got, missing = mismatches(dac, first, latency, expected)
    unresolved = [clock for clock in env.bench.unresolved
                  if first + latency <= clock < first + latency + len(expected)]
    if unresolved:
        detail = f"{label}: dac_valid or dac_data held X or Z in {len(unresolved)} clocks from clock {unresolved[0]}"
        env.log.error(detail)
        return False, result, detail
    if len(wrong) == 0:
        env.log.info(f"{label}: branch {branch} matches the model in all {len(expected)} clocks "
                     f"(first handshake {origin + PHASE_ZERO_AFTER_RELEASE} clocks after the release)")
        return True, result, ""
    index = int(wrong[0])
    detail = (f"{label}: branch {branch} differs in {len(wrong)} of {len(expected)} clocks "
              f"({missing} not recorded), first at bus clock {index} (DAC clock {first + latency + index}): "
              f"expected {expected[index]}, seen {got[index]}")
    env.log.error(detail)
    return False, result, detail
