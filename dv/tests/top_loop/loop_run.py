"""Closed-loop runs at the top level"""

from dataclasses import dataclass

import numpy as np
from cocotb.triggers import ClockCycles

from model import engine, fp32
from model.dpd import ACTUATOR_LATENCY, PROTECT_LATENCY
from tb.apb import ApbError, ApbMaster
from tb.bench import start_clock_and_reset, unpack_words
from tb.loop import CHUNK_CLOCKS, LoopBench, Receiver, RfSwitch, band_limited, loop_amplifiers
from tb.regs import RegMap
from loop_model import (CARRIER_RATE, CARRIER_RMS, CHANNEL_BANDWIDTH, LOOP_BASIS_COUNT, loop_basis,
                        measure_aclr)

OUTCOMES = {0: "ok", 1: "ill-conditioned", 2: "diverging", 3: "align weak", 4: "align edge",
            5: "error grew", 6: "bad settings", 7: "coefficients invalid", 8: "no buffer", 9: "clipped",
            10: "low power", 11: "tripped", 12: "cancelled", 13: "timeout", 14: "observation invalid",
            15: "gain changed"}

# Reference tap ahead of dac_data, through the DPD actuator and the protection
REFERENCE_LEAD = 2 * (ACTUATOR_LATENCY + PROTECT_LATENCY)

RECEIVER_DELAY = 16.375
RECEIVER_GAIN = 0.7

# Power floors a quarter of the carrier's RMS, so a silent or missing stream is refused
REFERENCE_FLOOR = (CARRIER_RMS // 4) ** 2
OBSERVATION_FLOOR = int(CARRIER_RMS * RECEIVER_GAIN // 4) ** 2
SETTLE_CLOCKS = 400
SWITCH_SETTLE = SETTLE_CLOCKS - CHUNK_CLOCKS - 40
ACLR_SAMPLES = 16384
POLL_CLOCKS = 64
UNITY_WORD = 0x3F800000

# Slot of an identity build, which ends in about 3,300 clocks at 24 terms
BUILD_SLOT = 8192


EXPECTED_LAG = REFERENCE_LEAD + 2 * CHUNK_CLOCKS + RECEIVER_DELAY


def lag_first(blocks):
    """ENG_LAG.FIRST that puts the expected lag in the middle of the range."""
    return int(round(EXPECTED_LAG)) - 8 * blocks


def slot_clocks(basis_count, capture_length, blocks, settle=SETTLE_CLOCKS):
    """Slot length from the step bounds of the Adaptation engine specification, with a margin."""
    last = lag_first(blocks) + 16 * blocks - 1
    usable = capture_length - last - 8
    window = min(2048, usable)
    align = blocks * (window + 64) + 2 * (window + 32) + 200
    accumulate = engine.pass_count(basis_count) * (usable + 40)
    solve = 6000 if basis_count <= 24 else 18000
    return 100 + settle + capture_length // 2 + align + accumulate + solve + 4800 + 500


@dataclass
class Readback:
    code: int
    count: int
    delay_eighths: int
    inv_gain: tuple
    x_energy: int
    e_energy: int
    nerr: int


class LoopTop:
    """Register access and loop bench of one top-level closed-loop run."""

    def __init__(self, dut, branches, seed=11, period=1 << 14):
        self.dut = dut
        self.branches = branches
        self.map = RegMap()
        self.apb = ApbMaster(dut, timeout=4000)
        self.log = dut._log
        waveforms = [band_limited(period, CHANNEL_BANDWIDTH, CARRIER_RMS, CARRIER_RATE, seed + b)
                     for b in range(branches)]
        self.amplifiers = loop_amplifiers(branches)
        self.bench = LoopBench(dut, branches, waveforms, amplifiers=self.amplifiers,
                               receiver=Receiver(delay=RECEIVER_DELAY, gain=RECEIVER_GAIN, noise_rms=4.0, seed=seed),
                               switch=RfSwitch(settle_clocks=SWITCH_SETTLE))
        self.apb.counter = lambda: self.bench.clock
        self.max_basis = None
        self.slot_length = None

    def value(self, name, *args):
        return self.map.value(name if name.startswith("SDF_") else "SDF_" + name, *args)

    # Access registers by header name
    async def write(self, address, data, label):
        error = await self.apb.write(address, int(data) & 0xFFFFFFFF)
        if error:
            raise ApbError(f"PSLVERR on write of {label} at 0x{address:x}")

    async def read(self, address, label):
        data, error = await self.apb.read(address)
        if error:
            raise ApbError(f"PSLVERR on read of {label} at 0x{address:x}")
        return data

    async def write_engine(self, name, data, *args):
        await self.write(self.value("ENG_BASE") + self.value(name, *args), data, name)

    async def read_engine(self, name, *args):
        return await self.read(self.value("ENG_BASE") + self.value(name, *args), name)

    async def write_engine_branch(self, branch, name, data):
        await self.write(self.value("ENG_BRANCH_BASE", branch) + self.value(name), data, f"{name} of {branch}")

    async def read_engine_branch(self, branch, name):
        return await self.read(self.value("ENG_BRANCH_BASE", branch) + self.value(name), f"{name} of {branch}")

    def field(self, word, name):
        shift = self.value(f"{name}_SHIFT")
        return (word & self.value(f"{name}_MASK")) >> shift

    # Bring the block up with one carrier per branch
    async def start(self):
        await start_clock_and_reset(self.dut)
        await ClockCycles(self.dut.clk, 4)
        self.bench.start()
        build2 = await self.read(self.value("GLOBAL_BASE") + self.value("BUILD2"), "BUILD2")
        self.max_basis = self.field(build2, "BUILD2_MAX_BASIS")
        for branch in range(self.branches):
            address = self.value("CARRIER_BASE", 0, branch, 0) + self.value("CAR_CTRL")
            await self.write(address, 1, f"CAR_CTRL of {branch}.0")
        self.log.info(f"{self.branches} branch(es), CFG.max_basis {self.max_basis}, carrier 0 of every "
                      f"branch enabled, loop delay {self.bench.loop_delay()} samples")

    async def program(self, basis_count=LOOP_BASIS_COUNT, capture_length=2048, blocks=1, lam=0.0,
                      hold=False, slot_length=None, gain=1.0, settle=SETTLE_CLOCKS):
        """Write the engine settings of a run."""
        slot_length = slot_length or slot_clocks(basis_count, capture_length, blocks, settle)
        basis = loop_basis(self.max_basis)
        for t, (term, power) in enumerate(basis):
            await self.write_engine("ENG_BASIS", term | (power << 4), t)
        await self.write_engine("ENG_BASIS_COUNT", basis_count)
        await self.write_engine("ENG_LAG", lag_first(blocks) | (blocks << 8))
        await self.write_engine("ENG_LAMBDA", fp32.to_bits(np.float32(lam)))
        await self.write_engine("ENG_GAIN_RE", fp32.to_bits(np.float32(gain)))
        await self.write_engine("ENG_CAP_LEN", capture_length)
        await self.write_engine("ENG_SETTLE", settle)
        await self.write_engine("ENG_SLOT_LEN", slot_length)
        await self.write_engine("ENG_CAP_HOLD", int(hold))
        await self.write_engine("ENG_REF_FLOOR", REFERENCE_FLOOR)
        await self.write_engine("ENG_OBS_FLOOR", OBSERVATION_FLOOR)
        self.settings = engine.Settings(basis=basis, basis_count=basis_count, lag_first=lag_first(blocks),
                                        lag_blocks=blocks, lam=lam, gain=complex(gain))
        self.capture_length = capture_length
        self.slot_length = slot_length
        self.log.info(f"{basis_count} basis terms, {capture_length}-sample captures, lags "
                      f"{lag_first(blocks)} to {lag_first(blocks) + 16 * blocks - 1}, lambda {lam:g}, "
                      f"slot {slot_length} clocks, settle {settle} clocks, hold {int(hold)}")
        return slot_length

    # Load coefficients and build
    def coef_address(self, branch, term, part, previous=False):
        half = self.value("COEF_PREVIOUS") if previous else self.value("COEF_CURRENT")
        return self.value("COEF_BASE", branch) + half + self.value("COEF_OFFSET", term, part)

    async def load_identity(self, branch):
        for term in range(self.max_basis):
            await self.write(self.coef_address(branch, term, 0), UNITY_WORD if term == 0 else 0, "coefficient")
            await self.write(self.coef_address(branch, term, 1), 0, "coefficient")

    async def read_coefficients(self, branch, count, previous=False):
        values = []
        for term in range(count):
            re = await self.read(self.coef_address(branch, term, 0, previous), "coefficient")
            im = await self.read(self.coef_address(branch, term, 1, previous), "coefficient")
            values.append((fp32.from_bits(re), fp32.from_bits(im)))
        return values

    async def outcome(self, branch):
        word = await self.read_engine_branch(branch, "ENG_BR_OUTCOME")
        return self.field(word, "ENG_BR_OUTCOME_CODE"), self.field(word, "ENG_BR_OUTCOME_COUNT")

    async def build(self, branch, timeout=20000, slot_length=None):
        """Software build of the current coefficients, waiting for BUILD_BUSY to fall.

        With slot_length the build slot lasts that long, and ENG_SLOT_LEN is set back to the
        programmed slot once the build is done, so a slot that follows starts without waiting
        out a full adaptation slot.
        """
        if slot_length is not None:
            await self.write_engine("ENG_SLOT_LEN", slot_length)
        _, before = await self.outcome(branch)
        await self.write_engine_branch(branch, "ENG_BR_CMD", 1)
        start = self.bench.clock
        while True:
            status = await self.read_engine_branch(branch, "ENG_BR_STATUS")
            if not self.field(status, "ENG_BR_STATUS_BUILD_BUSY"):
                break
            assert self.bench.clock - start < timeout, f"branch {branch}: BUILD_BUSY high after {timeout} clocks"
            await ClockCycles(self.dut.clk, POLL_CLOCKS)
        if slot_length is not None:
            await self.write_engine("ENG_SLOT_LEN", self.slot_length)
        code, count = await self.outcome(branch)
        self.log.info(f"branch {branch}: build ended with {OUTCOMES[code]} after about "
                      f"{self.bench.clock - start} clocks")
        assert count == (before + 1) % 65536, f"branch {branch}: build recorded {count - before} outcomes"
        assert code == 0, f"branch {branch}: build outcome {OUTCOMES[code]}"

    async def enable(self, branch, on=True, weight=1):
        await self.write_engine_branch(branch, "ENG_BR_CTRL", int(on) | (weight << 4))

    async def wait_outcome(self, branch, count, timeout):
        """Poll until ENG_BR_OUTCOME.COUNT moves past count and return the readback of that slot."""
        start = self.bench.clock
        while True:
            code, now = await self.outcome(branch)
            if now != count:
                break
            assert self.bench.clock - start < timeout, \
                f"branch {branch}: no outcome within {timeout} clocks"
            await ClockCycles(self.dut.clk, POLL_CLOCKS)
        words = {}
        for name in ("ENG_BR_DELAY", "ENG_BR_INV_GAIN_RE", "ENG_BR_INV_GAIN_IM", "ENG_BR_X_ENERGY_LO",
                     "ENG_BR_X_ENERGY_HI", "ENG_BR_E_ENERGY_LO", "ENG_BR_E_ENERGY_HI", "ENG_BR_NERR"):
            words[name] = await self.read_engine_branch(branch, name)
        _, again = await self.outcome(branch)
        assert again == now, f"branch {branch}: readback of two slots mixed, count {now} then {again}"
        return Readback(code, now, words["ENG_BR_DELAY"] & 0xFFF,
                        (words["ENG_BR_INV_GAIN_RE"], words["ENG_BR_INV_GAIN_IM"]),
                        words["ENG_BR_X_ENERGY_LO"] | (words["ENG_BR_X_ENERGY_HI"] << 32),
                        words["ENG_BR_E_ENERGY_LO"] | (words["ENG_BR_E_ENERGY_HI"] << 32),
                        words["ENG_BR_NERR"])

    async def wait_current_half(self, branch, before, timeout=2000):
        """Wait for CUR to flip after the commit of an accepted slot."""
        start = self.bench.clock
        while True:
            status = await self.read_engine_branch(branch, "ENG_BR_STATUS")
            if self.field(status, "ENG_BR_STATUS_CUR") != before:
                return
            assert self.bench.clock - start < timeout, f"branch {branch}: CUR did not flip after the commit"
            await ClockCycles(self.dut.clk, 16)

    async def current_half(self, branch):
        return self.field(await self.read_engine_branch(branch, "ENG_BR_STATUS"), "ENG_BR_STATUS_CUR")

    # Read held captures
    async def held_buffer(self, branch):
        status = await self.read_engine("ENG_CAP_STATUS")
        for buffer in range(2):
            state = self.field(status, f"ENG_CAP_STATUS_STATE{buffer}")
            owner = self.field(status, f"ENG_CAP_STATUS_BRANCH{buffer}")
            if state == self.value("CAP_HELD") and owner == branch:
                return buffer
        return None

    async def read_capture(self, buffer, length):
        """Reference and observation of a held buffer, as complex integers."""
        words_per_page = self.value("CAP_WINDOW_WORDS")
        streams = []
        for stream in range(2):
            words = []
            for page in range(-(-length // words_per_page)):
                await self.write_engine("ENG_CAP_PAGE", buffer | (stream << 1) | (page << 2))
                for word in range(min(words_per_page, length - page * words_per_page)):
                    address = self.value("CAP_WINDOW_BASE") + self.value("CAP_WINDOW_OFFSET", word)
                    words.append(await self.read(address, "capture window"))
            i, q = unpack_words(words, 1)
            streams.append(i[:, 0] + 1j * q[:, 0])
        return streams[0], streams[1]

    async def free(self, buffer):
        await self.write_engine("ENG_CAP_CMD", 1 << buffer)

    async def aclr(self, branch):
        dac = await self.bench.record(branch, ACLR_SAMPLES)
        return measure_aclr(dac, self.amplifiers[branch])

