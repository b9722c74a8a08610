# Shared helpers of the corner tests

from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from nr.waveform import load_plan, nco_word
from tb.apb import HOST_PROT
from tb.bench import CLOCK_PS
from tb.regs import RegMap

REGISTER_WAIT_STATES = 4
MAP = RegMap()


def run_corner(module, branches, build_name, seed=1):
    from common.sim import run_top
    run_top(module, Path(__file__).parent, branches, build_name=build_name, seed=seed)


def value(name, *args):
    return MAP.value(name, *args)


def carrier_address(group, branch, carrier, name, *args):
    return value("SDF_CARRIER_BASE", group, branch, carrier) + value(name, *args)


def branch_address(branch, name, *args):
    return value("SDF_BRANCH_BASE", branch) + value(name, *args)


class TimedApb:
    """APB4 master that checks the transfer timing of every access.

    Every transfer starts with its setup phase in the clock that follows the call, so a test
    can place an access in an exact clock.
    """

    def __init__(self, dut, timeout=2000):
        self.dut = dut
        self.timeout = timeout
        self.log = []
        self.completed = None
        self.idle()

    def idle(self):
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0

    async def setup(self, address, write, data=0, strobe=0xF, prot=HOST_PROT):
        dut = self.dut
        dut.paddr.value = address
        dut.pwrite.value = int(write)
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = strobe if write else 0
        dut.pprot.value = prot
        dut.psel.value = 1
        dut.penable.value = 0

    async def transfer(self, address, write, data=0, strobe=0xF, prot=HOST_PROT, drive_now=False):
        """Return (read data, pslverr, wait states). Without drive_now the setup waits for a falling edge."""
        dut = self.dut
        if not drive_now:
            await FallingEdge(dut.clk)
        await self.setup(address, write, data, strobe, prot)
        await FallingEdge(dut.clk)
        dut.penable.value = 1

        # Look at pready late in each access clock, where the next rising edge samples it
        waits = 0
        while True:
            await ReadOnly()
            ready = dut.pready.value
            assert ready.is_resolvable, f"pready unknown at 0x{address:x}"
            if int(ready):
                break
            waits += 1
            assert waits < self.timeout, f"no pready within {self.timeout} clocks at 0x{address:x}"
            await FallingEdge(dut.clk)
        rdata = dut.prdata.value
        error = dut.pslverr.value
        assert rdata.is_resolvable and error.is_resolvable, f"prdata or pslverr unknown at 0x{address:x}"
        rdata = int(rdata)
        error = bool(int(error))
        if write or error:
            assert rdata == 0, f"prdata 0x{rdata:x} on a write or error at 0x{address:x}"
        await RisingEdge(dut.clk)
        self.completed = get_sim_time("ps")

        # Return to idle in the falling edge after completion, where a next setup may follow
        await FallingEdge(dut.clk)
        self.idle()
        self.log.append((address, write, error, waits))
        return rdata, error, waits

    async def write(self, address, data, strobe=0xF, expect_error=False):
        _, error, waits = await self.transfer(address, True, data, strobe)
        assert error == expect_error, f"write 0x{address:x}: pslverr {error}, expected {expect_error}"
        return waits

    async def read(self, address, expect_error=False):
        data, error, _ = await self.transfer(address, False)
        assert error == expect_error, f"read 0x{address:x}: pslverr {error}, expected {expect_error}"
        return data


class Adapter:
    """Gives TimedApb the (data, error) interface of the shared master."""

    def __init__(self, apb):
        self.apb = apb

    async def write(self, address, data, strobe=0xF):
        _, error, _ = await self.apb.transfer(address, True, data, strobe)
        return error

    async def read(self, address):
        data, error, _ = await self.apb.transfer(address, False)
        return data, error


class Recorder:
    """Samples every output of the top at each falling edge, with its time."""

    def __init__(self, dut):
        self.dut = dut
        self.times = []
        self.valid = []
        self.data = []
        self.ready = []
        self.irq = []
        self.pready = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def clear(self):
        self.times, self.valid, self.data, self.ready, self.irq, self.pready = [], [], [], [], [], []

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.times.append(get_sim_time("ps"))
            self.valid.append(self._int(dut.dac_valid.value))
            self.data.append(self._int(dut.dac_data.value))
            self.ready.append(self._int(dut.s_axis_tready.value))
            self.irq.append(self._int(dut.irq.value))
            self.pready.append(self._int(dut.pready.value))

    @staticmethod
    def _int(handle_value):
        return int(handle_value) if handle_value.is_resolvable else -1

    def index_after(self, time_ps):
        """Index of the first record taken after the given time."""
        return int(np.searchsorted(np.asarray(self.times), time_ps, side="right"))

    def branch_data(self, branch):
        """Packed two-sample word of one branch at every record (-1 where unknown)."""
        return np.array([-1 if word < 0 else (word >> (64 * branch)) & ((1 << 64) - 1)
                         for word in self.data], dtype=object)

    def branch_valid(self, branch):
        return np.array([-1 if word < 0 else (word >> branch) & 1 for word in self.valid])

    def branch_ready(self, branch):
        """tready of the four carriers of one branch as a 4-bit value per record."""
        return np.array([-1 if word < 0 else (word >> (4 * branch)) & 0xF for word in self.ready])


def short_carriers(plan="narrow", samples=2000, symbols=1):
    """The first samples of a plan's carriers, enough for bit-exact comparisons."""
    carriers = load_plan(plan, symbols=symbols)
    for carrier in carriers:
        carrier.samples = carrier.samples[:samples]
    return carriers


async def enable_carriers(apb, branch, carriers, enable=True, tune=True):
    """Assign groups and program the frequency and enable of every carrier of one branch.

    Branches compared with each other keep their NCOs at zero (tune false), because a
    frequency written at a different clock leaves a different phase.
    """
    group_bits = sum(carrier.group << index for index, carrier in enumerate(carriers))
    await apb.write(branch_address(branch, "SDF_BR_GROUP"), group_bits)
    for index, carrier in enumerate(carriers):
        base = value("SDF_CARRIER_BASE", carrier.group, branch, index)
        if tune:
            await apb.write(base + value("SDF_CAR_FREQ"), nco_word(carrier.offset_mhz * 1e6))
        if enable:
            await apb.write(base + value("SDF_CAR_CTRL"), 1)


def load_lanes(bench, branches, carriers, zero=False):
    """Replace what is left in the lanes, so every listed branch starts on the same clock."""
    for branch in branches:
        for index, carrier in enumerate(carriers):
            samples = carrier.samples * (0 if zero else 1)
            lane = bench.lane(branch, index)
            lane.position = len(lane.i)
            lane.load(samples.real, samples.imag)


async def power_on(dut, clocks=8):
    """Idle every input, assert rst_n with a falling edge, then start the clock and release reset.

    Out of random initial state rst_n can start low and clk high, and then no reset event and
    no clock edge reach the registers before the first falling edge of clk, which silicon with
    a level-sensitive reset would not show. rst_n is therefore driven high and then low before
    clk is touched, so every register is in reset when clk first falls.
    """
    dut.rst_n.value = 1
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tdata.value = 0
    dut.obs_valid.value = 0
    dut.obs_data.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = 0
    dut.pwdata.value = 0
    dut.pstrb.value = 0
    dut.pprot.value = 0
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(500, unit="ps")
    dut.clk.value = 0
    await Timer(500, unit="ps")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    await ClockCycles(dut.clk, clocks)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def reset(dut, first, clocks=8):
    """Power on at a test's first call, later hold rst_n low and release it."""
    if first:
        await power_on(dut, clocks)
        return
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.s_axis_tvalid.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    await ClockCycles(dut.clk, clocks)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def first_difference(first, second):
    """Index of the first differing sample, or None when equal over the common length."""
    length = min(len(first), len(second))
    differing = np.nonzero(first[:length] != second[:length])[0]
    return int(differing[0]) if len(differing) else None
