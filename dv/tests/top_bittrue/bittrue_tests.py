"""Bit-true top-level tests of every branch stage against the model"""

from copy import deepcopy

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from model import combiner
from model.branch import documented_latency, monitor_offset
from model.cfr_cancel import stage_latency
from model.cfr_peak import PEAK_LATENCY
from model.config import BranchConfig, CfrStageConfig
from model.dpd import ACTUATOR_LATENCY, PROTECT_LATENCY, SWAP_TO_ACTUATOR, CoefBank
from model.signals import nr_carrier
from tb.program import wait_swap_idle
from tb.scenario import compare, configure, mismatches, model_dac, phase_origin, recorded, stream
from tb.top import TopEnv

PERIODS = 1200
FREQUENCIES = [0x0B1C71C7, -0x0B1C71C7, 0x04A3D70A, -0x1638E38E, 0x1638E38E, 0]
STALE_SETTLE_CLOCKS = 8


def word(value):
    return int(value) % (1 << 32)


def pulse_shape(bandwidth=0.03, span=31):
    """Windowed sinc in Q2.14 with its energy in Q6.10."""
    offsets = np.arange(span + 1)
    shape = np.sinc(offsets * bandwidth) * (0.5 + 0.5 * np.cos(np.pi * offsets / (span + 1)))
    table = np.round(16384 * shape).astype(np.int64)
    full = np.concatenate([table[:0:-1], table])
    energy = int(np.round(1024 * np.sum((full / 16384) ** 2)))
    return table, energy


def carrier_config(rng, config, carriers, gains=None):
    for index, c in enumerate(carriers):
        table, energy = pulse_shape(bandwidth=float(rng.uniform(0.02, 0.06)))
        settings = config.carriers[c]
        settings.enable = True
        settings.freq = word(FREQUENCIES[(index + int(rng.integers(0, 6))) % len(FREQUENCIES)])
        settings.gain = int(gains[index]) if gains is not None else int(rng.integers(0x2000, 0x6000))
        settings.group = int(rng.integers(0, 2))
        settings.pulse = table
        settings.pulse_energy = energy
    groups = [config.carriers[c].group for c in carriers]
    for c in carriers:
        same = sum(1 for g in groups if g == config.carriers[c].group)
        config.carriers[c].cfr_weight = 32768 // same
    return config


def stimuli(rng, config, periods, rms, resource_blocks=51):
    out = []
    for c in range(4):
        if not config.carriers[c].enable:
            out.append(np.zeros(0))
            continue
        samples = nr_carrier(periods, seed=int(rng.integers(0, 1 << 30)), rms=rms,
                             resource_blocks=resource_blocks)
        out.append(samples)
    return out


async def run_case(env, label, configs, stimulus, lut_sets=None, counters=False):
    """Configure every branch, stream, compare and return the failures."""
    branches = list(range(env.num_branches))
    for b in branches:
        await configure(env, b, configs[b], lut_sets[b] if lut_sets else ())
        if counters:
            await clear_counters(env, b)
    env.log.info(f"{label}: configured {len(branches)} branch(es), streaming {PERIODS} periods")
    env.bench.clear_record()
    first = await stream(env, branches, stimulus, configs)
    failures = []
    results = {}
    for b in branches:
        ok, result, detail = compare(env, b, first[b], configs[b], stimulus[b], label)
        results[b] = result
        if not ok:
            failures.append(detail)
        if counters and result is not None:
            failures += await check_counters(env, b, result, label)
    return failures, results, first


async def clear_counters(env, branch):
    regs = env.regs
    await regs.write_branch(branch, "BR_CNT_SUM_SAT", 0)
    await regs.write_branch(branch, "BR_CNT_DPD_SAT", 0)
    for stage in range(2):
        for group in range(2):
            await regs.write_branch(branch, "BR_CNT_PEAK_DROP", 0, stage, group)
        for carrier in range(4):
            await regs.write_branch(branch, "BR_CNT_BUDGET_REFUSAL", 0, stage, carrier)


async def check_counters(env, branch, result, label):
    regs = env.regs
    failures = []
    expected = {("BR_CNT_SUM_SAT",): int(np.sum(result.comb["sum_saturation"])),
                ("BR_CNT_DPD_SAT",): int(np.sum(result.dpd_saturation))}
    for stage in range(2):
        for group in range(2):
            expected[("BR_CNT_PEAK_DROP", stage, group)] = result.cfr_events[stage].drop_count(group)
        for carrier in range(4):
            expected[("BR_CNT_BUDGET_REFUSAL", stage, carrier)] = result.cfr_events[stage].refusal_count(carrier)
    for key, value in expected.items():
        seen = await regs.read_branch(branch, key[0], *key[1:])
        value = min(value, 0xFFFF)
        if seen != value:
            failures.append(f"{label}: branch {branch} {key[0]}{key[1:]} reads {seen}, model {value}")
            env.log.error(failures[-1])
    peaks = [len(p) for p in result.peaks]
    grants = [len(e.grants) for e in result.cfr_events]
    drops = [len(e.drops) for e in result.cfr_events]
    refusals = [len(e.refusals) for e in result.cfr_events]
    fractions = [len(e.fractions) for e in result.cfr_events]
    env.log.info(f"{label}: branch {branch} model peaks {peaks}, grants {grants}, drops {drops}, "
                 f"refusals {refusals} of which fractions {fractions}, counters checked")
    return failures


@cocotb.test()
async def combiner_path(dut):
    """CFR off and DPD in bypass, so the DAC shows the combiner's composite."""
    env = TopEnv(dut)
    await env.start()
    failures = []
    # Four and two 20 MHz carriers, then two 100 MHz carriers
    for case, (carriers, blocks) in enumerate([((0, 1, 2, 3), 51), ((1, 3), 51), ((0, 2), 273)]):
        configs, stimulus = [], []
        for b in range(env.num_branches):
            rng = np.random.default_rng(100 + 10 * case + b)
            config = carrier_config(rng, BranchConfig(), carriers)
            configs.append(config)
            stimulus.append(stimuli(rng, config, PERIODS, rms=2500 + 1500 * case, resource_blocks=blocks))
        result, _, _ = await run_case(env, f"combiner case {case} carriers {carriers}, {blocks} RB",
                                      configs, stimulus, counters=True)
        failures += result
    assert not failures, "\n".join(failures)


@cocotb.test()
async def combiner_saturation(dut):
    """Large gains saturate the gain stage and the carrier sums."""
    env = TopEnv(dut)
    await env.start()
    configs, stimulus = [], []
    for b in range(env.num_branches):
        rng = np.random.default_rng(200 + b)
        config = carrier_config(rng, BranchConfig(), (0, 1, 2, 3), gains=[0xFFFF, 0xC000, 0x8000, 0xFFFF])
        configs.append(config)
        stimulus.append(stimuli(rng, config, PERIODS // 2, rms=9000))
    failures, _, _ = await run_case(env, "saturating sums", configs, stimulus, counters=True)
    assert not failures, "\n".join(failures)


def cfr_config(rng, carriers, thresholds, budget=0x0666, guarantee=(4, 4), pulse_len=8, leak_shift=10,
               share=0x8000):
    config = carrier_config(rng, BranchConfig(), carriers)
    for c in carriers:
        config.carriers[c].evm_budget = budget
    config.cfr = [CfrStageConfig(threshold=thresholds[s], pulse_len=pulse_len, leak_shift=leak_shift,
                                 share=share, guarantee=guarantee) for s in range(2)]
    return config


@cocotb.test()
async def cfr_path(dut):
    """Both CFR stages on, with DPD in bypass."""
    env = TopEnv(dut)
    await env.start()
    failures = []
    cases = [
        ("CFR default budgets", dict(thresholds=(14000, 13000))),
        ("CFR wider budgets", dict(thresholds=(12000, 11000), budget=0x0A00, leak_shift=13)),
        ("CFR uneven guarantees", dict(thresholds=(11000, 10000), budget=0x1000, guarantee=(6, 1),
                                       pulse_len=4)),
        ("CFR dense peaks", dict(thresholds=(8000, 7600), budget=0x4000, guarantee=(2, 2), pulse_len=2)),
        ("CFR long leak and shares past eight", dict(thresholds=(10000, 9500), budget=0xFFFF, guarantee=(7, 6),
                                                     pulse_len=16, leak_shift=20, share=0x2000)),
        ("CFR fast leak and group 1 guaranteed every generator",
         dict(thresholds=(10000, 9500), budget=0x3000, guarantee=(0, 9), pulse_len=3, leak_shift=4, share=0xE000)),
    ]
    # Run a different case on each branch, so the cases take ceil(cases / branches) rounds
    shifts = set()
    rounds = -(-len(cases) // env.num_branches)
    for round_index in range(rounds):
        configs, stimulus, labels = [], [], []
        for b in range(env.num_branches):
            case = (round_index * env.num_branches + b) % len(cases)
            label, settings = cases[case]
            rng = np.random.default_rng(300 + 10 * case + b)
            config = cfr_config(rng, (0, 1, 2, 3), **settings)
            configs.append(config)
            stimulus.append(stimuli(rng, config, PERIODS, rms=3000))
            labels.append(f"branch {b}: {label}")
        result, results, _ = await run_case(env, "; ".join(labels), configs, stimulus, counters=True)
        failures += result
        for branch_result in results.values():
            if branch_result is not None:
                shifts |= {shift for events in branch_result.cfr_events for _, _, shift in events.fractions}

    # Check that every fraction of the gate was exercised
    env.log.info(f"CFR fractions admitted with shifts {sorted(shifts)}")
    if shifts != {1, 2, 3}:
        failures.append(f"the cases admitted fractions with shifts {sorted(shifts)} only, not 1, 2 and 3")
    assert not failures, "\n".join(failures)


def random_lut(rng, scale=6000):
    lut = rng.integers(-scale, scale, (12, 64)) + 1j * rng.integers(-scale, scale, (12, 64))
    lut[0, :] += 1 << 16
    return lut


@cocotb.test()
async def dpd_path(dut):
    """Random LUTs loaded over APB and swapped in, with random lags and CFR on."""
    env = TopEnv(dut)
    await env.start()
    failures = []

    # The four-branch build loads two LUT sets per branch in case 1 only, to bound its run time.
    # Case 2 fills the LUTs over their whole 18-bit range.
    for case in (range(3) if env.num_branches == 1 else (1,)):
        configs, stimulus, lut_sets = [], [], []
        for b in range(env.num_branches):
            rng = np.random.default_rng(400 + 10 * case + b)
            config = cfr_config(rng, (0, 1, 2, 3), thresholds=(12000, 11000), budget=0x0A00) if case else \
                carrier_config(rng, BranchConfig(), (0, 2))
            config.lags = [(int(rng.integers(0, 4)), int(rng.integers(0, 4))) for _ in range(12)]
            if case == 2:
                luts = [rng.integers(-(1 << 17), 1 << 17, (12, 64)) + 1j * rng.integers(-(1 << 17), 1 << 17, (12, 64))]
            else:
                luts = [random_lut(rng) for _ in range(case + 1)]
            config.lut = luts[-1]
            configs.append(config)
            lut_sets.append(luts)
            stimulus.append(stimuli(rng, config, PERIODS // 2, rms=3500 + 2000 * case))
        result, _, _ = await run_case(env, f"DPD case {case}", configs, stimulus, lut_sets=lut_sets,
                                      counters=True)
        failures += result
    assert not failures, "\n".join(failures)


def classify(env, branch, first, config, stimulus, luts):
    """Per bus clock, which LUT set of luts the DAC pair matches (-1 none, -2 several)."""
    dac = recorded(env, branch)
    origin = phase_origin(env, branch, first)
    matches = []
    for lut in luts:
        variant = deepcopy(config)
        variant.lut = lut
        expected = model_dac(variant, stimulus, origin).dac.reshape(-1, 2)
        wrong, _, _ = mismatches(dac, first, documented_latency(), expected)
        match = np.ones(len(expected), dtype=bool)
        match[wrong] = False
        matches.append(match)
    matches = np.array(matches)
    owner = np.where(matches.sum(axis=0) == 1, np.argmax(matches, axis=0), -2)
    owner = np.where(matches.sum(axis=0) == 0, -1, owner)
    return origin, int(np.sum(owner == -1)), owner


def runs(owner):
    """Collapse a per-clock owner list to (owner, first clock, last clock), skipping ambiguous clocks."""
    segments = []
    for clock, value in enumerate(owner):
        if value == -2:
            continue
        if segments and segments[-1][0] == value:
            segments[-1][2] = clock
        else:
            segments.append([int(value), clock, clock])
    return segments


@cocotb.test()
async def dpd_swap_midstream(dut):
    """Swap and rollback while the branch streams; every DAC pair comes from exactly one bank."""
    env = TopEnv(dut)
    await env.start()
    regs = env.regs
    failures = []
    configs, stimulus, sets = [], [], []
    for b in range(env.num_branches):
        rng = np.random.default_rng(500 + b)
        config = carrier_config(rng, BranchConfig(), (0, 1, 3))
        config.lags = [(int(rng.integers(0, 4)), int(rng.integers(0, 4))) for _ in range(12)]
        table_a, table_b = random_lut(rng, 12000), random_lut(rng, 12000)
        config.lut = table_a
        configs.append(config)
        sets.append((table_a, table_b))
        stimulus.append(stimuli(rng, config, PERIODS, rms=4000))

    # Leave B in the rollback copy and A active
    for b in range(env.num_branches):
        await configure(env, b, configs[b], (sets[b][1], sets[b][0]))
        status = await regs.read_branch(b, "BR_STATUS")
        env.log.info(f"branch {b}: status 0x{status:02x} before the stream")
        if not status & regs.mask("BR_STATUS_ROLLBACK_VALID") or status & regs.mask("BR_STATUS_BYPASS"):
            failures.append(f"branch {b}: status 0x{status:02x} after two swaps, expected rollback valid and no bypass")
        await regs.write_branch(b, "BR_EVT_FLAG", 0xFFFFFFFF)

    # Swap to B and roll back to A while streaming
    branches = list(range(env.num_branches))
    env.bench.clear_record()
    commands = {}

    async def commander():
        await ClockCycles(dut.clk, 1200)
        for b in branches:
            await regs.write_branch(b, "BR_CMD", regs.pack("BR_CMD", SWAP=1))
            commands.setdefault(b, []).append(env.apb.completed)
        await ClockCycles(dut.clk, 1200)
        for b in branches:
            await regs.write_branch(b, "BR_CMD", regs.pack("BR_CMD", ROLLBACK=1))
            commands.setdefault(b, []).append(env.apb.completed)

    task = cocotb.start_soon(commander())
    first = await stream(env, branches, stimulus, configs)
    await task
    latency = documented_latency()
    delays = set()
    for b in branches:
        origin, unmatched, owner = classify(env, b, first[b], configs[b], stimulus[b], sets[b])
        segments = runs(owner)
        env.log.info(f"branch {b}: bank segments {segments}, commands at {commands[b]}")
        pattern = [s[0] for s in segments]
        if unmatched or pattern != [0, 1, 0]:
            failures.append(f"branch {b}: DAC clocks matched banks as {segments}, {unmatched} clocks match no bank; "
                            f"expected A, then B after the swap, then A after the rollback")
            continue
        for index, command in enumerate(commands[b]):
            switch = first[b] + latency + segments[index + 1][1]
            env.log.info(f"branch {b}: command {index} written in clock {command}, "
                         f"new bank on the DAC from clock {switch} ({switch - command} clocks later)")
            delays.add(switch - command)
        flags = await regs.read_branch(b, "BR_EVT_FLAG")
        if not flags & regs.mask("EVT_SWAP_DONE"):
            failures.append(f"branch {b}: SWAP_DONE flag not set after swap and rollback (flags 0x{flags:x})")

        # Follow the same commands in the bank model and read the active view back
        bank = CoefBank()
        bank.load(sets[b][1])
        bank.swap()
        bank.load(sets[b][0])
        bank.swap()
        bank.swap()
        bank.rollback()
        failures += await check_bank(env, b, bank, "after swap and rollback")
    # The strobe is at the branch in access clock 4, one clock before pready, and the
    # bank samples it at the edge that ends that clock.
    expected_delay = -1 + 1 + SWAP_TO_ACTUATOR - 1 + ACTUATOR_LATENCY + PROTECT_LATENCY
    if delays != {expected_delay}:
        failures.append(f"swap and rollback reach the DAC {sorted(delays)} clocks after pready, "
                        f"expected {expected_delay}")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def protection_peak_trip(dut):
    """A peak over the limit trips the branch and ramps its output down."""
    env = TopEnv(dut)
    await env.start()
    regs = env.regs
    failures = []
    configs, stimulus = [], []
    ramps = [37, 2, 200, 1]
    for b in range(env.num_branches):
        rng = np.random.default_rng(600 + b)
        config = carrier_config(rng, BranchConfig(), (0, 2))
        config.carriers[0].gain = 0x4000
        signal = stimuli(rng, config, PERIODS // 2, rms=3000)
        level = np.max(np.abs(signal[0][:300]))
        signal[0][400 + 17 * b] = complex(26000, -9000)
        config.protect.peak_limit = int(25000 ** 2)
        config.protect.ramp_len = ramps[b % len(ramps)]
        configs.append(config)
        stimulus.append(signal)
        env.log.info(f"branch {b}: early carrier level {level:.0f}, limit 25000, ramp {config.protect.ramp_len}")
    for b in range(env.num_branches):
        await configure(env, b, configs[b])
        await regs.write_branch(b, "BR_EVT_FLAG", 0xFFFFFFFF)
        await regs.write_branch(b, "BR_EVT_ENABLE", regs.mask("EVT_TRIP"))
    env.bench.clear_record()
    first = await stream(env, list(range(env.num_branches)), stimulus, configs)
    for b in range(env.num_branches):
        ok, result, detail = compare(env, b, first[b], configs[b], stimulus[b], f"peak trip ramp {configs[b].protect.ramp_len}")
        if not ok:
            failures.append(detail)
        elif result.protect.trip_pair is None:
            failures.append(f"branch {b}: the model did not trip, so the case checks nothing")
        status = await regs.read_branch(b, "BR_STATUS")
        flags = await regs.read_branch(b, "BR_EVT_FLAG")
        irq = int(dut.irq.value) >> b & 1
        env.log.info(f"branch {b}: status 0x{status:02x}, flags 0x{flags:x}, irq {irq}")
        if not status & regs.mask("BR_STATUS_TRIPPED") or not flags & regs.mask("EVT_TRIP") or not irq:
            failures.append(f"branch {b}: after the trip status 0x{status:02x}, flags 0x{flags:x}, irq {irq}")

        # Clear the trip and the flag
        await regs.write_branch(b, "BR_CMD", regs.pack("BR_CMD", TRIP_CLEAR=1))
        await regs.write_branch(b, "BR_EVT_FLAG", regs.mask("EVT_TRIP"))
        await ClockCycles(dut.clk, 4)
        status = await regs.read_branch(b, "BR_STATUS")
        irq = int(dut.irq.value) >> b & 1
        if status & regs.mask("BR_STATUS_TRIPPED") or irq:
            failures.append(f"branch {b}: after TRIP_CLEAR status 0x{status:02x}, irq {irq}")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def group_power_limit(dut):
    """A 6 dB step on one group's carrier trips that group and removes its carriers."""
    env = TopEnv(dut)
    await env.start()
    regs = env.regs
    failures = []
    configs, stimulus = [], []
    for b in range(env.num_branches):
        rng = np.random.default_rng(700 + b)
        config = carrier_config(rng, BranchConfig(), (0, 1, 2, 3))
        loud = b % 2
        for c in range(4):
            config.carriers[c].group = 0 if c < 2 else 1
        signal = stimuli(rng, config, PERIODS, rms=2500)
        loud_carrier = 2 * loud
        signal[loud_carrier][PERIODS // 2:] *= 2
        config.group_limit.window_log2 = 7 + b

        # Put the loud group's limit between its model power before and after the step,
        # and the other group's well above its own
        windows = model_dac(config, signal, 0).comb["group_windows"]
        before = windows[0] < 3 * PERIODS // 2 - 40
        loud_group = config.carriers[loud_carrier].group
        limits = [int(1.6 * np.max(windows[1 + g])) for g in range(2)]
        limits[loud_group] = int((np.max(windows[1 + loud_group][before]) +
                                  np.max(windows[1 + loud_group][~before])) / 2)
        config.group_limit.limit = tuple(limits)
        env.log.info(f"branch {b}: group limits {config.group_limit.limit}, window 2^{7 + b} samples")
        configs.append(config)
        stimulus.append(signal)
    for b in range(env.num_branches):
        await configure(env, b, configs[b])
        await regs.write_branch(b, "BR_EVT_FLAG", 0xFFFFFFFF)
    env.bench.clear_record()
    first = await stream(env, list(range(env.num_branches)), stimulus, configs)
    for b in range(env.num_branches):
        ok, result, detail = compare(env, b, first[b], configs[b], stimulus[b], "group limit")
        if not ok:
            failures.append(detail)
            continue
        trips = result.comb["group_trips"]
        expected_groups = sorted({g for _, g in trips})
        env.log.info(f"branch {b}: model group trips {trips}")
        if not trips:
            failures.append(f"branch {b}: the model did not trip a group, so the case checks nothing")
        status = await regs.read_branch(b, "BR_STATUS")
        flags = await regs.read_branch(b, "BR_EVT_FLAG")
        tripped = (status & regs.mask("BR_STATUS_GROUP_TRIPPED")) >> regs.shift("BR_STATUS_GROUP_TRIPPED")
        events = (flags & regs.mask("EVT_GROUP_TRIP")) >> regs.shift("EVT_GROUP_TRIP")
        want = sum(1 << g for g in expected_groups)
        env.log.info(f"branch {b}: GROUP_TRIPPED {tripped:02b}, GROUP_TRIP flags {events:02b}, model {want:02b}")
        if tripped != want or events != want:
            failures.append(f"branch {b}: GROUP_TRIPPED {tripped:02b} and flags {events:02b}, model {want:02b}")
        await regs.write_branch(b, "BR_CMD", regs.pack("BR_CMD", GROUP_TRIP_CLEAR=3))
        status = await regs.read_branch(b, "BR_STATUS")
        if status & regs.mask("BR_STATUS_GROUP_TRIPPED"):
            failures.append(f"branch {b}: GROUP_TRIPPED still set after GROUP_TRIP_CLEAR (status 0x{status:02x})")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def underflow_gaps(dut):
    """Missing samples become zeros and are counted per carrier."""
    env = TopEnv(dut)
    await env.start()
    regs = env.regs
    failures = []
    configs, stimulus, gaps = [], [], []
    for b in range(env.num_branches):
        rng = np.random.default_rng(800 + b)
        config = carrier_config(rng, BranchConfig(), (0, 1, 2, 3))
        signal = stimuli(rng, config, PERIODS, rms=3000)
        counts = []
        config.protect.window_log2 = 8
        config.group_limit.window_log2 = 9
        for c in range(4):
            config.carriers[c].meter_window = 6
            positions = rng.choice(np.arange(10, PERIODS // 3), size=5 * c + 3 * b + 1, replace=False)
            signal[c][positions] = np.nan
            counts.append(len(positions))
        configs.append(config)
        stimulus.append(signal)
        gaps.append(counts)
    for b in range(env.num_branches):
        await configure(env, b, configs[b])
        for c in range(4):
            await regs.write_branch(b, "BR_CNT_UNDERFLOW", 0, c)
        await regs.write_branch(b, "BR_EVT_FLAG", 0xFFFFFFFF)

    # Read the counters after the gaps and before the samples run out
    seen = {}

    async def reader():
        await ClockCycles(dut.clk, 2 * PERIODS)
        for b in range(env.num_branches):
            seen[b] = [await regs.read_branch(b, "BR_CNT_UNDERFLOW", c) for c in range(4)]
            seen[(b, "flags")] = await regs.read_branch(b, "BR_EVT_FLAG")
            for c in range(4):
                value = await regs.read_branch(b, "BR_CARRIER_POWER", c)
                seen[(b, "power", c)] = (value, env.apb.completed)
            for name, args in (("BR_MEAN_POWER", ()), ("BR_PEAK_POWER", ()), ("BR_GROUP_POWER", (0,)),
                               ("BR_GROUP_POWER", (1,))):
                value = await regs.read_branch(b, name, *args)
                seen[(b, name) + args] = (value, env.apb.completed)

    task = cocotb.start_soon(reader())
    env.bench.clear_record()
    first = await stream(env, list(range(env.num_branches)), stimulus, configs)
    await task
    for b in range(env.num_branches):
        ok, _, detail = compare(env, b, first[b], configs[b], stimulus[b], "underflow gaps")
        if not ok:
            failures.append(detail)
        flags = seen[(b, "flags")] & regs.mask("EVT_UNDERFLOW")
        env.log.info(f"branch {b}: underflow counters {seen[b]}, gaps {gaps[b]}, flags 0x{flags:x}")
        if seen[b] != gaps[b] or flags != 0xF:
            failures.append(f"branch {b}: underflow counters {seen[b]} and flags 0x{flags:x}, gaps {gaps[b]}")

        # Carrier power of the window that ended last before the read
        bus = model_dac(configs[b], stimulus[b], 0).comb
        for c in range(4):
            value, clock = seen[(b, "power", c)]
            window = configs[b].carriers[c].meter_window
            results = combiner.carrier_power(bus["carrier_sample_power"][c], window)
            shown = first[b] + 3 * ((np.arange(len(results)) + 1) * (1 << window) - 1) + 7
            # A live register returns its value of access clock 3, two clocks before pready
            sampled = clock - 2
            candidates = {int(results[k]) for k in range(len(results)) if shown[k] <= sampled
                          and (k + 1 == len(results) or shown[k + 1] > sampled)}
            env.log.info(f"branch {b} carrier {c}: power {value} read in clock {clock}, model {sorted(candidates)}")
            if value not in candidates:
                failures.append(f"branch {b} carrier {c}: BR_CARRIER_POWER {value}, model {sorted(candidates)}")

        # Group, mean and peak power of the windows that ended last before each read
        result = model_dac(configs[b], stimulus[b], phase_origin(env, b, first[b]))
        last, power0, power1 = result.comb["group_windows"]
        shown = first[b] + combiner.LATENCY + last + 4
        checks = [("BR_GROUP_POWER", (0,), shown, power0), ("BR_GROUP_POWER", (1,), shown, power1)]
        length = 1 << (configs[b].protect.window_log2 - 1)
        window = result.protect_window_start
        lead = (-window) % length
        ends = -lead + (np.arange(len(result.protect.mean_power)) + 1) * length - 1
        shown = first[b] + combiner.LATENCY + monitor_offset() + ends + 6
        checks += [("BR_MEAN_POWER", (), shown, result.protect.mean_power),
                   ("BR_PEAK_POWER", (), shown, result.protect.peak_power)]
        for name, args, shown, values in checks:
            value, clock = seen[(b, name) + args]
            sampled = clock - 2
            index = np.nonzero(shown <= sampled)[0]
            expected = int(values[index[-1]]) if len(index) else 0
            env.log.info(f"branch {b}: {name}{args} {value} read in clock {clock}, model {expected}")
            if value != expected:
                failures.append(f"branch {b}: {name}{args} reads {value}, model {expected}")
    assert not failures, "\n".join(failures)


async def check_bank(env, branch, bank, label, entries=((0, 0), (3, 17), (7, 63), (11, 40))):
    """BR_STATUS and a few active-bank entries against the bank model."""
    regs = env.regs
    failures = []
    status = await regs.read_branch(branch, "BR_STATUS")
    for field, value in bank.status().items():
        seen = (status & regs.mask(f"BR_STATUS_{field}")) >> regs.shift(f"BR_STATUS_{field}")
        if seen != value:
            failures.append(f"branch {branch} {label}: BR_STATUS.{field} is {seen}, model {value}")
    if not bank.bypass:
        for term, entry in entries:
            for part, value in ((0, bank.lut()[term, entry].real), (1, bank.lut()[term, entry].imag)):
                seen = await regs.read_lut(branch, term, entry, part, active=True)
                seen = seen - (1 << 32) if seen & (1 << 31) else seen
                if seen != int(value):
                    failures.append(f"branch {branch} {label}: active LUT {term}.{entry}.{part} reads {seen}, "
                                    f"model {int(value)}")
    for failure in failures:
        env.log.error(failure)
    env.log.info(f"branch {branch} {label}: status 0x{status:02x}, model {bank.status()}")
    return failures


@cocotb.test()
async def dpd_rollback_to_bypass(dut):
    """The first swap after reset saves bypass, and a rollback returns the output to bypass exactly."""
    env = TopEnv(dut)
    await env.start()
    regs = env.regs
    failures = []
    configs, stimulus, banks = [], [], []
    for b in range(env.num_branches):
        rng = np.random.default_rng(900 + b)
        config = carrier_config(rng, BranchConfig(), (0, 2, 3))
        config.lags = [(int(rng.integers(0, 4)), int(rng.integers(0, 4))) for _ in range(12)]
        bank = CoefBank()
        bank.load(random_lut(rng, 9000))
        bank.swap()
        config.lut = bank.lut()
        configs.append(config)
        banks.append(bank)
        stimulus.append(stimuli(rng, config, PERIODS // 2, rms=4000))
    for b in range(env.num_branches):
        await configure(env, b, configs[b], (banks[b].lut(),))
        failures += await check_bank(env, b, banks[b], "after the first swap")
    first = await stream(env, list(range(env.num_branches)), stimulus, configs)
    for b in range(env.num_branches):
        ok, _, detail = compare(env, b, first[b], configs[b], stimulus[b], "LUT after the first swap")
        if not ok:
            failures.append(detail)

    # Roll back in soft reset and stream the same samples again
    for b in range(env.num_branches):
        await regs.write_branch(b, "BR_CTRL", 1)
        await regs.write_branch(b, "BR_CMD", regs.pack("BR_CMD", ROLLBACK=1))
        await wait_swap_idle(regs, b)
        banks[b].rollback()
        configs[b].lut = banks[b].lut()
        failures += await check_bank(env, b, banks[b], "after the rollback")
    env.bench.clear_record()
    first = await stream(env, list(range(env.num_branches)), stimulus, configs)
    for b in range(env.num_branches):
        ok, _, detail = compare(env, b, first[b], configs[b], stimulus[b], "bypass after the rollback")
        if not ok:
            failures.append(detail)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def protection_mean_trip(dut):
    """A level step pushes the window energy over the mean limit and trips the branch."""
    env = TopEnv(dut)
    await env.start()
    regs = env.regs
    failures = []
    configs, stimulus = [], []
    for b in range(env.num_branches):
        rng = np.random.default_rng(1000 + b)
        config = carrier_config(rng, BranchConfig(), (0, 1))
        signal = stimuli(rng, config, PERIODS, rms=2500)
        signal[0][PERIODS // 2:] *= 3
        config.protect.window_log2 = 9 + b
        config.protect.ramp_len = 50 + 30 * b

        # Put the limit at half the model's mean power after the step
        quiet = model_dac(config, signal, 0).u.reshape(-1)
        power = quiet.real ** 2 + quiet.imag ** 2
        step = 6 * (PERIODS // 2)
        after = np.mean(power[step + 400:6 * PERIODS])
        config.protect.mean_limit = int(0.5 * after)
        env.log.info(f"branch {b}: mean limit {config.protect.mean_limit}, window 2^{config.protect.window_log2}")
        configs.append(config)
        stimulus.append(signal)
    for b in range(env.num_branches):
        await configure(env, b, configs[b])
    first = await stream(env, list(range(env.num_branches)), stimulus, configs)
    for b in range(env.num_branches):
        ok, result, detail = compare(env, b, first[b], configs[b], stimulus[b], "mean trip")
        if not ok:
            failures.append(detail)
        elif result.protect.trip_pair is None:
            failures.append(f"branch {b}: the model did not trip, so the case checks nothing")
        else:
            env.log.info(f"branch {b}: model trip at bus clock {result.protect.trip_pair}")
        status = await regs.read_branch(b, "BR_STATUS")
        if not status & regs.mask("BR_STATUS_TRIPPED"):
            failures.append(f"branch {b}: not tripped after the step (status 0x{status:02x})")
        await regs.write_branch(b, "BR_CMD", regs.pack("BR_CMD", TRIP_CLEAR=1))
    assert not failures, "\n".join(failures)


@cocotb.test()
async def retune_and_gain_step(dut):
    """A carrier retune and a gain step in mid-stream with both CFR stages on."""
    env = TopEnv(dut)
    await env.start()
    regs = env.regs
    failures = []
    configs, stimulus, plans = [], [], []
    for b in range(env.num_branches):
        rng = np.random.default_rng(1100 + b)
        config = cfr_config(rng, (0, 1, 2, 3), thresholds=(12000, 11000), budget=0x0A00)
        configs.append(config)
        stimulus.append(stimuli(rng, config, PERIODS, rms=3000))
        plans.append((1 + b % 3, word(FREQUENCIES[(b + 2) % len(FREQUENCIES)] + 0x00123456),
                      (b + 2) % 4, int(rng.integers(0x5000, 0x7000))))
    for b in range(env.num_branches):
        await configure(env, b, configs[b])
    written = {}

    async def writer():
        await ClockCycles(dut.clk, 1500)
        for b, (carrier, freq, _, _) in enumerate(plans):
            await regs.write_carrier(b, carrier, "CAR_FREQ", freq)
            written[(b, "freq")] = env.apb.completed
        await ClockCycles(dut.clk, 600)
        for b, (_, _, carrier, gain) in enumerate(plans):
            await regs.write_carrier(b, carrier, "CAR_GAIN", gain)
            written[(b, "gain")] = env.apb.completed

    task = cocotb.start_soon(writer())
    env.bench.clear_record()
    first = await stream(env, list(range(env.num_branches)), stimulus, configs)
    await task
    for b, (freq_carrier, freq, gain_carrier, gain) in enumerate(plans):
        if first[b] is None:
            failures.append(f"branch {b}: no aligned first handshake")
            continue

        # A write is seen from access clock 4; F(T) is the frequency of clock T - 11 and
        # the gain is taken at the accepting clock.
        seen_from = written[(b, "freq")] - 1
        retune_clock = seen_from + 11 - (first[b] + combiner.LATENCY)
        seen_from = written[(b, "gain")] - 1
        gain_period = -(-(seen_from - first[b]) // 3)
        env.log.info(f"branch {b}: carrier {freq_carrier} retuned to 0x{freq:08x} from bus clock {retune_clock}, "
                     f"carrier {gain_carrier} gain 0x{gain:04x} from period {gain_period}")

        # The retune marks the carrier's spill entries stale, as both detectors are on
        mark_clock = written[(b, "freq")] - 1 - (first[b] + combiner.LATENCY)
        ok, detail = compare_with_mark(env, b, first[b], configs[b], stimulus[b], "retune and gain step",
                                       mark_clock, 1 << freq_carrier,
                                       retunes={freq_carrier: [(retune_clock, freq)]},
                                       gain_steps={gain_carrier: [(gain_period, gain)]})
        if not ok:
            failures.append(detail)

        # Check that the retune alone set a mark, not the gain write
        marks = await regs.read_branch(b, "BR_CFR_STALE")
        if marks != 1 << freq_carrier:
            failures.append(f"branch {b}: BR_CFR_STALE 0b{marks:04b} after the retune of carrier {freq_carrier}")
    assert not failures, "\n".join(failures)


def compare_with_mark(env, branch, first, config, stimulus, label, mark_clock, mask, **changes):
    """compare() after an operator write that sets BR_CFR_STALE bits in bus clock mark_clock.

    A peak decided 8 clocks or more after the write uses the mark and one decided earlier
    can use either, so every split of the peaks decided in between is tried.
    """
    settled = mark_clock + STALE_SETTLE_CLOCKS
    origin = phase_origin(env, branch, first) if first is not None else None
    if origin is None:
        ok, _, detail = compare(env, branch, first, config, stimulus, label, **changes)
        return ok, detail

    # List the peaks decided between the write and the settled mark
    result = model_dac(config, stimulus, origin, stale_marks=[(settled, mask)], **changes)
    stage_clocks = stage_latency(PEAK_LATENCY)
    decided = sorted({clock + stage * stage_clocks for stage, events in enumerate(result.cfr_events)
                      for clock, _, _ in events.grants
                      if mark_clock <= clock + stage * stage_clocks < settled})
    env.log.info(f"{label}: branch {branch} carriers 0b{mask:04b} marked stale from bus clock {mark_clock}, "
                 f"{len(decided)} peaks decided in the next {STALE_SETTLE_CLOCKS} clocks")

    # Try the settled mark first, then each of those peaks as the first to see it
    dac = recorded(env, branch)
    for start in [settled] + decided:
        expected = result.dac if start == settled else \
            model_dac(config, stimulus, origin, stale_marks=[(start, mask)], **changes).dac
        wrong, _, _ = mismatches(dac, first, documented_latency(), expected.reshape(-1, 2))
        if len(wrong) == 0:
            env.log.info(f"{label}: branch {branch} follows the mark from bus clock {start}")
            ok, _, detail = compare(env, branch, first, config, stimulus, label,
                                    stale_marks=[(start, mask)], **changes)
            return ok, detail
    ok, _, detail = compare(env, branch, first, config, stimulus, label, stale_marks=[(settled, mask)], **changes)
    return ok, detail


@cocotb.test()
async def group_reassignment(dut):
    """BR_GROUP changes in mid-stream with pulses in flight; samples keep the group they were taken with."""
    env = TopEnv(dut)
    await env.start()
    regs = env.regs
    failures = []
    configs, stimulus, words = [], [], []
    for b in range(env.num_branches):
        rng = np.random.default_rng(1200 + b)
        config = cfr_config(rng, (0, 1, 2, 3), thresholds=(11000, 10000), budget=0x1000)
        configs.append(config)
        stimulus.append(stimuli(rng, config, PERIODS, rms=3000))
        words.append(config.group_word ^ (0b0101 << (b % 2)))
    for b in range(env.num_branches):
        await configure(env, b, configs[b])
    written = {}

    async def writer():
        await ClockCycles(dut.clk, 1700)
        for b in range(env.num_branches):
            await regs.write_branch(b, "BR_GROUP", words[b])
            written[b] = env.apb.completed

    task = cocotb.start_soon(writer())
    env.bench.clear_record()
    first = await stream(env, list(range(env.num_branches)), stimulus, configs)
    await task
    for b in range(env.num_branches):
        if first[b] is None:
            failures.append(f"branch {b}: no aligned first handshake")
            continue

        # The new groups apply to samples accepted from access clock 4 of the write
        period = -(-(written[b] - 1 - first[b]) // 3)
        steps = {c: [(period, (words[b] >> c) & 1)] for c in range(4)}
        env.log.info(f"branch {b}: BR_GROUP 0x{configs[b].group_word:x} -> 0x{words[b]:x} from period {period}")
        ok, result, detail = compare(env, b, first[b], configs[b], stimulus[b], "group reassignment",
                                     group_steps=steps)
        if not ok:
            failures.append(detail)
        elif result is not None:
            env.log.info(f"branch {b}: model grants {[len(e.grants) for e in result.cfr_events]}")
    assert not failures, "\n".join(failures)
