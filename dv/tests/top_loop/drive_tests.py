# Closed loop at full drive on every branch

import time

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from scipy import signal

from model import combiner, engine
from model.dpd import ACTUATOR_LATENCY, PROTECT_LATENCY
from model.config import BranchConfig
from nr.waveform import nco_word
from tb.apb import ApbMaster
from tb.bench import NUM_CARRIERS, start_clock_and_reset
from tb.loop import (CHUNK_CLOCKS, SAMPLE_RATE, LoopBench, Receiver, RfSwitch, band_limited, delay_taps,
                     loop_amplifiers, through_amplifier)
from tb.regs import Registers
from common.sim import write_figures
from tests.top_loop.loop_model import CARRIER_RATE, CHANNEL_BANDWIDTH, CHANNEL_SPACING, LOOP_BASIS_COUNT, loop_basis

# One period of every carrier waveform is one slot
PERIOD = 8192
SLOT = 3 * PERIOD
BUILD_SLOT = 8192
CAPTURE = 2048

# Drive that puts every capture's peak node at 56 or more. The PA models saturate 1.6 times
# higher than in the other loop tests, so they compress by about 1 dB there and the table can
# still invert them.
SATURATION_SCALE = 1.6
WIDE_RMS = 6000
WIDE_PEAK = 29000
NARROW_RMS = 3500
NARROW_PEAK = 14750
PEAK_SPACING = 256
NARROW_BANDWIDTH = 19.08e6
NARROW_OFFSETS = (-100e6, 100e6)
EXTRA_OFFSET = 30e6
EXTRA_RMS = 1000
PEAK_NODE = 56

# Branch 2 carries the two narrow carriers, and branch 0 gets the extra carrier later
NARROW_BRANCH = 2
EXTRA_BRANCH = 0

# Branch 1 has a PA with a negative first memory tap, which pulls the integer search to the lower lag,
# and a path 0.2 sample longer than the others, which puts its loop delay 0.575 past a whole sample.
# Software never writes its held delay.
LOWER_LAG_BRANCH = 1
LOWER_LAG_TAP = -0.08 + 0.03j
LOWER_LAG_EXTRA = 0.2

ADAPTATIONS = 10
MAX_SLOTS = 16
LOUDER_ADAPTATIONS = 4
ACLR_GAIN_DB = 20.0
ACLR_SAMPLES = 16384
POLL_CLOCKS = 512

# Observation loop of the closed-loop tests
RECEIVER_DELAY = 16.375
RECEIVER_GAIN = 0.7
SETTLE = 400
SWITCH_SETTLE = SETTLE - CHUNK_CLOCKS - 40
EXPECTED_LAG = 2 * (ACTUATOR_LATENCY + PROTECT_LATENCY) + 2 * CHUNK_CLOCKS + RECEIVER_DELAY
LAG_FIRST = int(round(EXPECTED_LAG)) - 8
REFERENCE_FLOOR = 1500 ** 2
OBSERVATION_FLOOR = 1050 ** 2
UNITY = 0x3F800000

# Part of the receiver delay that the drive loop moves into each branch's path to the switch
PATH_DELAY = 8

# Record at the same point of the periodic waveforms every time, clear of a swap
RECORD_PHASE = 16
RECORD_LEAD = 100


class DelayedAmplifier:
    """Streaming PA model followed by the branch's own path delay to the switch.

    A whole delay is a plain shift, so the samples of such a path are exactly
    those of a receiver that holds the same delay itself.
    """

    def __init__(self, amplifier, delay):
        self.amplifier = amplifier
        self.taps = np.eye(1, int(delay) + 1, int(delay))[0] if delay == int(delay) else delay_taps(delay)
        self.state = np.zeros(len(self.taps) - 1, dtype=np.complex128)

    def __call__(self, chunk):
        joined = np.concatenate([self.state, self.amplifier(chunk)])
        self.state = joined[len(joined) - len(self.state):]
        return np.convolve(joined, self.taps, mode="valid") if len(self.taps) > 1 else joined


class PlanBench(LoopBench):
    """Loop bench that plays a list of (carrier, waveform) on each branch, with optional path delays."""

    def __init__(self, dut, plan, path_delays=None, **options):
        super().__init__(dut, len(plan), [entries[0][1] for entries in plan], **options)
        if path_delays is not None:
            self.amplifiers = [DelayedAmplifier(amplifier, delay)
                               for amplifier, delay in zip(self.amplifiers, path_delays)]
        self.plan = [[(carrier, [int(v.real) & 0xFFFF | (int(v.imag) & 0xFFFF) << 16 for v in waveform])
                      for carrier, waveform in entries] for entries in plan]

    def add(self, branch, carrier, waveform):
        words = [int(v.real) & 0xFFFF | (int(v.imag) & 0xFFFF) << 16 for v in waveform]
        self.plan[branch].append((carrier, words))

    def valid_word(self):
        return sum(1 << (branch * NUM_CARRIERS + carrier)
                   for branch, entries in enumerate(self.plan) for carrier, _ in entries)

    def _carrier_word(self):
        word = 0
        for branch, entries in enumerate(self.plan):
            position = self.positions[branch]
            for carrier, words in entries:
                word |= words[position % len(words)] << ((branch * NUM_CARRIERS + carrier) * 32)
            self.positions[branch] += 1
        return word


def peaked(bandwidth, rms, peak, seed, rounds=3):
    """Periodic band-limited noise with a band-limited peak of the given magnitude every PEAK_SPACING samples.

    Every capture then holds a peak at the drive level, where plain noise of the same power
    would peak anywhere from 6 dB to 11 dB over its RMS.
    """
    noise = band_limited(PERIOD, bandwidth, rms, CARRIER_RATE, seed).astype(np.complex128)
    frequencies = np.fft.fftfreq(PERIOD, 1 / CARRIER_RATE)
    pulse = np.fft.ifft((np.abs(frequencies) <= bandwidth / 2).astype(float))
    pulse = (pulse / pulse[0]).real
    centres = np.arange(0, PERIOD, PEAK_SPACING)
    waveform = noise.copy()

    # Raise each peak to the wanted magnitude, allowing for the tails of its neighbours
    for _ in range(rounds):
        for centre in centres:
            value = waveform[centre]
            waveform += (peak - abs(value)) * np.exp(1j * np.angle(value)) * np.roll(pulse, centre)
    return np.round(waveform.real) + 1j * np.round(waveform.imag)


def waveforms():
    """Carrier waveforms per branch, and the extra carrier."""
    plan = []
    for branch in range(4):
        if branch == NARROW_BRANCH:
            plan.append([(carrier, peaked(NARROW_BANDWIDTH, NARROW_RMS, NARROW_PEAK, 40 + carrier))
                         for carrier in range(len(NARROW_OFFSETS))])
        else:
            plan.append([(0, peaked(CHANNEL_BANDWIDTH, WIDE_RMS, WIDE_PEAK, 30 + branch))])
    extra = band_limited(PERIOD, NARROW_BANDWIDTH, EXTRA_RMS, CARRIER_RATE, 50)
    return plan, extra


def offsets(branch, extra=False):
    if branch == NARROW_BRANCH:
        return list(NARROW_OFFSETS)
    return [0.0, EXTRA_OFFSET] if extra else [0.0]


def composite(entries, branch, extra=False):
    """DPD input of one period of a branch's carriers, from the combiner model."""
    config = BranchConfig()
    inputs = [np.zeros(3 * PERIOD) for _ in range(NUM_CARRIERS)]
    for (carrier, waveform), offset in zip(entries, offsets(branch, extra)):
        config.carriers[carrier].enable = True
        config.carriers[carrier].freq = nco_word(offset)
        inputs[carrier] = np.tile(waveform, 3)
    bus = combiner.combine(inputs, config)
    return np.asarray(bus["x"]).reshape(-1)[2 * 3 * PERIOD:4 * 3 * PERIOD]


def smallest_capture_peak(x):
    """Smallest peak node over every capture position of a periodic DPD input."""
    amplitude = np.abs(np.concatenate([x, x[:CAPTURE]]))
    peaks = np.lib.stride_tricks.sliding_window_view(amplitude, CAPTURE).max(axis=1)[:len(x)]
    return int(peaks.min()) >> 9


def channel_power(frequencies, density, center, width):
    band = np.abs(frequencies - center) <= width / 2
    return float(density[band].sum() * (frequencies[1] - frequencies[0]))


def leakage(samples, amplifier, branch):
    """Worst adjacent-channel leakage in dBc, by Welch PSD of the PA output."""
    output = through_amplifier(samples, amplifier)
    frequencies, density = signal.welch(output, fs=SAMPLE_RATE, window="blackmanharris", nperseg=4096,
                                        return_onesided=False, detrend=False)
    if branch == NARROW_BRANCH:
        width, spacing, centers = NARROW_BANDWIDTH, 20e6, NARROW_OFFSETS
    else:
        width, spacing, centers = CHANNEL_BANDWIDTH, CHANNEL_SPACING, (0.0,)
    worst = -np.inf
    for center in centers:
        main = channel_power(frequencies, density, center, width)
        for side in (-spacing, spacing):
            worst = max(worst, 10 * np.log10(channel_power(frequencies, density, center + side, width) / main))
    return worst


class DriveLoop:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.apb = ApbMaster(dut, timeout=4000)
        self.regs = Registers(self.apb)
        self.plan, self.extra = waveforms()
        self.amplifiers = loop_amplifiers(4)
        for amplifier in self.amplifiers:
            amplifier.saturation *= SATURATION_SCALE
        taps = [list(row) for row in self.amplifiers[LOWER_LAG_BRANCH].taps]
        taps[0][1] = LOWER_LAG_TAP
        self.amplifiers[LOWER_LAG_BRANCH].taps = tuple(tuple(row) for row in taps)

        # Split the receiver delay, so that branch 1 alone can have a longer path
        path_delays = [PATH_DELAY + LOWER_LAG_EXTRA * (branch == LOWER_LAG_BRANCH) for branch in range(4)]
        receiver = Receiver(delay=RECEIVER_DELAY - PATH_DELAY, gain=RECEIVER_GAIN, noise_rms=4.0, seed=11)
        self.bench = PlanBench(dut, self.plan, path_delays, amplifiers=self.amplifiers, receiver=receiver,
                               switch=RfSwitch(settle_clocks=SWITCH_SETTLE))
        self.apb.counter = lambda: self.bench.clock

    async def start(self):
        regs = self.regs
        await start_clock_and_reset(self.dut)
        await ClockCycles(self.dut.clk, 4)
        self.bench.start()
        await ClockCycles(self.dut.clk, 2)
        self.dut.s_axis_tvalid.value = self.bench.valid_word()
        for branch, entries in enumerate(self.plan):
            for (carrier, _), offset in zip(entries, offsets(branch)):
                await regs.write_carrier(branch, carrier, "CAR_FREQ", nco_word(offset))
                await regs.write_carrier(branch, carrier, "CAR_CTRL", 1)
        self.max_basis = (await regs.read_global("BUILD2") & regs.mask("BUILD2_MAX_BASIS")) >> \
            regs.shift("BUILD2_MAX_BASIS")

        # Write the engine settings of the loop
        for t, (term, power) in enumerate(loop_basis(self.max_basis)):
            await regs.write_engine("ENG_BASIS", term | (power << 4), t)
        for name, data in (("ENG_BASIS_COUNT", LOOP_BASIS_COUNT), ("ENG_LAG", LAG_FIRST | (1 << 8)),
                           ("ENG_LAMBDA", 0), ("ENG_GAIN_RE", UNITY), ("ENG_CAP_LEN", CAPTURE),
                           ("ENG_SETTLE", SETTLE), ("ENG_SLOT_LEN", BUILD_SLOT), ("ENG_CAP_HOLD", 0),
                           ("ENG_REF_FLOOR", REFERENCE_FLOOR), ("ENG_OBS_FLOOR", OBSERVATION_FLOOR)):
            await regs.write_engine(name, data)

        # Hold the loop delay of the narrow pair, as a radio's software does once it has calibrated it
        if NARROW_BRANCH < len(self.plan):
            held = int(round(8 * EXPECTED_LAG))
            await regs.write_engine_branch(NARROW_BRANCH, "ENG_BR_LAG", held | regs.mask("ENG_BR_LAG_VALID"))
            self.log.info(f"branch {NARROW_BRANCH}: held delay {held} eighths for a loop delay of {EXPECTED_LAG}")
        self.log.info(f"carriers on, {LOOP_BASIS_COUNT} basis terms, {CAPTURE}-sample captures, lags "
                      f"{LAG_FIRST} to {LAG_FIRST + 15}, slot {SLOT} clocks")

    async def outcome(self, branch):
        word = await self.regs.read_engine_branch(branch, "ENG_BR_OUTCOME")
        return word & self.regs.mask("ENG_BR_OUTCOME_CODE"), word >> 16

    async def identity(self, branch):
        """Identity coefficients written and built."""
        regs = self.regs
        for term in range(self.max_basis):
            await regs.write_coef(branch, term, 0, UNITY if term == 0 else 0)
            await regs.write_coef(branch, term, 1, 0)
        _, count = await self.outcome(branch)
        await regs.write_engine_branch(branch, "ENG_BR_CMD", 1)
        busy = regs.mask("ENG_BR_STATUS_BUILD_BUSY")
        while await regs.read_engine_branch(branch, "ENG_BR_STATUS") & busy:
            await ClockCycles(self.dut.clk, 64)
        code, seen = await self.outcome(branch)
        assert code == 0 and seen == count + 1, f"branch {branch}: identity build ended with code {code}"

    async def enable(self, branch, on=True):
        await self.regs.write_engine_branch(branch, "ENG_BR_CTRL", int(on) | (1 << 4))

    async def records(self, branches):
        """DAC samples of each branch from the same point of the waveform period."""
        wait = (RECORD_PHASE - self.bench.clock) % SLOT
        await ClockCycles(self.dut.clk, wait if wait >= RECORD_LEAD else wait + SLOT)
        tasks = {branch: cocotb.start_soon(self.bench.record(branch, ACLR_SAMPLES)) for branch in branches}
        return {branch: await task for branch, task in tasks.items()}

    async def leakages(self, branches, label):
        recorded = await self.records(branches)
        result = {}
        for branch, samples in recorded.items():
            result[branch] = leakage(samples, self.amplifiers[branch], branch)
            node = int(np.abs(samples).max()) >> 9
            self.log.info(f"branch {branch} {label}: ACLR {result[branch]:.1f} dBc, DAC peak node {node}")
        return result

    async def adapt(self, branches, wanted, max_slots=MAX_SLOTS):
        """Adapt the branches together until each has `wanted` accepted slots; returns slots and accepts."""
        counts = {branch: (await self.outcome(branch))[1] for branch in branches}
        accepted = {branch: 0 for branch in branches}
        slots = {branch: 0 for branch in branches}
        for branch in branches:
            await self.enable(branch)
        active = set(branches)
        limit = self.bench.clock + (max_slots * len(branches) + 2) * SLOT
        while active:
            assert self.bench.clock < limit, f"adaptation did not finish by clock {limit}"
            await ClockCycles(self.dut.clk, POLL_CLOCKS)
            for branch in sorted(active):
                code, count = await self.outcome(branch)
                if count == counts[branch]:
                    continue
                slots[branch] += (count - counts[branch]) % 65536
                counts[branch] = count
                accepted[branch] += code == engine.OUTCOME_OK
                self.log.info(f"branch {branch} slot {slots[branch]}: outcome {code}, "
                              f"{accepted[branch]} accepted, clock {self.bench.clock}")
                if accepted[branch] >= wanted or slots[branch] >= max_slots:
                    await self.enable(branch, False)
                    active.discard(branch)
        await ClockCycles(self.dut.clk, 500)
        return slots, accepted


@cocotb.test()
async def full_drive_every_branch(dut):
    """Adapt every branch ten times from identity at a peak node of 56 or more, then branch 0 to an extra carrier.

    The loop delay of branch 1 lies 0.575 sample past a whole sample, and the integer search takes its lower lag.
    The figures are written for the checks of test_drive.py.
    """
    started = time.monotonic()
    loop = DriveLoop(dut)

    # Check the drive on the model's DPD input
    for branch, entries in enumerate(loop.plan):
        node = smallest_capture_peak(composite(entries, branch))
        loop.log.info(f"branch {branch}: every {CAPTURE}-sample capture reaches peak node {node} or more")
        assert node >= PEAK_NODE, f"branch {branch}: a capture can peak at node {node}"

    await loop.start()
    for branch in range(4):
        await loop.identity(branch)
    await loop.regs.write_engine("ENG_SLOT_LEN", SLOT)
    first = await loop.leakages(range(4), "identity")

    # Adapt every branch ten times from identity
    slots, accepted = await loop.adapt(list(range(4)), ADAPTATIONS)
    last = await loop.leakages(range(4), "after ten adaptations")
    gains = [first[branch] - last[branch] for branch in range(4)]
    for branch in range(4):
        loop.log.info(f"branch {branch}: {accepted[branch]} accepted in {slots[branch]} slots, ACLR lowered by "
                      f"{gains[branch]:.1f} dB")

    # Read the held delay that branch 1 learned from a slot of its own
    regs = loop.regs
    held = await regs.read_engine_branch(LOWER_LAG_BRANCH, "ENG_BR_LAG")
    eighths = held & regs.mask("ENG_BR_LAG_EIGHTHS")
    loop.log.info(f"branch {LOWER_LAG_BRANCH}: ENG_BR_LAG {held:#07x}, {eighths / 8} samples against a loop "
                  f"delay of {EXPECTED_LAG + LOWER_LAG_EXTRA:.3f}")
    every_branch = dict(slots=[slots[branch] for branch in range(4)],
                        accepted=[accepted[branch] for branch in range(4)], gain_db=gains,
                        held_valid=bool(held & regs.mask("ENG_BR_LAG_VALID")), held_samples=eighths / 8)

    # Enable a further carrier on a branch whose table is in service, and adapt to it
    branch = EXTRA_BRANCH
    entries = loop.plan[branch] + [(1, loop.extra)]
    louder = composite(entries, branch, extra=True)
    louder_identity = leakage(louder, loop.amplifiers[branch], branch)
    loop.log.info(f"branch {branch}: extra carrier at {EXTRA_OFFSET / 1e6:.0f} MHz, identity ACLR "
                  f"{louder_identity:.1f} dBc and peak node {int(np.abs(louder).max()) >> 9} in the model")
    loop.bench.add(branch, 1, loop.extra)
    dut.s_axis_tvalid.value = loop.bench.valid_word()
    await loop.regs.write_carrier(branch, 1, "CAR_FREQ", nco_word(EXTRA_OFFSET))
    await loop.regs.write_carrier(branch, 1, "CAR_CTRL", 1)
    slots, accepted = await loop.adapt([branch], LOUDER_ADAPTATIONS)
    after = (await loop.leakages([branch], "with the extra carrier"))[branch]
    gain = louder_identity - after
    loop.log.info(f"branch {branch}: {accepted[branch]} accepted in {slots[branch]} slots with the extra carrier, "
                  f"ACLR {gain:.1f} dB below identity; {loop.bench.clock} clocks in "
                  f"{time.monotonic() - started:.0f} s")
    write_figures(every_branch=every_branch, extra_carrier=dict(slots=slots[branch], accepted=accepted[branch],
                                                                gain_db=gain), clocks=loop.bench.clock)
