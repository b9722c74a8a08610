"""Clock, stimulus and cycle-by-cycle checking of the DPD path wrapper."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from model.config import DPD_TERMS as TERMS, LUT_ENTRIES as ENTRIES
from model.dpd import ActuatorModel, BankModel, ProtectModel, coef_address
from model.fixed import to_signed

PERIOD_PS = 2712


def pack_pair(pair):
    value = 0
    for slot, (i, q) in enumerate(pair):
        value |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * slot)
    return value


def unpack_pair(value):
    return tuple((to_signed(value >> (32 * slot), 16), to_signed(value >> (32 * slot + 16), 16))
                 for slot in range(2))


def pack_lags(lags):
    value = 0
    for term, (mem_lag, env_lag) in enumerate(lags):
        value |= ((mem_lag << 2) | env_lag) << (4 * term)
    return value


def random_table(rng, scale=1.0, unity=False):
    """Random Q2.16 entries; scale limits the magnitude, unity adds 1.0 to term 0."""
    limit = int(scale * (1 << 17)) - 1
    table = []
    for term in range(TERMS):
        row = []
        for _ in range(ENTRIES):
            i = rng.randint(-limit - 1, limit)
            q = rng.randint(-limit - 1, limit)
            if unity and term == 0:
                i = max(-(1 << 17), min((1 << 17) - 1, i + (1 << 16)))
            row.append((i, q))
        table.append(row)
    return table


class PathHarness:
    """Drives the wrapper at falling edges and checks every output after every rising edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.bank = BankModel()
        self.actuator = ActuatorModel()
        self.protect = ProtectModel()
        self.edge = 0
        self.mismatches = 0
        self.checked = 0
        self.expected_u = ((0, 0), (0, 0))
        self.follow_u = False
        self.log = dut._log
        self.x_source = None
        self.events = {"swap_done": 0, "host_error": 0, "engine_ready": 0, "saturation": 0, "trip": 0,
                       "host_waits": 0}

    async def start(self, reset_edge=True, before_clock=None):
        """Start the clock low, reset before its first edge and release reset after four clocks.

        With reset_edge False, rst_n is low from time 0 without a falling edge, so the first
        clock edge meets the start values, as after a synchronized power-on reset.
        before_clock is called at 2 ns, just before the clock starts.
        """
        dut = self.dut

        # Write the clock and resets ahead of the first evaluation at time 0. Each module's copy
        # of the clock starts at its own random value, so a clock still high there reaches some
        # modules as a rising edge before any reset.
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(int(reset_edge))
        dut.bank_hold.value = Immediate(0)
        for name in ("clear", "x", "term_cfg", "host_valid", "host_write", "host_addr", "host_wdata",
                     "engine_own", "engine_valid", "engine_write", "engine_addr", "engine_wdata",
                     "swap", "rollback", "protect_cfg", "trip_clear"):
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        if before_clock:
            before_clock()
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.stimulus())
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def stimulus(self):
        """Present a new x pair at every falling edge from the current source."""
        while True:
            await FallingEdge(self.dut.clk)
            pair = self.x_source() if self.x_source else ((0, 0), (0, 0))
            self.dut.x.value = pack_pair(pair)

    def random_x(self, level=32767):
        def source():
            return tuple((self.rng.randint(-level - 1, level), self.rng.randint(-level - 1, level))
                         for _ in range(2))
        self.x_source = source

    def compare(self, name, seen, expected):
        self.checked += 1
        if expected is None or seen == expected:
            return
        self.mismatches += 1
        if self.mismatches <= 20:
            self.log.error(f"edge {self.edge}: {name} is {seen}, expected {expected}")

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await Timer(1, unit="ps")
            self.edge += 1
            edge = self.edge
            rst_n = int(dut.rst_n.value)
            clear = int(dut.clear.value)
            dead = not rst_n or bool(clear)
            host = (int(dut.host_valid.value), int(dut.host_write.value), int(dut.host_addr.value),
                    int(dut.host_wdata.value))
            engine = (int(dut.engine_valid.value), int(dut.engine_write.value),
                      int(dut.engine_addr.value), int(dut.engine_wdata.value))
            self.bank.step(rst_n or int(dut.bank_hold.value), int(dut.swap.value), int(dut.rollback.value),
                           int(dut.engine_own.value), host, engine)
            self.actuator.record(edge, unpack_pair(int(dut.x.value)), dead, self.bank.read_state(),
                                 int(dut.term_cfg.value))
            # Take u from the design while the active table holds contents the model does not know
            if self.follow_u:
                u, saturation = unpack_pair(int(dut.u.value)), bool(int(dut.saturation.value))
            else:
                u, saturation = self.actuator.output(edge)
            protect = self.protect.step(edge, self.expected_u, dead, int(dut.trip_clear.value),
                                        int(dut.protect_cfg.value))
            self.expected_u = u

            outputs = self.bank.outputs()
            self.events["swap_done"] += outputs["swap_done"]
            self.events["host_error"] += outputs["host_error"] or 0
            self.events["engine_ready"] += outputs["engine_ready"]
            self.events["saturation"] += int(saturation)
            self.events["trip"] += protect["trip"]
            self.events["host_waits"] += int(host[0] and outputs["busy"])
            self.compare("u", unpack_pair(int(dut.u.value)), u)
            self.compare("saturation", int(dut.saturation.value), int(saturation))
            for name, value in self.bank.outputs().items():
                if name == "host_rdata" and value is not None and self.bank.host_state == "respond":
                    self.compare(name, int(dut.host_rdata.value), value)
                elif name != "host_rdata":
                    self.compare(name, int(getattr(dut, name).value), value)
            self.compare("dac", unpack_pair(int(dut.dac.value)), protect["dac"])
            for name in ("trip", "tripped", "mean_power", "peak_power"):
                self.compare(name, int(getattr(dut, name).value), protect[name])

    # Host and engine accesses

    async def access(self, write, addr, wdata=0, port="host", hold_after=True):
        """Present one request at the next falling edge and wait for its response."""
        dut = self.dut
        await FallingEdge(dut.clk)
        getattr(dut, f"{port}_valid").value = 1
        getattr(dut, f"{port}_write").value = int(write)
        getattr(dut, f"{port}_addr").value = addr
        getattr(dut, f"{port}_wdata").value = wdata & 0xFFFFFFFF
        waited = 0
        while True:
            await FallingEdge(dut.clk)
            if int(getattr(dut, f"{port}_ready").value):
                break
            waited += 1
            assert waited < 1000, f"{port} access to {addr:#x} never completed"
        error = int(getattr(dut, f"{port}_error").value)
        rdata = int(dut.host_rdata.value) if port == "host" else 0
        await FallingEdge(dut.clk)
        getattr(dut, f"{port}_valid").value = 0
        return error, rdata, waited

    async def load_shadow(self, table, port="host"):
        for term in range(TERMS):
            for entry in range(ENTRIES):
                for part in range(2):
                    error, _, _ = await self.access(True, coef_address(term, entry, part),
                                                    table[term][entry][part], port=port)
                    assert not error, "shadow write refused"

    async def command(self, name):
        """Pulse swap or rollback for one clock once the bank is idle."""
        dut = self.dut
        await FallingEdge(dut.clk)
        while int(dut.busy.value):
            await FallingEdge(dut.clk)
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0

    async def wait_idle(self, extra=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        while int(dut.busy.value):
            await FallingEdge(dut.clk)
        if extra:
            await ClockCycles(dut.clk, extra)

    async def pulse(self, name, cycles=1):
        dut = self.dut
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 1
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        getattr(dut, name).value = 0

    async def settle(self, cycles=40):
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)

    def finish(self, what):
        self.log.info(f"{what}: {self.checked} output checks over {self.edge} edges, "
                      f"{self.mismatches} mismatches, events {self.events}")
        assert self.mismatches == 0, f"{what}: {self.mismatches} mismatches against the model"


