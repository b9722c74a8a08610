"""Input-to-output latency of the top level"""

import re
from pathlib import Path

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from model.branch import documented_latency
from model.config import BranchConfig, CfrStageConfig
from tb.scenario import (DAC_VALID_AFTER_RELEASE, FIRST_ACCEPT_AFTER_RELEASE, compare, configure,
                         matching_latencies, stream)
from tb.top import TopEnv

ROOT = Path(__file__).resolve().parents[3]
IMPULSE = 24000
LEAD = 60
BACKGROUND = 8000
CANCEL_BUDGET = 0xFFFF
TAIL = 60
SEARCH = 40


def stated_latency():
    """The latency in the Interface specification table, or None if it is not a number."""
    text = (ROOT / "doc" / "interface.rst").read_text()
    match = re.search(r"first DAC sample that contains it\s*\n\s*-\s*(\S+)", text)
    if match and re.fullmatch(r"\d+", match.group(1)):
        return int(match.group(1))
    return None


def pulse_table(length):
    """A raised-cosine main lobe of the given length, in Q2.14."""
    offsets = np.arange(32)
    table = np.where(offsets < length, 16384 * 0.5 * (1 + np.cos(np.pi * offsets / max(length, 1))), 0)
    return np.round(table).astype(np.int64)


def configurations(seed):
    """Register settings that must not move the latency, with the carrier that gets the impulse."""
    rng = np.random.default_rng(seed)
    configs = []

    # Plain carrier 0 at DC, unity gain, CFR off, DPD in bypass
    base = BranchConfig()
    base.carriers[0].enable = True
    configs.append(("base", base, 0, ()))

    # Carrier frequencies, gains and both groups
    for carrier, freq, gain, group in [(1, 0x0E38E38E, 0x4000, 1), (2, 0xF1C71C72, 0x7FFF, 0),
                                       (3, 0x2AAAAAAB, 0x2000, 1), (0, 0x12345678, 0x5A82, 1)]:
        config = BranchConfig()
        for c in range(4):
            config.carriers[c].enable = True
            config.carriers[c].freq = int(rng.integers(0, 1 << 32))
            config.carriers[c].group = int(rng.integers(0, 2))
        config.carriers[carrier].freq = freq
        config.carriers[carrier].gain = gain
        config.carriers[carrier].group = group
        configs.append((f"carrier {carrier} freq 0x{freq:08x} gain 0x{gain:04x} group {group}",
                        config, carrier, ()))

    # CFR thresholds, pulse lengths, budgets and shares, all above the impulse
    for length in (2, 9, 16):
        config = BranchConfig()
        config.carriers[0].enable = True
        for c in range(4):
            config.carriers[c].pulse = pulse_table(length)
            config.carriers[c].pulse_energy = int(rng.integers(1, 1 << 16))
            config.carriers[c].evm_budget = int(rng.integers(0, CANCEL_BUDGET))
        config.cfr = [CfrStageConfig(threshold=30000 + 100 * length, pulse_len=length,
                                     leak_shift=int(rng.integers(4, 16)), share=int(rng.integers(0, 1 << 16)),
                                     guarantee=(int(rng.integers(0, 9)), int(rng.integers(0, 9))))
                      for _ in range(2)]
        configs.append((f"CFR pulse length {length}", config, 0, ()))

    # CFR cancelling the impulse on a steady carrier (marked by its budget), so pulses run
    # through the gate
    for length, threshold in ((4, 28000), (16, 27000)):
        config = BranchConfig()
        config.carriers[0].enable = True
        config.carriers[0].cfr_weight = 32768
        config.carriers[0].evm_budget = CANCEL_BUDGET
        table = pulse_table(length)
        config.carriers[0].pulse = table
        full = np.concatenate([table[:0:-1], table])
        config.carriers[0].pulse_energy = int(np.round(1024 * np.sum((full / 16384) ** 2)))
        config.cfr = [CfrStageConfig(threshold=threshold - 1000 * stage, pulse_len=length, leak_shift=10)
                      for stage in range(2)]
        configs.append((f"CFR cancelling at pulse length {length}", config, 0, ()))

    # DPD out of bypass with random LUTs and lags, then a second swap
    for variant in range(2):
        config = BranchConfig()
        config.carriers[0].enable = True
        config.lags = [(int(rng.integers(0, 4)), int(rng.integers(0, 4))) for _ in range(12)]
        luts = []
        for _ in range(variant + 1):
            lut = rng.integers(-4096, 4096, (12, 64)) + 1j * rng.integers(-4096, 4096, (12, 64))
            lut[0, :] += 1 << 16
            luts.append(lut)
        config.lut = luts[-1]
        configs.append((f"DPD LUT after {variant + 1} swap(s)", config, 0, luts))
    return configs


def impulse_stimulus(config, carrier):
    stimulus = []
    cancelling = config.carriers[carrier].evm_budget == CANCEL_BUDGET
    for c in range(4):
        samples = np.zeros(LEAD + TAIL, dtype=np.complex128)
        if cancelling and c == carrier:
            samples[:] = BACKGROUND
        if c == carrier:
            samples[LEAD] += complex(IMPULSE, -(IMPULSE // 3))
        stimulus.append(samples if config.carriers[c].enable else np.zeros(0))
    return stimulus


@cocotb.test()
async def latency_under_configurations(dut):
    """The impulse response matches the model at one fixed latency in every configuration and branch."""
    env = TopEnv(dut)
    await env.start()
    expected = documented_latency()
    stated = stated_latency()
    env.log.info(f"latency from the unit documents: {expected} clocks, stated in the interface: {stated}")
    assert expected is not None, "the unit documents do not give every latency"

    found = {}
    branches = list(range(env.num_branches))
    configs = configurations(seed=7)

    # Give every branch its own configuration in each round
    rounds = (len(configs) + env.num_branches - 1) // env.num_branches
    for round_index in range(rounds):
        chosen = [configs[(round_index * env.num_branches + b) % len(configs)] for b in branches]
        for b, (label, config, carrier, luts) in zip(branches, chosen):
            await configure(env, b, config, luts)
        env.log.info(f"round {round_index}: {[item[0] for item in chosen]}")
        stimuli = [impulse_stimulus(item[1], item[2]) for item in chosen]
        env.bench.clear_record()
        first = await stream(env, branches, stimuli, [item[1] for item in chosen])

        # Search the clock offset at which the whole response matches
        for b, (label, config, carrier, luts) in zip(branches, chosen):
            matches = matching_latencies(env, b, first[b], config, stimuli[b],
                                         range(expected - SEARCH, expected + SEARCH + 1))
            found[(label, b)] = sorted(set(matches))
            env.log.info(f"{label}: branch {b} matches at latencies {matches}")
            if not matches:
                compare(env, b, first[b], config, stimuli[b], label)

    values = {key: tuple(value) for key, value in found.items()}
    env.log.info(f"latencies seen: {sorted(set(values.values()))}")
    assert all(len(v) == 1 for v in values.values()), f"no single matching latency: {values}"
    assert len(set(values.values())) == 1, f"latency moves with the configuration or branch: {values}"
    measured = next(iter(values.values()))[0]
    env.log.info(f"measured latency {measured} clocks from the accepting handshake to the first output pair")
    assert measured == expected, f"measured {measured} clocks, the unit documents give {expected}"
    assert stated is not None, f"the Interface specification does not state the latency (measured {measured})"
    assert measured == stated, f"measured {measured} clocks, the Interface specification states {stated}"


@cocotb.test()
async def soft_reset_release_timing(dut):
    """dac_valid falls and rises in access clock 6 of the BR_CTRL writes, and tready resumes after the flush."""
    env = TopEnv(dut)
    await env.start()
    regs = env.regs
    failures = []
    for b in range(env.num_branches):
        config = BranchConfig()
        config.carriers[b % 4].enable = True
        for attempt in range(3):
            await regs.write_branch(b, "BR_CTRL", 1)
            set_clock = env.apb.completed
            await configure(env, b, config)
            await ClockCycles(dut.clk, attempt)
            first = await stream(env, [b], [impulse_stimulus(config, b % 4)] * (b + 1),
                                 [config] * (b + 1), extra_clocks=0)
            falls = [f for f in env.bench.valid_falls[b] if f >= set_clock - 8]
            rises = [r for r in env.bench.valid_rises[b] if r >= env.releases[b] - 8]
            env.log.info(f"branch {b}: set with pready in {set_clock}, dac_valid fell in {falls[:1]}; "
                         f"cleared with pready in {env.releases[b]}, dac_valid rose in {rises[:1]}, "
                         f"first sample {None if first[b] is None else first[b] - env.releases[b]} clocks later")
            if falls[:1] != [set_clock + DAC_VALID_AFTER_RELEASE]:
                failures.append(f"branch {b}: SOFT_RESET set with pready in clock {set_clock}, "
                                f"dac_valid fell in {falls[:1]}")
            if b in env.release_errors:
                failures.append(env.release_errors[b])
            if first[b] is None:
                failures.append(f"branch {b}: the first sample after the release is not in "
                                f"{FIRST_ACCEPT_AFTER_RELEASE} clocks")
    assert not failures, "\n".join(failures)
