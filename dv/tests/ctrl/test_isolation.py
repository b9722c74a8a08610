"""Host-window protection, refused accesses and engine ownership in the register file."""

import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import layout as L
from apb import HOST_PROT
from ctrl_bench import H, Bench, branch_reg, carrier_reg

NB = 4
REG_WAIT = 4
ALL_ONES = 0xFFFF_FFFF
CMD_SWAP = H.SDF_BR_CMD_SWAP_MASK
CMD_ROLLBACK = H.SDF_BR_CMD_ROLLBACK_MASK
CMD_TRIP_CLEAR = H.SDF_BR_CMD_TRIP_CLEAR_MASK
CMD_GROUP_TRIP_CLEAR = H.SDF_BR_CMD_GROUP_TRIP_CLEAR_MASK


def host_allowed(prot):
    return prot & 0b011 == HOST_PROT


class Watch:
    """Counts command strobes, memory requests and configuration changes clock by clock."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.commands = []
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            value = int(self.dut.branch_cmd.value)
            if value:
                self.commands.append(value)

    def mark(self):
        return (len(self.commands), len(self.bench.pulse.log), len(self.bench.lut.log),
                int(self.dut.branch_cfg.value))

    def changes(self, mark):
        """Describe everything that happened in the block since mark."""
        found = []
        commands, pulses, luts, cfg = mark
        if len(self.commands) != commands:
            found.append(f"command strobes {[hex(c) for c in self.commands[commands:]]}")
        if len(self.bench.pulse.log) != pulses:
            found.append(f"pulse table requests {self.bench.pulse.log[pulses:]}")
        if len(self.bench.lut.log) != luts:
            found.append(f"LUT requests {self.bench.lut.log[luts:]}")
        if int(self.dut.branch_cfg.value) != cfg:
            found.append("branch configuration changed")
        return found


async def refused(bench, addr, write, data=0, strb=0xF, prot=HOST_PROT, on_clock=None):
    """Run a transfer that must be refused and check that it changed nothing."""
    mark = bench.watch.mark()
    result = await bench.apb.transfer(addr, write, data, strb, prot, on_clock)
    await ClockCycles(bench.dut.clk, 2)
    label = f"{'write' if write else 'read'} {addr:#07x} strb {strb:04b} pprot {prot:03b}"
    assert result.error, f"{label}: served"
    assert result.data == 0, f"{label}: prdata {result.data:#x}"
    assert result.wait_states == REG_WAIT, f"{label}: {result.wait_states} wait states"
    changes = bench.watch.changes(mark)
    assert not changes, f"{label}: {changes}"


async def served(bench, addr, write, data=0, strb=0xF, prot=HOST_PROT, on_clock=None):
    result = await bench.apb.transfer(addr, write, data, strb, prot, on_clock)
    label = f"{'write' if write else 'read'} {addr:#07x} strb {strb:04b} pprot {prot:03b}"
    assert not result.error, f"{label}: PSLVERR"
    return result


async def start(dut):
    bench = Bench(dut)
    await bench.start()
    bench.watch = Watch(bench)
    return bench


async def load_state(bench):
    """Give every register that a refused access could touch a known, nonzero value."""
    await bench.write(H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, 0x5A5A_A5A5)
    for branch in range(NB):
        await bench.write(branch_reg(branch, H.SDF_BR_EVT_ENABLE), 0xF0)
        await bench.write(branch_reg(branch, H.SDF_BR_GROUP), 0b0101)
        await bench.strobe(branch, ["sum_saturation", "trip", "underflow[2]"])
    await ClockCycles(bench.dut.clk, 3)


async def read_state(bench):
    values = [await bench.read(H.SDF_GLOBAL_BASE + H.SDF_SCRATCH)]
    for branch in range(NB):
        for offset in (H.SDF_BR_CTRL, H.SDF_BR_GROUP, H.SDF_BR_EVT_FLAG, H.SDF_BR_EVT_ENABLE,
                       H.SDF_BR_CNT_SUM_SAT, H.SDF_BR_CNT_UNDERFLOW(2)):
            values.append(await bench.read(branch_reg(branch, offset)))
    return values


def host_accesses():
    """Host-window accesses with visible effects, as (address, write, data, strobe)."""
    return [
        (H.SDF_GLOBAL_BASE + H.SDF_ID, False, 0, 0),
        (H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, True, 0x1234_5678, 0xF),
        (H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, False, 0, 0),
        (branch_reg(1, H.SDF_BR_CTRL), True, 1, 0xF),
        (branch_reg(1, H.SDF_BR_CMD), True, CMD_SWAP | CMD_TRIP_CLEAR | CMD_GROUP_TRIP_CLEAR, 0xF),
        (branch_reg(2, H.SDF_BR_CMD), True, CMD_ROLLBACK, 0xF),
        (branch_reg(1, H.SDF_BR_STATUS), False, 0, 0),
        (branch_reg(1, H.SDF_BR_GROUP), True, 0b1010, 0xF),
        (branch_reg(2, H.SDF_BR_EVT_FLAG), True, ALL_ONES, 0xF),
        (branch_reg(2, H.SDF_BR_EVT_ENABLE), True, 0, 0xF),
        (branch_reg(3, H.SDF_BR_CNT_SUM_SAT), True, 0, 0xF),
        (branch_reg(3, H.SDF_BR_CNT_SUM_SAT), False, 0, 0),
        (branch_reg(0, H.SDF_BR_CFR_THRESHOLD(1)), True, 0x100, 0xF),
        (branch_reg(0, H.SDF_BR_PROT_MEAN_LIMIT), True, 0x1000, 0xF),
        (H.SDF_LUT_BASE(0) + H.SDF_LUT_OFFSET(3, 9, 1), True, 0x155, 0xF),
        (H.SDF_LUT_BASE(3) + H.SDF_LUT_OFFSET(11, 63, 0), False, 0, 0),
        (H.SDF_LUT_BASE(1) + H.SDF_LUT_ACTIVE + H.SDF_LUT_OFFSET(0, 0, 0), False, 0, 0),
    ]


@cocotb.test()
async def host_window_pprot(dut):
    """Every host-window access needs pprot[1:0] = 01, and a refused one changes nothing."""
    bench = await start(dut)
    await load_state(bench)
    bench.set_stat(2, "rollback_valid", 1)
    before = await read_state(bench)
    for prot in range(8):
        if host_allowed(prot):
            continue
        dut._log.info(f"pprot {prot:03b}: {len(host_accesses())} host accesses refused")
        for addr, write, data, strb in host_accesses():
            await refused(bench, addr, write, data, strb, prot)
        after = await read_state(bench)
        assert after == before, f"pprot {prot:03b}: state {after} against {before}"

    dut._log.info("unmapped host addresses are refused under every pprot")
    for prot in range(8):
        for addr in (0x00FFC, 0x0101C, 0x01400, 0x05000, 0x0D000):
            await refused(bench, addr, True, ALL_ONES, 0xF, prot)
            await refused(bench, addr, False, 0, 0, prot)

    dut._log.info("privileged secure accesses are served, with or without pprot[2]")
    for prot in (0b001, 0b101):
        assert (await served(bench, H.SDF_GLOBAL_BASE + H.SDF_ID, False, prot=prot)).data \
            == H.SDF_ID_RESET
        await served(bench, H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, True, prot, prot=prot)
        assert (await served(bench, H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, False, prot=prot)).data \
            == prot
        count = len(bench.lut.log)
        await served(bench, H.SDF_LUT_BASE(2) + H.SDF_LUT_OFFSET(1, 1, 1), True, 0x33, prot=prot)
        assert len(bench.lut.log) == count + 1
        mark = len(bench.watch.commands)
        await served(bench, branch_reg(3, H.SDF_BR_CMD), True, CMD_TRIP_CLEAR, prot=prot)
        strobes = [L.element(value, 3, L.BRANCH_CMD) for value in bench.watch.commands[mark:]]
        assert strobes == [L.BRANCH_CMD.put(0, "trip_clear", 1)], strobes


@cocotb.test()
async def operator_window_pprot(dut):
    """Operator windows accept every pprot, and still refuse the other group's carriers."""
    bench = await start(dut)
    await bench.write(branch_reg(2, H.SDF_BR_GROUP), 0b0110)
    for prot in range(8):
        gain = 0x1000 + prot
        await served(bench, carrier_reg(1, 2, 1, H.SDF_CAR_GAIN), True, gain, prot=prot)
        result = await served(bench, carrier_reg(1, 2, 1, H.SDF_CAR_GAIN), False, prot=prot)
        assert result.data == gain
        assert L.cfg_field(bench.cfg(2), "carrier[1].gain") == gain
        count = len(bench.pulse.log)
        await served(bench, carrier_reg(0, 2, 3, H.SDF_CAR_PULSE(prot)), True, prot, prot=prot)
        assert bench.pulse.log[count:] == [(2, 1, (3 << 5) | prot, prot)]

        dut._log.info(f"pprot {prot:03b}: the other group's carriers are refused")
        await refused(bench, carrier_reg(0, 2, 1, H.SDF_CAR_GAIN), True, 0x7777, prot=prot)
        await refused(bench, carrier_reg(0, 2, 2, H.SDF_CAR_GAIN), False, prot=prot)
        await refused(bench, carrier_reg(1, 2, 3, H.SDF_CAR_PULSE(4)), True, 1, prot=prot)
        await refused(bench, carrier_reg(1, 2, 0, H.SDF_CAR_PULSE(4)), False, prot=prot)
        assert await bench.read(carrier_reg(1, 2, 1, H.SDF_CAR_GAIN)) == gain


@cocotb.test()
async def engine_own_commands(dut):
    """SWAP and ROLLBACK are refused while the engine owns the branch, other commands act."""
    bench = await start(dut)
    for branch in range(NB):
        bench.set_stat(branch, "rollback_valid", 1)
    dut.engine_own.value = 0b0010
    await ClockCycles(dut.clk, 2)

    dut._log.info("ENGINE_OWN in BR_STATUS")
    for branch in range(NB):
        status = await bench.read(branch_reg(branch, H.SDF_BR_STATUS))
        owned = (status & H.SDF_BR_STATUS_ENGINE_OWN_MASK) >> H.SDF_BR_STATUS_ENGINE_OWN_SHIFT
        assert owned == (branch == 1), f"branch {branch}: BR_STATUS {status:#x}"

    dut._log.info("owned branch refuses swap and rollback, with every other bit of the write")
    command = branch_reg(1, H.SDF_BR_CMD)
    for data in (CMD_SWAP, CMD_ROLLBACK, CMD_SWAP | CMD_TRIP_CLEAR,
                 CMD_ROLLBACK | CMD_GROUP_TRIP_CLEAR, CMD_SWAP | CMD_ROLLBACK):
        await refused(bench, command, True, data)

    dut._log.info("owned branch takes trip clears")
    for data in (CMD_TRIP_CLEAR, CMD_GROUP_TRIP_CLEAR):
        mark = len(bench.watch.commands)
        await served(bench, command, True, data)
        strobes = [L.element(value, 1, L.BRANCH_CMD) for value in bench.watch.commands[mark:]]
        expected = L.BRANCH_CMD.put(0, "trip_clear", 1) if data == CMD_TRIP_CLEAR else \
            L.BRANCH_CMD.put(0, "group_trip_clear", 0b11)
        assert strobes == [expected], strobes

    dut._log.info("a swap bit without its byte strobe is not set")
    mark = bench.watch.mark()
    await served(bench, command, True, CMD_SWAP | CMD_ROLLBACK, strb=0b1110)
    assert not bench.watch.changes(mark)

    dut._log.info("other branches are not owned")
    for branch in (0, 2, 3):
        mark = len(bench.watch.commands)
        await served(bench, branch_reg(branch, H.SDF_BR_CMD), True, CMD_SWAP)
        strobes = [L.element(value, branch, L.BRANCH_CMD) for value in bench.watch.commands[mark:]]
        assert strobes == [L.BRANCH_CMD.put(0, "swap", 1)], strobes

    dut._log.info("ownership is sampled in access clock 3")
    dut.engine_own.value = 0
    await ClockCycles(dut.clk, 2)
    for high_clock in range(1, 6):
        def on_clock(clock, high_clock=high_clock):
            dut.engine_own.value = 0b0100 if clock == high_clock else 0

        mark = bench.watch.mark()
        result = await bench.apb.write(branch_reg(2, H.SDF_BR_CMD), CMD_SWAP, on_clock=on_clock)
        dut.engine_own.value = 0
        await ClockCycles(dut.clk, 2)
        strobes = len(bench.watch.commands) - mark[0]
        dut._log.info(f"owned in access clock {high_clock}: pslverr {result.error}, "
                      f"{strobes} strobes")
        assert result.error == (high_clock == 3)
        assert strobes == (0 if high_clock == 3 else 1)

        def status_clock(clock, high_clock=high_clock):
            dut.engine_own.value = 0b0100 if clock == high_clock else 0

        result = await bench.apb.transfer(branch_reg(2, H.SDF_BR_STATUS), False,
                                          on_clock=status_clock)
        dut.engine_own.value = 0
        owned = bool(result.data & H.SDF_BR_STATUS_ENGINE_OWN_MASK)
        assert owned == (high_clock == 3), f"BR_STATUS {result.data:#x} owned in {high_clock}"


@cocotb.test()
async def strobes_after_checks(dut):
    """Protection, address and group checks come before the zero-strobe rule."""
    bench = await start(dut)
    await load_state(bench)
    before = await read_state(bench)
    command = branch_reg(0, H.SDF_BR_CMD)

    dut._log.info("zero strobes on registers set no bit and complete without error")
    for addr in (command, branch_reg(0, H.SDF_BR_EVT_FLAG), branch_reg(0, H.SDF_BR_CNT_SUM_SAT),
                 H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, branch_reg(0, H.SDF_BR_GROUP)):
        mark = bench.watch.mark()
        await served(bench, addr, True, ALL_ONES if addr != command else 0x3, strb=0)
        assert not bench.watch.changes(mark), addr

    dut._log.info("SWAP without its strobe while SWAP_BUSY is high")
    bench.set_stat(0, "swap_busy", 1)
    mark = bench.watch.mark()
    await served(bench, command, True, CMD_SWAP | CMD_ROLLBACK, strb=0b1110)
    assert not bench.watch.changes(mark)
    await refused(bench, command, True, CMD_SWAP, strb=0b0001)
    bench.set_stat(0, "swap_busy", 0)
    await refused(bench, command, True, CMD_SWAP | CMD_ROLLBACK, strb=0b0001)

    dut._log.info("zero strobes do not hide a refusal")
    for prot in (0b000, 0b011, 0b010):
        await refused(bench, H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, True, ALL_ONES, 0, prot)
        await refused(bench, command, True, 0x3, 0, prot)
    for addr in (0x00FFC, 0x0101C, 0x20020, 0x20400, 0x3FFFC):
        await refused(bench, addr, True, ALL_ONES, 0)
    await refused(bench, carrier_reg(0, 0, 0, H.SDF_CAR_GAIN), True, ALL_ONES, 0)
    await refused(bench, carrier_reg(1, 0, 1, H.SDF_CAR_GAIN), True, ALL_ONES, 0)
    for strb in (0, 0b0011, 0b1110):
        await refused(bench, carrier_reg(1, 0, 0, H.SDF_CAR_PULSE(1)), True, 1, strb)
        await refused(bench, H.SDF_LUT_BASE(0) + H.SDF_LUT_OFFSET(0, 1, 0), True, 1, strb)
    assert await read_state(bench) == before


@cocotb.test()
async def random_refusals(dut):
    """Random windows, pprot and strobes: refused accesses take four wait states and change nothing."""
    bench = await start(dut)
    rng = random.Random(2027)
    groups = [rng.getrandbits(4) for _ in range(NB)]
    for branch in range(NB):
        await bench.write(branch_reg(branch, H.SDF_BR_GROUP), groups[branch])
    host = [H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, H.SDF_GLOBAL_BASE + H.SDF_ID, 0x00FFC, 0x05000]
    for branch in range(NB):
        host += [branch_reg(branch, offset) for offset in
                 (H.SDF_BR_PROT_RAMP, H.SDF_BR_EVT_ENABLE, H.SDF_BR_CNT_DPD_SAT, H.SDF_BR_STATUS)]
        host += [H.SDF_LUT_BASE(branch) + H.SDF_LUT_OFFSET(rng.randrange(12), rng.randrange(64), 0)]
    unmapped_host = {0x00FFC, 0x05000}
    counts = {"served": 0, "refused": 0}
    for index in range(600):
        prot = rng.getrandbits(3)
        write = rng.random() < 0.5
        strb = rng.choice((0xF, 0xF, 0, rng.getrandbits(4))) if write else 0
        data = rng.getrandbits(32)
        if rng.random() < 0.5:
            addr = rng.choice(host)
            lut = addr >= H.SDF_LUT_BASE(0)
            reject = not host_allowed(prot) or addr in unmapped_host or (lut and write and strb != 0xF)
            if addr == H.SDF_GLOBAL_BASE + H.SDF_ID:
                write = False
        else:
            group = rng.getrandbits(1)
            branch = rng.randrange(NB)
            carrier = rng.randrange(4)
            pulse = rng.random() < 0.4
            offset = H.SDF_CAR_PULSE(rng.randrange(32)) if pulse else H.SDF_CAR_GAIN
            addr = carrier_reg(group, branch, carrier, offset)
            reject = (groups[branch] >> carrier & 1) != group or (pulse and write and strb != 0xF)
        if reject:
            await refused(bench, addr, write, data, strb, prot)
            counts["refused"] += 1
        else:
            await served(bench, addr, write, data, strb, prot)
            counts["served"] += 1
        if index % 150 == 149:
            dut._log.info(f"{index + 1} transfers: {counts}")
    assert counts["refused"] > 150 and counts["served"] > 150


def test_isolation():
    from common.sim import run
    run("sdf_ctrl_regs", "test_isolation", Path(__file__).parent,
        filelists=("rtl/common.f", "rtl/ctrl.f"), build_name="ctrl-isolation")
