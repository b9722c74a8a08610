# Engine access and observation loop of the top-level engine tests

import math
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from nr.waveform import load_plan
from tb.bench import CLOCK_PS, Bench, resolved
from tests.top_corner.corner_util import (Adapter, TimedApb, branch_address, enable_carriers,
                                          load_lanes, power_on, value)

BRANCHES = 4
HERE = Path(__file__).parent

# Status bits
C_VALID = 1 << 0
PREV_VALID = 1 << 1
COMPARE_PENDING = 1 << 2
BUILD_BUSY = 1 << 3

# Outcome codes (Adaptation engine, Sequencing and outcomes)
OK = 0
ILL_CONDITIONED = 1
DIVERGING = 2
ALIGN_WEAK = 3
ALIGN_EDGE = 4
ERROR_GROW = 5
BAD_SETTINGS = 6
COEF_INVALID = 7
NO_BUFFER = 8
CLIPPED = 9
LOW_POWER = 10
TRIPPED = 11
CANCELLED = 12
TIMEOUT = 13
OBS_INVALID = 14
GAIN_CHANGED = 15
OUTCOME_NAMES = {
    OK: "ok", ILL_CONDITIONED: "ill-conditioned", DIVERGING: "diverging", ALIGN_WEAK: "align weak",
    ALIGN_EDGE: "align edge", ERROR_GROW: "error grew", BAD_SETTINGS: "bad settings",
    COEF_INVALID: "coefficients invalid", NO_BUFFER: "no buffer", CLIPPED: "clipped",
    LOW_POWER: "low power", TRIPPED: "tripped", CANCELLED: "cancelled", TIMEOUT: "timeout",
    OBS_INVALID: "observation invalid", GAIN_CHANGED: "gain changed",
}

FP32_ONE = 0x3F800000
FP32_INF = 0x7F800000

# Observation loop delay in clocks. The capture sees the DAC pair one clock late and
# the DAC trails the reference by 31 clocks, so the lag is 64 samples, inside lags 48 to 79.
LOOP_DELAY = 0
LAG_FIRST = 48
LAG_BLOCKS = 2

# Slot sizes of the adapting tests
CAPTURE = 1024
SETTLE = 16
BASIS = 8
# Slot of the scheduler tests, whose silent captures are refused at the capture's end
# The shortest capture (512 clocks) ends about 530 clocks after the grant, so 640 clocks
# leave room for the refusal before the slot ends.
SLOT_SHORT = 640
SLOT_FULL = 13312

SWAP_CLOCKS = 65
SWAP_DONE_EVENT = 1 << 6
TRIP_EVENT = 1 << 7


def run_tests(module, build_name, testcase):
    from common.sim import run_top
    run_top(module, HERE, BRANCHES, build_name=build_name, testcase=testcase)


def now_clock():
    return int(get_sim_time("ps")) // CLOCK_PS


def outcome_text(code):
    return f"{code} ({OUTCOME_NAMES.get(code, 'unknown')})"


class Engine:
    """Named access to the engine registers, checking PSLVERR on every access."""

    def __init__(self, apb):
        self.apb = apb
        self.port = Adapter(apb)

    async def write(self, address, data, expect_error=False, label=""):
        error = await self.port.write(address, int(data) & 0xFFFFFFFF)
        assert error == expect_error, f"write of {label or hex(address)}: PSLVERR {error}, expected {expect_error}"
        return error

    async def read(self, address, expect_error=False, label=""):
        data, error = await self.port.read(address)
        assert error == expect_error, f"read of {label or hex(address)}: PSLVERR {error}, expected {expect_error}"
        return data

    async def set(self, name, data, expect_error=False):
        return await self.write(value("SDF_ENG_BASE") + value(f"SDF_{name}"), data, expect_error, name)

    async def get(self, name):
        return await self.read(value("SDF_ENG_BASE") + value(f"SDF_{name}"), label=name)

    def branch_reg(self, branch, name):
        return value("SDF_ENG_BRANCH_BASE", branch) + value(f"SDF_{name}")

    async def set_branch(self, branch, name, data, expect_error=False):
        return await self.write(self.branch_reg(branch, name), data, expect_error, f"{name} of branch {branch}")

    async def get_branch(self, branch, name):
        return await self.read(self.branch_reg(branch, name), label=f"{name} of branch {branch}")

    async def control(self, branch, enable, weight=1):
        await self.set_branch(branch, "ENG_BR_CTRL", (int(enable) & 1) | ((weight & 0xF) << 4))

    async def outcome(self, branch):
        """(code, count) of the last recorded outcome."""
        word = await self.get_branch(branch, "ENG_BR_OUTCOME")
        return word & 0xF, word >> 16

    async def status(self, branch):
        return await self.get_branch(branch, "ENG_BR_STATUS")

    def coef_address(self, branch, term, part, half=0):
        view = value("SDF_COEF_PREVIOUS") if half else value("SDF_COEF_CURRENT")
        return value("SDF_COEF_BASE", branch) + view + value("SDF_COEF_OFFSET", term, part)

    async def write_coef(self, branch, term, part, bits, expect_error=False):
        return await self.write(self.coef_address(branch, term, part), bits, expect_error,
                                f"coefficient {term}.{part} of branch {branch}")

    async def read_coefs(self, branch, count, half=0):
        words = []
        for term in range(count):
            for part in range(2):
                words.append(await self.read(self.coef_address(branch, term, part, half),
                                             label=f"coefficient {term}.{part} of branch {branch}"))
        return words

    async def identity(self, branch, max_basis):
        """Identity coefficients over every term the build has (basis table at reset)."""
        for term in range(max_basis):
            await self.write_coef(branch, term, 0, FP32_ONE if term == 0 else 0)
            await self.write_coef(branch, term, 1, 0)

    async def max_basis(self):
        word = await self.read(value("SDF_BUILD2"), label="BUILD2")
        return (word & value("SDF_BUILD2_MAX_BASIS_MASK")) >> value("SDF_BUILD2_MAX_BASIS_SHIFT")

    async def bank_status(self, branch):
        return await self.read(branch_address(branch, "SDF_BR_STATUS"), label=f"BR_STATUS of branch {branch}")

    async def active_bank(self, branch):
        status = await self.bank_status(branch)
        return (status & value("SDF_BR_STATUS_ACTIVE_BANK_MASK")) >> value("SDF_BR_STATUS_ACTIVE_BANK_SHIFT")

    async def engine_own(self, branch):
        return bool(await self.bank_status(branch) & value("SDF_BR_STATUS_ENGINE_OWN_MASK"))

    def lut_address(self, branch, term, entry, part, active):
        view = value("SDF_LUT_ACTIVE") if active else value("SDF_LUT_SHADOW")
        return value("SDF_LUT_BASE", branch) + view + value("SDF_LUT_OFFSET", term, entry, part)

    async def read_lut(self, branch, terms, active=True):
        """(terms, 64) complex integer table read over the LUT window."""
        table = np.zeros((len(terms), 64), dtype=np.complex128)
        for row, term in enumerate(terms):
            for entry in range(64):
                parts = []
                for part in range(2):
                    word = await self.read(self.lut_address(branch, term, entry, part, active))
                    parts.append(word - (1 << 32) if word >> 31 else word)
                table[row, entry] = parts[0] + 1j * parts[1]
        return table


class SlotMonitor:
    """Clock and obs_sw_sel of every obs_sw_strobe."""

    def __init__(self, dut):
        self.dut = dut
        self.strobes = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.obs_sw_strobe)
            await ReadOnly()
            if resolved(dut.obs_sw_strobe.value) != 1:
                continue
            self.strobes.append((now_clock(), int(dut.obs_sw_sel.value)))
            dut._log.info(f"obs_sw_strobe for branch {self.strobes[-1][1]} in clock {self.strobes[-1][0]}")

    def branches(self):
        return [branch for _, branch in self.strobes]

    def since(self, clock):
        return [(c, b) for c, b in self.strobes if c >= clock]


class ObservationLoop:
    """The selected branch's DAC output, delayed, compressed, scaled and saturated to 16 bits.

    obs_sw_sel is taken at each obs_sw_strobe. gain holds a complex gain per branch, so a
    zero gain gives a silent observation and a large one clips.
    """

    def __init__(self, dut, delay=LOOP_DELAY, compression=0.1, gain=0.5):
        self.dut = dut
        self.delay = delay
        self.compression = compression
        self.gain = [complex(gain)] * BRANCHES
        self.valid = True
        self.selected = 0
        self.line = deque([0] * delay)
        self.task = None

    def start(self):
        self.dut.obs_valid.value = 1
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def _sample(self, part, gain):
        i = ((part & 0xFFFF) ^ 0x8000) - 0x8000
        q = (((part >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
        scale = 1.0 - self.compression * (i * i + q * q) / 2.0 ** 30
        real = i * scale * gain.real - q * scale * gain.imag
        imag = i * scale * gain.imag + q * scale * gain.real
        real = min(32767, max(-32768, math.floor(real + 0.5)))
        imag = min(32767, max(-32768, math.floor(imag + 0.5)))
        return ((imag & 0xFFFF) << 16) | (real & 0xFFFF)

    async def _run(self):
        clock = self.dut.clk
        strobe_port = self.dut.obs_sw_strobe
        select_port = self.dut.obs_sw_sel
        dac_port = self.dut.dac_data
        data_port = self.dut.obs_data
        valid_port = self.dut.obs_valid
        edge = FallingEdge(clock)
        line = self.line
        while True:
            await edge

            # Follow the switch
            if resolved(strobe_port.value) == 1:
                self.selected = int(select_port.value)

            # Delay the selected branch's DAC pair
            data = resolved(dac_port.value)
            word = (data >> (64 * self.selected)) & ((1 << 64) - 1) if data is not None else 0
            line.append(word)
            word = line.popleft()

            # Distort, scale and saturate both samples
            gain = self.gain[self.selected]
            if word == 0 or gain == 0:
                out = 0
            else:
                out = self._sample(word & 0xFFFFFFFF, gain) | (self._sample(word >> 32, gain) << 32)
            data_port.value = out
            valid_port.value = int(self.valid)


def carrier_plan(clocks):
    """Carriers of the narrow plan, long enough to feed the given clocks."""
    carriers = load_plan("narrow", symbols=2)
    periods = clocks // 3 + 64
    for carrier in carriers:
        repeats = periods // len(carrier.samples) + 1
        carrier.samples = np.tile(carrier.samples, repeats)[:periods]
    return carriers


class TopRun:
    """One run from reset: APB, engine access, carriers, observation loop and slot monitor."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.apb = None
        self.engine = None
        self.bench = None
        self.loop = None
        self.monitor = None

    async def start(self, first=True, carriers=None, loop=True, carrier_branches=range(BRANCHES)):
        """Reset, program the carriers and start the sources, the loop and the monitor.

        The first run of a test starts the clock, because cocotb ends every task of a test with it.
        """
        dut = self.dut
        if first:
            await power_on(dut)
        else:
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            dut.psel.value = 0
            dut.penable.value = 0
            dut.s_axis_tvalid.value = 0
            await ClockCycles(dut.clk, 8)
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)
        self.apb = TimedApb(dut)
        self.engine = Engine(self.apb)
        self.monitor = SlotMonitor(dut)
        self.monitor.start()

        # Start the carriers
        self.bench = Bench(dut, BRANCHES)
        if carriers is not None:
            for branch in carrier_branches:
                await enable_carriers(self.apb, branch, carriers)
            await FallingEdge(dut.clk)
            load_lanes(self.bench, carrier_branches, carriers)
        self.bench.start()
        if loop:
            self.loop = ObservationLoop(dut)
            self.loop.start()
        else:
            dut.obs_valid.value = 1
            dut.obs_data.value = 0
        self.log.info(f"run started in clock {now_clock()}")

    def stop(self):
        for part in (self.bench, self.loop, self.monitor):
            if part is not None:
                part.stop()

    async def program(self, slot_len, bound=4, basis=BASIS, capture=CAPTURE, settle=SETTLE,
                      valid=range(BRANCHES)):
        """Slot, capture and alignment settings, and identity coefficients on the valid branches."""
        engine = self.engine
        await engine.set("ENG_SLOT_LEN", slot_len)
        await engine.set("ENG_SETTLE", settle)
        await engine.set("ENG_BOUND", bound)
        await engine.set("ENG_CAP_LEN", capture)
        await engine.set("ENG_BASIS_COUNT", basis)
        await engine.set("ENG_LAG", LAG_FIRST | (LAG_BLOCKS << 8))
        self.max_basis = await engine.max_basis()
        for branch in valid:
            await engine.identity(branch, self.max_basis)
            status = await engine.status(branch)
            assert status & C_VALID, f"branch {branch}: C_VALID low after writing the coefficients"
        self.log.info(f"engine programmed: slot {slot_len} clocks, bound {bound}, {basis} basis terms, "
                      f"{capture}-sample captures, identity coefficients on branches {list(valid)}")

    async def next_strobe(self, branch=None, timeout=None):
        """Wait for the next obs_sw_strobe (of one branch) and return its clock."""
        count = len(self.monitor.strobes)
        limit = now_clock() + (timeout or 4 * SLOT_FULL)
        while now_clock() < limit:
            await ClockCycles(self.dut.clk, 16)
            for clock, selected in self.monitor.strobes[count:]:
                if branch is None or selected == branch:
                    return clock
            count = len(self.monitor.strobes)
        raise AssertionError(f"no obs_sw_strobe{'' if branch is None else f' for branch {branch}'} "
                             f"by clock {limit}")

    async def wait_until(self, clock):
        remaining = clock - now_clock()
        if remaining > 0:
            await ClockCycles(self.dut.clk, remaining)

    async def wait_outcome(self, branch, count, timeout=4 * SLOT_FULL):
        """Poll until the branch has recorded more than count outcomes, and return (code, count)."""
        limit = now_clock() + timeout
        while now_clock() < limit:
            code, seen = await self.engine.outcome(branch)
            if seen != count:
                return code, seen
            await ClockCycles(self.dut.clk, 64)
        raise AssertionError(f"branch {branch}: no outcome recorded after outcome {count} by clock {limit}")

    def dac(self, branch):
        """Clocks and packed DAC words of one branch since the bench started."""
        clocks, samples = self.bench.dac(branch)
        return clocks, samples
