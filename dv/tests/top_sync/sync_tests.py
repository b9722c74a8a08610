# NCO phase sync across the branches

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from model import combiner
from model.branch import run_branch, tail_latency
from model.config import BranchConfig
from tb.scenario import compare, configure, recorded, stream
from tb.top import TopEnv
from tests.top_bittrue.bittrue_tests import carrier_config, stimuli
from tests.top_corner.corner_util import TimedApb

# Offsets of the Interface specification, used where the register header lacks them
NCO_SYNC_OFFSET = 0x030
NCO_PHASE_OFFSET = 0x0D0

FREQUENCY = 0x0B1C71C7
PHASE = 0x6A3D70A4
LEVEL = complex(6000, -2000)

# The sync reaches the combiner in access clock 4, one clock before pready
SYNC_ACCESS_CLOCK = 4
SYNC_BEFORE_PREADY = 1

# Clocks for the interpolators of a restarted branch to settle on a constant input
SETTLE_CLOCKS = 300
COMPARE_CLOCKS = 300
TRAFFIC_PERIODS = 600


def sync_word(branches, carriers):
    return (branches & 0xF) | ((carriers & 0xF) << 8)


def sync_address(regs):
    offset = regs.const("NCO_SYNC") if "SDF_NCO_SYNC" in regs.map else NCO_SYNC_OFFSET
    return regs.const("GLOBAL_BASE") + offset


def phase_address(regs, branch, carrier):
    name = "SDF_BR_NCO_PHASE"
    offset = regs.const("BR_NCO_PHASE", carrier) if name in regs.map else NCO_PHASE_OFFSET + 4 * carrier
    return regs.const("BRANCH_BASE", branch) + offset


async def write_phases(env, carrier, phase):
    for branch in range(env.num_branches):
        error = await env.apb.write(phase_address(env.regs, branch, carrier), phase)
        assert not error, f"PSLVERR on BR_NCO_PHASE[{carrier}] of branch {branch}"


async def send_sync(env, branches, carriers):
    """Write NCO_SYNC and return the clock in which the command reaches the combiners."""
    error = await env.apb.write(sync_address(env.regs), sync_word(branches, carriers))
    assert not error, "PSLVERR on NCO_SYNC"
    return env.apb.completed - SYNC_BEFORE_PREADY


async def tone_on_every_branch(env):
    """Carrier 0 of every branch at one frequency with a constant input, CFR off and DPD in bypass."""
    regs = env.regs
    for branch in range(env.num_branches):
        await regs.write_carrier(branch, 0, "CAR_FREQ", FREQUENCY)
        await regs.write_carrier(branch, 0, "CAR_CTRL", 1)
        count = 40000
        env.bench.lane(branch, 0).load(np.full(count, int(LEVEL.real)), np.full(count, int(LEVEL.imag)))


def synced_tone(count, skip, pair, settle=600):
    """Model DAC pairs of the tone from skip clocks after the clock whose phase is PHASE.

    pair is that clock's pair within the carrier period, because the interpolator phases round
    the constant input differently. The model starts at least settle clocks earlier, so its
    interpolators have settled.
    """
    lead = settle + (pair - settle) % 3
    config = BranchConfig()
    config.carriers[0].enable = True
    config.carriers[0].freq = FREQUENCY
    periods = (lead + skip + count) // 3 + 2
    phase0 = (PHASE - 2 * FREQUENCY * lead) % (1 << 32)
    silent = np.zeros(periods)
    bus = combiner.combine([np.full(periods, LEVEL), silent, silent, silent], config, phase0=[phase0, 0, 0, 0])
    return run_branch(bus, config).dac.reshape(-1, 2)[lead + skip:lead + skip + count]


def branch_pairs(env, branch, first, count):
    dac = recorded(env, branch)
    return np.array([dac.get(first + k, [np.nan, np.nan]) for k in range(count)])


def check_tone(env, first, label, skip=0):
    """Every branch against the model tone from skip clocks after DAC clock first on."""
    failures = []
    for branch in range(env.num_branches):
        taken = env.bench.lane(branch, 0).accepted[-1]
        pair = (first - tail_latency() - combiner.LATENCY - taken) % 3
        expected = synced_tone(COMPARE_CLOCKS, skip, pair)
        seen = branch_pairs(env, branch, first + skip, COMPARE_CLOCKS)
        wrong = np.nonzero(np.any(seen != expected, axis=1))[0]
        if len(wrong):
            index = int(wrong[0])
            failures.append(f"{label}: branch {branch} differs from the synced tone in {len(wrong)} of "
                            f"{COMPARE_CLOCKS} clocks, first DAC clock {first + skip + index}: expected "
                            f"{expected[index]}, seen {seen[index]}")
        else:
            env.log.info(f"{label}: branch {branch} carries the tone at phase 0x{PHASE:08x} from DAC clock "
                         f"{first + skip}")
    return failures


async def soft_reset(env, branch):
    await env.regs.write_branch(branch, "BR_CTRL", 1)
    await ClockCycles(env.dut.clk, 40)
    await env.regs.write_branch(branch, "BR_CTRL", 0)


@cocotb.test()
async def sync_after_soft_reset(dut):
    """After a soft reset of branch 2 and a sync, every branch carries the tone at the loaded phase."""
    env = TopEnv(dut)
    await env.start()
    await tone_on_every_branch(env)
    await ClockCycles(dut.clk, 300)
    await soft_reset(env, 2)
    await ClockCycles(dut.clk, 300)

    # Check that the soft reset moved the phase of branch 2
    now = env.bench.clock
    apart = branch_pairs(env, 2, now - 100, 50) != branch_pairs(env, 0, now - 100, 50)
    env.log.info(f"before the sync, branch 2 differs from branch 0 in {int(np.sum(np.any(apart, axis=1)))} of 50 clocks")
    assert np.any(apart), "the soft reset left branch 2 in phase with branch 0, so the sync is not tested"

    # Sync carrier 0 of every branch
    await write_phases(env, 0, PHASE)
    sync = await send_sync(env, 0xF, 0x1)
    first = sync + combiner.SYNC_DELAY + tail_latency()
    env.log.info(f"NCO_SYNC reached the combiners in clock {sync}, synced output expected at the DAC in clock {first}")
    await ClockCycles(dut.clk, first + COMPARE_CLOCKS + 40 - env.bench.clock)
    failures = check_tone(env, first, "sync after a soft reset")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def sync_right_after_release(dut):
    """A sync that starts in the clock after the write releasing branch 2 also brings branch 2 in phase."""
    env = TopEnv(dut)
    await env.start()
    await tone_on_every_branch(env)
    await write_phases(env, 0, PHASE)
    await ClockCycles(dut.clk, 300)
    await env.regs.write_branch(2, "BR_CTRL", 1)
    await ClockCycles(dut.clk, 40)

    # Release branch 2 and start the sync write in the next clock
    timed = TimedApb(dut)
    await timed.transfer(env.regs.branch_address(2, "BR_CTRL"), True, 0)
    _, error, waits = await timed.transfer(sync_address(env.regs), True, sync_word(0xF, 0x1), drive_now=True)
    assert not error, "PSLVERR on NCO_SYNC"

    # dac_valid rises in access clock 6 of the release, which is the sync's setup clock
    rise = env.bench.valid_rises[2][-1]
    sync = rise + SYNC_ACCESS_CLOCK
    env.log.info(f"branch 2 released, dac_valid rose in clock {rise}, NCO_SYNC at the combiners in clock {sync} "
                 f"after {waits} wait states")

    # Compare once branch 2 has refilled its interpolators
    first = sync + combiner.SYNC_DELAY + tail_latency()
    await ClockCycles(dut.clk, first + SETTLE_CLOCKS + COMPARE_CLOCKS + 40 - env.bench.clock)
    failures = check_tone(env, first, "sync right after the release", skip=SETTLE_CLOCKS)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def sync_in_traffic(dut):
    """A sync of one carrier on two branches in mid-stream steps its phase and changes nothing else."""
    env = TopEnv(dut)
    await env.start()
    selected_branches = (0, 3)
    carrier = 1
    configs, stimulus = [], []
    for branch in range(env.num_branches):
        rng = np.random.default_rng(700 + branch)
        config = carrier_config(rng, BranchConfig(), (0, 1, 2, 3))
        configs.append(config)
        stimulus.append(stimuli(rng, config, TRAFFIC_PERIODS, rms=2500))
    for branch in range(env.num_branches):
        await configure(env, branch, configs[branch])
    await write_phases(env, carrier, PHASE)
    env.bench.clear_record()

    # Sync in the middle of the stream
    clocks = {}

    async def sync_later():
        while len(env.releases) < env.num_branches or env.apb.busy:
            await ClockCycles(dut.clk, 8)
        await ClockCycles(dut.clk, TRAFFIC_PERIODS * 3 // 2)
        branches = sum(1 << branch for branch in selected_branches)
        clocks["sync"] = await send_sync(env, branches, 1 << carrier)

    env.releases.clear()
    task = cocotb.start_soon(sync_later())
    first = await stream(env, range(env.num_branches), stimulus, configs)
    await task
    sync = clocks["sync"]
    env.log.info(f"NCO_SYNC of carrier {carrier} on branches {selected_branches} at the combiners in clock {sync}")

    # Compare every branch with the model, the selected ones with the phase step
    failures = []
    for branch in range(env.num_branches):
        changes = {}
        if branch in selected_branches and first[branch] is not None:
            step = sync + combiner.SYNC_DELAY - first[branch] - combiner.LATENCY
            changes["syncs"] = {carrier: [(step, PHASE)]}
        ok, _, detail = compare(env, branch, first[branch], configs[branch], stimulus[branch],
                                f"sync in traffic, branch {branch}", **changes)
        if not ok:
            failures.append(detail)
    assert not failures, "\n".join(failures)
