"""Capture unit tests."""

import random
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

NB = 4
WORDS_MAX = 4096
READ_LATENCY = 2
DONE_LATENCY = 4
HOST_LATENCY = 2

OUTCOME_OK = 0
OUTCOME_CLIPPED = 9
OUTCOME_LOW_POWER = 10
OUTCOME_OBS_INVALID = 14
OUTCOME_GAIN_CHANGED = 15

FREE, FILLING, FULL, CONSUMING, HELD = range(5)
STATE_NAMES = ["free", "filling", "full", "consuming", "held"]

REFERENCE, OBSERVATION = 0, 1


# Struct packing, most significant field first
def pack(fields):
    word = 0
    for width, value in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def iq_word(i, q):
    return ((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def pair_word(samples, word):
    """Capture word of a stream: sample 2w in the low half."""
    low = iq_word(samples[0, 2 * word], samples[1, 2 * word])
    high = iq_word(samples[0, 2 * word + 1], samples[1, 2 * word + 1])
    return (high << 32) | low


class Settings:
    def __init__(self, clip_level=0x7FFF, clip_limit=0, ref_floor=0x10000, obs_floor=0x10000, hold=0):
        self.clip_level = clip_level
        self.clip_limit = clip_limit
        self.ref_floor = ref_floor
        self.obs_floor = obs_floor
        self.hold = hold

    def packed(self):
        return pack([(13, 0), (16, self.clip_level), (16, self.clip_limit), (32, self.ref_floor),
                     (32, self.obs_floor), (1, self.hold)])


def expected_outcome(reference, observation, obs_valid, gain_unity, settings):
    """Outcome from the checks and precedence of the capture specification."""
    samples = reference.shape[1]
    if not obs_valid.all():
        return OUTCOME_OBS_INVALID
    if not gain_unity.all():
        return OUTCOME_GAIN_CHANGED
    magnitude = np.abs(observation.astype(np.int64))
    clips = int(np.count_nonzero((magnitude >= settings.clip_level).any(axis=0)))
    if clips > settings.clip_limit:
        return OUTCOME_CLIPPED
    ref_energy = int((reference.astype(np.int64) ** 2).sum())
    obs_energy = int((observation.astype(np.int64) ** 2).sum())
    if ref_energy < settings.ref_floor * samples or obs_energy < settings.obs_floor * samples:
        return OUTCOME_LOW_POWER
    return OUTCOME_OK


class Stimulus:
    """Samples of one capture: (I, Q) by sample for every branch and for the observation."""

    def __init__(self, rng, words, amplitude=20000):
        self.words = words
        self.reference = rng.integers(-amplitude, amplitude + 1, size=(NB, 2, 2 * words))
        self.observation = rng.integers(-amplitude, amplitude + 1, size=(2, 2 * words))
        self.obs_valid = np.ones(words, dtype=bool)
        self.gain_unity = np.ones((NB, words), dtype=bool)


class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.random = random.Random(seed)
        self.settings = Settings()

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
        dut.rst_n.value = 0
        dut.start.value = 0
        dut.ctrl.value = 0
        dut.rd_req.value = 0
        dut.host_req.value = 0
        dut.obs_valid.value = 1
        dut.gain_unity.value = (1 << NB) - 1
        dut.reference.value = 0
        dut.obs_data.value = 0
        dut.cfg.value = self.settings.packed()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def configure(self, settings):
        self.settings = settings
        self.dut.cfg.value = settings.packed()

    def states(self):
        word = int(self.dut.stat.value)
        return [(word >> 4) & 7, (word >> 7) & 7]

    def branches(self):
        word = int(self.dut.stat.value)
        return [word & 3, (word >> 2) & 3]

    def done(self):
        word = int(self.dut.done.value)
        return bool(word >> 4), word & 0xF

    def drive_inputs(self, stimulus, clock):
        dut = self.dut
        if stimulus is not None and clock < stimulus.words:
            reference = 0
            for branch in range(NB):
                reference |= pair_word(stimulus.reference[branch], clock) << (64 * branch)
            dut.reference.value = reference
            dut.obs_data.value = pair_word(stimulus.observation, clock)
            dut.obs_valid.value = int(stimulus.obs_valid[clock])
            dut.gain_unity.value = sum(int(stimulus.gain_unity[branch, clock]) << branch for branch in range(NB))
        else:
            dut.reference.value = self.random.getrandbits(64 * NB)
            dut.obs_data.value = self.random.getrandbits(64)
            dut.obs_valid.value = self.random.getrandbits(1)
            dut.gain_unity.value = self.random.getrandbits(NB)

    async def capture(self, stimulus, buffer, branch, cancel_at=None):
        """Run one capture; returns (outcome or None, clocks from start to done)."""
        dut = self.dut
        words = stimulus.words
        outcome = None
        latency = None
        for clock in range(words + DONE_LATENCY + 8):
            self.drive_inputs(stimulus, clock)
            dut.start.value = pack([(1, clock == 0), (2, 0), (1, clock == cancel_at), (2, branch),
                                    (1, buffer), (13, words)])
            await FallingEdge(dut.clk)
            seen, code = self.done()
            if seen:
                assert outcome is None, "second done for one capture"
                outcome, latency = code, clock + 1
        dut.start.value = 0
        return outcome, latency

    async def strobe(self, consume=0, retire=0, buffer=0):
        self.dut.ctrl.value = pack([(1, consume), (1, retire), (1, buffer)])
        await FallingEdge(self.dut.clk)
        self.dut.ctrl.value = 0

    async def read(self, buffer, requests, gaps=True):
        """Alignment reads, one request per clock at most; returns {request index: (ref, obs)}."""
        dut = self.dut
        answers = {}
        pending = {}
        clock = 0
        queue = list(enumerate(requests))
        while queue or pending:
            request = None
            if queue and not (gaps and self.random.random() < 0.2):
                request = queue.pop(0)
            if request is not None:
                index, (ref_addr, obs_addr) = request
                dut.rd_req.value = pack([(1, 1), (1, buffer), (12, ref_addr), (12, obs_addr)])
                pending[clock + READ_LATENCY] = index
            else:
                dut.rd_req.value = 0
            await FallingEdge(dut.clk)
            clock += 1
            word = int(dut.rd_rsp.value)
            valid = bool(word >> 128)
            assert valid == (clock in pending), f"read answer valid {valid} in clock {clock}"
            if valid:
                answers[pending.pop(clock)] = ((word >> 64) & ((1 << 64) - 1), word & ((1 << 64) - 1))
        dut.rd_req.value = 0
        return answers

    async def host_read(self, buffer, stream, sample, write=0, top=0):
        """One host window access; returns (error, rdata)."""
        dut = self.dut
        addr = (top << 15) | (buffer << 14) | (stream << 13) | sample
        dut.host_req.value = pack([(1, 1), (1, write), (16, addr), (32, 0x5A5A5A5A)])
        clocks = 0
        while True:
            await FallingEdge(dut.clk)
            clocks += 1
            word = int(dut.host_rsp.value)
            if word >> 33:
                break
            assert clocks < 10, "host request never answered"
        assert clocks == HOST_LATENCY, f"host answer after {clocks} clocks"
        await FallingEdge(dut.clk)
        dut.host_req.value = 0
        await FallingEdge(dut.clk)
        return bool((word >> 32) & 1), word & 0xFFFFFFFF

    async def check_by_host(self, buffer, stimulus, branch, count):
        samples = 2 * stimulus.words
        picks = [0, samples - 1] + [self.random.randrange(samples) for _ in range(count)]
        for sample in picks:
            for stream, source in ((REFERENCE, stimulus.reference[branch]), (OBSERVATION, stimulus.observation)):
                error, data = await self.host_read(buffer, stream, sample)
                assert not error, f"host read of held buffer {buffer} refused"
                expected = iq_word(source[0, sample], source[1, sample])
                assert data == expected, f"host sample {sample} stream {stream}: {data:08x} against {expected:08x}"

    def check_words(self, answers, requests, stimulus, branch):
        for index, (ref_addr, obs_addr) in enumerate(requests):
            ref_word, obs_word = answers[index]
            assert ref_word == pair_word(stimulus.reference[branch], ref_addr), f"reference word {ref_addr}"
            assert obs_word == pair_word(stimulus.observation, obs_addr), f"observation word {obs_addr}"


def read_pattern(rng, words, count=None):
    count = words if count is None else count
    return [(int(rng.integers(words)), int(rng.integers(words))) for _ in range(count)]


async def capture_checked(harness, stimulus, buffer, branch, expected):
    outcome, latency = await harness.capture(stimulus, buffer, branch)
    model = expected_outcome(stimulus.reference[branch], stimulus.observation, stimulus.obs_valid,
                             stimulus.gain_unity[branch], harness.settings)
    assert model == expected, f"test stimulus gives outcome {model} in the model, meant {expected}"
    assert outcome == expected, f"outcome {outcome}, expected {expected}"
    assert latency == stimulus.words + DONE_LATENCY, f"done after {latency} clocks for {stimulus.words} words"
    harness.dut._log.info(f"capture of {2 * stimulus.words} samples into buffer {buffer} from branch {branch}: "
                          f"outcome {outcome} after {latency} clocks")


@cocotb.test()
async def fill_and_read(dut):
    harness = Harness(dut, 11)
    await harness.reset()
    assert harness.states() == [FREE, FREE]

    stimulus = Stimulus(harness.rng, 512, amplitude=32767)
    stimulus.reference[2, :, :8] = -32768
    await capture_checked(harness, stimulus, 0, 2, OUTCOME_OK)
    assert harness.states() == [FULL, FREE]
    assert harness.branches()[0] == 2

    # Read every word through the alignment port
    await harness.strobe(consume=1, buffer=0)
    assert harness.states() == [CONSUMING, FREE]
    requests = read_pattern(harness.rng, 512) + [(word, 511 - word) for word in range(512)]
    answers = await harness.read(0, requests)
    harness.check_words(answers, requests, stimulus, 2)
    dut._log.info(f"{len(requests)} alignment reads matched")

    # Hold the buffer and read it over the host port
    harness.configure(Settings(hold=1))
    await harness.strobe(retire=1, buffer=0)
    assert harness.states() == [HELD, FREE]
    await harness.check_by_host(0, stimulus, 2, 64)
    dut._log.info("host reads of the held buffer matched")

    # Refuse writes, reads of a buffer that is not held and addresses out of range
    for buffer, stream, sample, write, top in ((0, 0, 5, 1, 0), (1, 0, 5, 0, 0), (0, 1, 5, 0, 1)):
        error, data = await harness.host_read(buffer, stream, sample, write=write, top=top)
        assert error and data == 0, f"host access buffer {buffer} write {write} bit 15 {top} not refused"
    dut._log.info("host errors answered")

    # Free the held buffer
    await harness.strobe(retire=1, buffer=0)
    assert harness.states() == [FREE, FREE]
    error, _ = await harness.host_read(0, 0, 0)
    assert error, "freed buffer still readable"


@cocotb.test()
async def refusals(dut):
    harness = Harness(dut, 12)
    await harness.reset()
    rng = harness.rng

    async def case(name, settings, edit, expected, words=512, branch=1):
        harness.configure(settings)
        stimulus = Stimulus(rng, words)
        edit(stimulus)
        await capture_checked(harness, stimulus, 0, branch, expected)
        if expected == OUTCOME_OK:
            state = FULL
        else:
            state = HELD if settings.hold else FREE
        assert harness.states()[0] == state, f"{name}: state {STATE_NAMES[harness.states()[0]]}"
        if state == FULL:
            await harness.strobe(retire=1, buffer=0)
        if state == HELD:
            await harness.check_by_host(0, stimulus, branch, 8)
            await harness.strobe(retire=1, buffer=0)
        assert harness.states()[0] == FREE
        dut._log.info(f"{name}: outcome {expected} as expected")

    def clip(count, level):
        def edit(stimulus):
            stimulus.observation[:, :] = np.clip(stimulus.observation, -(level - 1), level - 1)
            positions = rng.choice(2 * stimulus.words, size=count, replace=False)
            for index, sample in enumerate(positions):
                part = index % 2
                stimulus.observation[part, sample] = level if index % 3 else -level
        return edit

    def scale(stream, factor):
        def edit(stimulus):
            if stream == REFERENCE:
                stimulus.reference[:, :, :] = stimulus.reference // factor
            else:
                stimulus.observation[:, :] = stimulus.observation // factor
        return edit

    def drop(kind, clock, branch=1):
        def edit(stimulus):
            if kind == "obs":
                stimulus.obs_valid[clock] = False
            else:
                stimulus.gain_unity[branch, clock] = False
        return edit

    def combine(*edits):
        def edit(stimulus):
            for step in edits:
                step(stimulus)
        return edit

    # Clip count at and beyond its limit
    await case("clip at limit", Settings(clip_level=20000, clip_limit=5), clip(5, 20000), OUTCOME_OK)
    await case("clip over limit", Settings(clip_level=20000, clip_limit=5), clip(6, 20000), OUTCOME_CLIPPED)
    await case("clip at reset settings", Settings(), clip(1, 32767), OUTCOME_CLIPPED)
    await case("clip of -32768 at level 32768", Settings(clip_level=0x8000), clip(1, 32768), OUTCOME_CLIPPED)

    # Energy floors, including a sum exactly at the floor
    def exact_floor(stimulus):
        stimulus.reference[:, 0, :] = 300
        stimulus.reference[:, 1, :] = -400
    await case("reference at floor", Settings(ref_floor=250000, obs_floor=0), exact_floor, OUTCOME_OK)
    await case("reference below floor", Settings(ref_floor=250001, obs_floor=0), exact_floor, OUTCOME_LOW_POWER)
    await case("reference weak", Settings(ref_floor=0x10000), scale(REFERENCE, 200), OUTCOME_LOW_POWER)
    await case("observation weak", Settings(obs_floor=0x10000), scale(OBSERVATION, 200), OUTCOME_LOW_POWER,
               words=1024)

    # Invalid observation and protection gain, first and last clocks
    await case("observation invalid", Settings(), drop("obs", 0), OUTCOME_OBS_INVALID)
    await case("observation invalid at end", Settings(), drop("obs", 511), OUTCOME_OBS_INVALID)
    await case("gain changed", Settings(), drop("gain", 511), OUTCOME_GAIN_CHANGED)
    await case("other branch gain", Settings(), drop("gain", 7, branch=3), OUTCOME_OK)

    # Precedence, with held refusals
    held = Settings(hold=1, clip_level=20000, clip_limit=0, ref_floor=0x7FFFFFFF)
    await case("all four", held, combine(clip(3, 20000), drop("obs", 100), drop("gain", 200)),
               OUTCOME_OBS_INVALID)
    await case("gain, clip, power", held, combine(clip(3, 20000), drop("gain", 200)), OUTCOME_GAIN_CHANGED)
    await case("clip, power", held, clip(3, 20000), OUTCOME_CLIPPED)
    await case("power", held, clip(0, 20000), OUTCOME_LOW_POWER)


@cocotb.test()
async def cancel_and_restart(dut):
    harness = Harness(dut, 13)
    await harness.reset()

    stimulus = Stimulus(harness.rng, 1024)
    outcome, _ = await harness.capture(stimulus, 1, 0, cancel_at=600)
    assert outcome is None, f"cancelled capture answered with outcome {outcome}"
    assert harness.states() == [FREE, FREE]
    dut._log.info("cancel freed the buffer without done")

    # Cancel with the start, in the clock of the last word and in the clock of done
    for cancel_at in (0, 1023, 1024 + DONE_LATENCY - 1):
        outcome, _ = await harness.capture(stimulus, 1, 0, cancel_at=cancel_at)
        assert outcome is None, f"cancel in clock {cancel_at} answered with outcome {outcome}"
        assert harness.states() == [FREE, FREE], f"cancel in clock {cancel_at} left {harness.states()}"
    dut._log.info("cancel with the start, at the last word and at done left no done")

    # A cancel after done leaves the full buffer alone
    outcome, _ = await harness.capture(stimulus, 1, 0, cancel_at=1024 + DONE_LATENCY)
    assert outcome == OUTCOME_OK and harness.states() == [FREE, FULL]
    await harness.strobe(retire=1, buffer=1)
    assert harness.states() == [FREE, FREE]

    # Restart into the same buffer and hold it
    stimulus = Stimulus(harness.rng, 1024)
    await capture_checked(harness, stimulus, 1, 3, OUTCOME_OK)
    harness.configure(Settings(hold=1))
    await harness.strobe(retire=1, buffer=1)
    assert harness.states() == [FREE, HELD]
    await harness.check_by_host(1, stimulus, 3, 32)
    await harness.strobe(retire=1, buffer=1)
    assert harness.states() == [FREE, FREE]
    dut._log.info("restart after cancel read back")


@cocotb.test()
async def capture_while_reading(dut):
    harness = Harness(dut, 14)
    await harness.reset()
    rng = harness.rng

    first = Stimulus(rng, 512)
    await capture_checked(harness, first, 0, 1, OUTCOME_OK)
    await harness.strobe(consume=1, buffer=0)

    # Read buffer 0 back to back while buffer 1 fills
    second = Stimulus(rng, 1024)
    requests = read_pattern(rng, 512, 1100)
    reader = cocotb.start_soon(harness.read(0, requests, gaps=False))
    outcome, latency = await harness.capture(second, 1, 2)
    answers = await reader
    assert outcome == OUTCOME_OK and latency == 1024 + DONE_LATENCY
    harness.check_words(answers, requests, first, 1)
    assert harness.states() == [CONSUMING, FULL]
    dut._log.info("buffer 0 read back during the capture into buffer 1")

    # Retire buffer 0 and read buffer 1
    await harness.strobe(retire=1, buffer=0)
    await harness.strobe(consume=1, buffer=1)
    assert harness.states() == [FREE, CONSUMING]
    requests = read_pattern(rng, 1024)
    answers = await harness.read(1, requests)
    harness.check_words(answers, requests, second, 2)
    await harness.strobe(retire=1, buffer=1)
    assert harness.states() == [FREE, FREE]
    dut._log.info("buffer 1 read back")


@cocotb.test()
async def longest_capture(dut):
    harness = Harness(dut, 15)
    await harness.reset()

    # Full-scale samples make the largest energies: 2^31 per sample
    def corner(stimulus):
        stimulus.reference[:, :, :] = -32768
        stimulus.observation[:, :] = -32768

    harness.configure(Settings(clip_level=0xFFFF, ref_floor=1 << 31, obs_floor=1 << 31))
    stimulus = Stimulus(harness.rng, WORDS_MAX)
    corner(stimulus)
    await capture_checked(harness, stimulus, 1, 0, OUTCOME_OK)
    await harness.strobe(retire=1, buffer=1)

    harness.configure(Settings(clip_level=0xFFFF, ref_floor=1 << 31, obs_floor=(1 << 31) + 1, hold=1))
    await capture_checked(harness, stimulus, 1, 0, OUTCOME_LOW_POWER)
    assert harness.states() == [FREE, HELD]
    await harness.strobe(retire=1, buffer=1)

    # Random data over the whole buffer, read back by the host
    harness.configure(Settings(hold=1))
    stimulus = Stimulus(harness.rng, WORDS_MAX, amplitude=30000)
    await capture_checked(harness, stimulus, 0, 3, OUTCOME_OK)
    await harness.strobe(consume=1, buffer=0)
    await harness.strobe(retire=1, buffer=0)
    await harness.check_by_host(0, stimulus, 3, 64)
    dut._log.info("8,192-sample capture read back")


@cocotb.test()
async def release_steps(dut):
    harness = Harness(dut, 16)
    await harness.reset()
    rng = harness.rng

    async def settle(expected, label):
        # Hold the clock two more cycles, because the cover point counts a step one clock after it
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert harness.states() == expected, f"{label}: states {[STATE_NAMES[s] for s in harness.states()]}"

    async def cancel_idle():
        dut.start.value = pack([(1, 0), (2, 0), (1, 1), (2, 0), (1, 0), (13, 512)])
        await FallingEdge(dut.clk)
        dut.start.value = 0

    # Retire a full buffer 0 with hold read in the clock of the retire
    first = Stimulus(rng, 512)
    await capture_checked(harness, first, 0, 1, OUTCOME_OK)
    assert harness.states() == [FULL, FREE]
    harness.configure(Settings(hold=1))
    await harness.strobe(retire=1, buffer=0)
    harness.configure(Settings(hold=0))
    await settle([HELD, FREE], "full buffer 0 retired with hold")
    await harness.check_by_host(0, first, 1, 16)
    dut._log.info("full buffer 0 held by the retire and read back over the host port")

    # Consume buffer 1 and retire it without hold
    second = Stimulus(rng, 1024)
    await capture_checked(harness, second, 1, 2, OUTCOME_OK)
    await harness.strobe(consume=1, buffer=1)
    assert harness.states() == [HELD, CONSUMING]
    requests = read_pattern(rng, 1024, 256)
    harness.check_words(await harness.read(1, requests), requests, second, 2)
    await cancel_idle()
    assert harness.states() == [HELD, CONSUMING], "a cancel with no capture running moved a buffer"
    await harness.strobe(retire=1, buffer=1)
    await settle([HELD, FREE], "consuming buffer 1 retired without hold")
    error, data = await harness.host_read(1, REFERENCE, 0)
    assert error and data == 0, "host read of the freed buffer 1 not refused"
    dut._log.info("consuming buffer 1 freed by the retire, host read refused")

    # Consume buffer 1 again and retire it with hold
    third = Stimulus(rng, 512)
    await capture_checked(harness, third, 1, 3, OUTCOME_OK)
    await harness.strobe(consume=1, buffer=1)
    requests = read_pattern(rng, 512, 128)
    harness.check_words(await harness.read(1, requests), requests, third, 3)
    harness.configure(Settings(hold=1))
    await harness.strobe(retire=1, buffer=1)
    await settle([HELD, HELD], "consuming buffer 1 retired with hold")
    await cancel_idle()
    assert harness.states() == [HELD, HELD], "a cancel moved a held buffer"
    await harness.check_by_host(1, third, 3, 16)
    await harness.check_by_host(0, first, 1, 4)
    dut._log.info("consuming buffer 1 held by the retire, both held buffers read back")

    # Free both held buffers, hold still set
    await harness.strobe(retire=1, buffer=0)
    await harness.strobe(retire=1, buffer=1)
    await settle([FREE, FREE], "held buffers freed")
    dut._log.info("held buffers freed with hold set")


def test_capture():
    from common.sim import run
    here = Path(__file__).resolve().parent
    run("sdf_capture", "test_capture", here)
