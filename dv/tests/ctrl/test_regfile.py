"""Unit tests of the register file (sdf_ctrl) against the interface specification."""

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import layout as L
from ctrl_bench import H, Bench, branch_reg, carrier_reg
from header import register_instances

NB = 4
REG_WAIT = 4
MEM_WAIT = 5


@cocotb.test()
async def reset_and_first_access(dut):
    """pready stays low in reset, and a transfer in the first clock after reset completes."""
    bench = Bench(dut)
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    dut._log.info("transfer held in reset")
    await FallingEdge(dut.clk)
    await bench.apb.setup(H.SDF_GLOBAL_BASE + H.SDF_ID, False)
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    for _ in range(8):
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 0, "pready high in reset"
    dut.rst_n.value = 1
    clocks = 1
    while True:
        await FallingEdge(dut.clk)
        clocks += 1
        if int(dut.pready.value):
            break
        assert clocks < 20
    assert clocks == REG_WAIT + 1, f"pready in access clock {clocks} counted from the release"
    assert int(dut.prdata.value) == H.SDF_ID_RESET and not int(dut.pslverr.value)
    await FallingEdge(dut.clk)
    bench.apb.idle()

    dut._log.info("setup phase in the first clock after reset")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    dut.rst_n.value = 1
    await bench.apb.setup(H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, True, 0x1234_5678)
    result = await bench.apb.access()
    assert not result.error and result.wait_states == REG_WAIT
    assert await bench.read(H.SDF_GLOBAL_BASE + H.SDF_SCRATCH) == 0x1234_5678

    dut._log.info("reset in mid-transfer")
    await FallingEdge(dut.clk)
    await bench.apb.setup(H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, True, 0xDEAD_BEEF)
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.apb.idle()
    await ClockCycles(dut.clk, 2, rising=False)
    assert int(dut.pready.value) == 0
    dut.rst_n.value = 1
    assert await bench.read(H.SDF_GLOBAL_BASE + H.SDF_SCRATCH) == 0, "reset kept a write"


@cocotb.test()
async def wait_states(dut):
    """Registers take four wait states, memory windows five plus the memory's delay."""
    bench = Bench(dut)
    await bench.start()
    targets = [H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, branch_reg(2, H.SDF_BR_PROT_RAMP),
               carrier_reg(0, 3, 1, H.SDF_CAR_FREQ), branch_reg(1, H.SDF_BR_CMD)]
    for addr in targets:
        for write in (False, True):
            result = await bench.apb.transfer(addr, write, 0)
            dut._log.info(f"register {addr:#07x} write={write}: {result.wait_states} wait states")
            assert not result.error and result.wait_states == REG_WAIT
    for delay in (0, 1, 3):
        bench.pulse.delay = delay
        bench.lut.delay = delay
        for addr in (carrier_reg(0, 0, 2, H.SDF_CAR_PULSE(5)),
                     H.SDF_LUT_BASE(3) + H.SDF_LUT_OFFSET(2, 7, 1)):
            for write in (False, True):
                result = await bench.apb.transfer(addr, write, 0x11)
                dut._log.info(f"memory {addr:#07x} delay {delay}: {result.wait_states} wait states")
                assert not result.error and result.wait_states == MEM_WAIT + delay

    dut._log.info("back-to-back transfers")
    await FallingEdge(dut.clk)
    await bench.apb.setup(H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, True, 0xA5A5_0001)
    first = await bench.apb.access(chain=True)
    await bench.apb.setup(H.SDF_GLOBAL_BASE + H.SDF_SCRATCH, False)
    second = await bench.apb.access()
    assert not first.error and second.data == 0xA5A5_0001
    assert second.wait_states == REG_WAIT


@cocotb.test()
async def byte_strobes(dut):
    """pstrb selects bytes of registers and must be full on memory windows."""
    bench = Bench(dut)
    await bench.start()
    scratch = H.SDF_GLOBAL_BASE + H.SDF_SCRATCH
    await bench.write(scratch, 0x1122_3344)
    await bench.write(scratch, 0xAABB_CCDD, strb=0b0101)
    assert await bench.read(scratch) == 0x11BB_33DD
    await bench.write(scratch, 0xFFFF_FFFF, strb=0)
    assert await bench.read(scratch) == 0x11BB_33DD

    limit = branch_reg(1, H.SDF_BR_PROT_MEAN_LIMIT)
    await bench.write(limit, 0x8765_4321, strb=0b1000)
    assert await bench.read(limit) == 0x8700_0000
    assert L.cfg_field(bench.cfg(1), "protect.mean_limit") == 0x8700_0000

    dut._log.info("pprot[2] is ignored on the host window")
    for prot in (0b001, 0b101):
        result = await bench.apb.write(scratch, prot, prot=prot)
        assert not result.error
        result = await bench.apb.read(scratch, prot=prot ^ 0b100)
        assert result.data == prot and not result.error

    dut._log.info("partial strobes on memory windows")
    before = len(bench.pulse.log) + len(bench.lut.log)
    for strb in (0, 0b0001, 0b0111, 0b1110):
        result = await bench.apb.write(carrier_reg(0, 0, 0, H.SDF_CAR_PULSE(0)), 5, strb=strb)
        assert result.error
        result = await bench.apb.write(H.SDF_LUT_BASE(0), 5, strb=strb)
        assert result.error
    assert len(bench.pulse.log) + len(bench.lut.log) == before, "partial write forwarded"


@cocotb.test()
async def sticky_flags(dut):
    """Flags are sticky and write-one-to-clear, and a set wins over a clear."""
    bench = Bench(dut)
    await bench.start()
    flag = branch_reg(2, H.SDF_BR_EVT_FLAG)
    await bench.strobe(2, ["underflow[1]", "trip", "peak_drop[1][0]", "budget_refusal[0][3]"])
    await ClockCycles(dut.clk, 3)
    expected = ((1 << 1) | H.SDF_EVT_TRIP_MASK | (1 << H.SDF_EVT_PEAK_DROP_BIT(1, 0))
                | (1 << H.SDF_EVT_BUDGET_REFUSAL_BIT(0, 3)))
    assert await bench.read(flag) == expected
    for other in (0, 1, 3):
        assert await bench.read(branch_reg(other, H.SDF_BR_EVT_FLAG)) == 0

    dut._log.info("write one to clear, with byte strobes")
    await bench.write(flag, H.SDF_EVT_TRIP_MASK | (1 << 1), strb=0b0001)
    expected &= ~(H.SDF_EVT_TRIP_MASK | (1 << 1))
    assert await bench.read(flag) == expected
    await bench.write(flag, 0xFFFF_FFFF, strb=0b1010)
    expected &= ~0xFF00_FF00
    assert await bench.read(flag) == expected
    await bench.write(flag, 0xFFFF_FFFF)
    assert await bench.read(flag) == 0

    dut._log.info("every event sets its own bit")
    names = {f"underflow[{c}]": c for c in range(4)}
    names.update({"sum_saturation": 4, "dpd_saturation": 5, "swap_done": 6, "trip": 7,
                  "group_trip[0]": 8, "group_trip[1]": 9})
    names.update({f"peak_drop[{s}][{g}]": H.SDF_EVT_PEAK_DROP_BIT(s, g)
                  for s in range(2) for g in range(2)})
    names.update({f"budget_refusal[{s}][{c}]": H.SDF_EVT_BUDGET_REFUSAL_BIT(s, c)
                  for s in range(2) for c in range(4)})
    for name, bit in names.items():
        await bench.strobe(0, [name])
        await ClockCycles(dut.clk, 2)
        assert await bench.read(branch_reg(0, H.SDF_BR_EVT_FLAG)) == 1 << bit, name
        await bench.write(branch_reg(0, H.SDF_BR_EVT_FLAG), 1 << bit)

    dut._log.info("event against clear: strobe in access clock 1, 2 and 3 of the clearing write")
    for clock, survives in ((1, False), (2, True), (3, True)):
        await bench.strobe(2, ["sum_saturation"])
        await ClockCycles(dut.clk, 2)
        value = bench.event_value(2, ["sum_saturation"])

        def on_clock(k, clock=clock, value=value):
            dut.branch_evt.value = value if k == clock else 0

        result = await bench.apb.write(flag, H.SDF_EVT_SUM_SAT_MASK, on_clock=on_clock)
        dut.branch_evt.value = 0
        assert not result.error
        seen = await bench.read(flag)
        dut._log.info(f"strobe in clock {clock}: flag {seen:#x}")
        assert seen == (H.SDF_EVT_SUM_SAT_MASK if survives else 0)
        await bench.write(flag, 0xFFFF_FFFF)


@cocotb.test()
async def counters(dut):
    """Counters count each strobe, saturate, clear on write and keep an event that meets a clear."""
    bench = Bench(dut)
    await bench.start()
    counted = {f"underflow[{c}]": H.SDF_BR_CNT_UNDERFLOW(c) for c in range(4)}
    counted.update({"sum_saturation": H.SDF_BR_CNT_SUM_SAT, "dpd_saturation": H.SDF_BR_CNT_DPD_SAT})
    counted.update({f"peak_drop[{s}][{g}]": H.SDF_BR_CNT_PEAK_DROP(s, g)
                    for s in range(2) for g in range(2)})
    counted.update({f"budget_refusal[{s}][{c}]": H.SDF_BR_CNT_BUDGET_REFUSAL(s, c)
                    for s in range(2) for c in range(4)})
    rng = random.Random(7)
    expected = {name: rng.randint(1, 9) for name in counted}
    dut._log.info("distinct counts on branch 3")
    for round_index in range(max(expected.values())):
        names = [name for name, count in expected.items() if count > round_index]
        await bench.strobe(3, names)
    await ClockCycles(dut.clk, 3)
    for name, offset in counted.items():
        assert await bench.read(branch_reg(3, offset)) == expected[name], name
        assert await bench.read(branch_reg(0, offset)) == 0, name
    for name in ("swap_done", "trip", "group_trip[0]"):
        await bench.strobe(3, [name])
    for name, offset in counted.items():
        assert await bench.read(branch_reg(3, offset)) == expected[name], f"{name} after others"

    dut._log.info("clear by write, none with pstrb zero")
    offset = H.SDF_BR_CNT_UNDERFLOW(2)
    await bench.write(branch_reg(3, offset), 0, strb=0)
    assert await bench.read(branch_reg(3, offset)) == expected["underflow[2]"]
    await bench.write(branch_reg(3, offset), 0x1234, strb=0b1000)
    assert await bench.read(branch_reg(3, offset)) == 0
    assert await bench.read(branch_reg(3, H.SDF_BR_CNT_UNDERFLOW(1))) == expected["underflow[1]"]

    dut._log.info("increment against clear")
    offset = H.SDF_BR_CNT_DPD_SAT
    for clock, after in ((1, 0), (2, 1), (3, 1)):
        await bench.strobe(3, ["dpd_saturation"], clocks=5)
        await ClockCycles(dut.clk, 2)
        value = bench.event_value(3, ["dpd_saturation"])

        def on_clock(k, clock=clock, value=value):
            dut.branch_evt.value = value if k == clock else 0

        await bench.apb.write(branch_reg(3, offset), 0, on_clock=on_clock)
        dut.branch_evt.value = 0
        seen = await bench.read(branch_reg(3, offset))
        dut._log.info(f"strobe in clock {clock}: count {seen}")
        assert seen == after

    dut._log.info("saturation at the counter maximum")
    await bench.strobe(1, ["budget_refusal[1][2]"], clocks=H.SDF_CNT_MAX + 100)
    await ClockCycles(dut.clk, 3)
    assert await bench.read(branch_reg(1, H.SDF_BR_CNT_BUDGET_REFUSAL(1, 2))) == H.SDF_CNT_MAX
    await bench.strobe(1, ["budget_refusal[1][2]"])
    assert await bench.read(branch_reg(1, H.SDF_BR_CNT_BUDGET_REFUSAL(1, 2))) == H.SDF_CNT_MAX
    await bench.write(branch_reg(1, H.SDF_BR_CNT_BUDGET_REFUSAL(1, 2)), 0)
    assert await bench.read(branch_reg(1, H.SDF_BR_CNT_BUDGET_REFUSAL(1, 2))) == 0


@cocotb.test()
async def interrupts(dut):
    """irq[b] is the OR of branch b's flags masked by its enables, as a level."""
    bench = Bench(dut)
    await bench.start()
    irq_status = H.SDF_GLOBAL_BASE + H.SDF_IRQ_STATUS
    await bench.strobe(1, ["trip", "underflow[0]"])
    await ClockCycles(dut.clk, 4)
    assert int(dut.irq.value) == 0, "interrupt while masked"
    assert await bench.read(branch_reg(1, H.SDF_BR_EVT_PENDING)) == 0

    dut._log.info("enable one flagged event")
    await bench.write(branch_reg(1, H.SDF_BR_EVT_ENABLE), H.SDF_EVT_UNDERFLOW_MASK)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0b0010
    assert await bench.read(irq_status) == 0b0010
    assert await bench.read(branch_reg(1, H.SDF_BR_EVT_PENDING)) == 1
    assert await bench.read(branch_reg(1, H.SDF_BR_EVT_ENABLE)) == H.SDF_EVT_UNDERFLOW_MASK

    dut._log.info("clearing a masked flag keeps the interrupt")
    await bench.write(branch_reg(1, H.SDF_BR_EVT_FLAG), H.SDF_EVT_TRIP_MASK)
    assert int(dut.irq.value) == 0b0010

    dut._log.info("irq falls in access clock 5 of the clearing write")
    levels = {}

    def on_clock(k):
        levels[k] = int(dut.irq.value)

    await bench.apb.write(branch_reg(1, H.SDF_BR_EVT_FLAG), 1, on_clock=on_clock)
    dut._log.info(f"irq by access clock: {levels}")
    assert [levels[k] for k in range(1, 6)] == [2, 2, 2, 2, 0]

    dut._log.info("branches are independent")
    for branch in range(NB):
        await bench.write(branch_reg(branch, H.SDF_BR_EVT_ENABLE), 0xFFFF_FFFF)
        assert await bench.read(branch_reg(branch, H.SDF_BR_EVT_ENABLE)) == H.SDF_EVT_ALL_MASK
    for branch in (3, 0):
        await bench.strobe(branch, ["budget_refusal[1][1]"])
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 0b1001
    assert await bench.read(irq_status) == 0b1001
    await bench.write(branch_reg(0, H.SDF_BR_EVT_ENABLE), 0)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0b1000
    await bench.write(branch_reg(3, H.SDF_BR_EVT_FLAG), 0xFFFF_FFFF)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0


@cocotb.test()
async def commands(dut):
    """Command bits give one-clock strobes, refused while a swap is pending."""
    bench = Bench(dut)
    await bench.start()
    for branch in range(NB):
        bench.set_stat(branch, "rollback_valid", 1)
    cases = [(H.SDF_BR_CMD_SWAP_MASK, {"swap": 1}),
             (H.SDF_BR_CMD_ROLLBACK_MASK, {"rollback": 1}),
             (H.SDF_BR_CMD_TRIP_CLEAR_MASK, {"trip_clear": 1}),
             (H.SDF_BR_CMD_GROUP_TRIP_CLEAR_MASK, {"group_trip_clear": 3}),
             (1 << H.SDF_BR_CMD_GROUP_TRIP_CLEAR_SHIFT, {"group_trip_clear": 1}),
             (H.SDF_BR_CMD_SWAP_MASK | H.SDF_BR_CMD_TRIP_CLEAR_MASK, {"swap": 1, "trip_clear": 1})]
    for branch in (0, 2):
        for value, fields in cases:
            seen = {}

            def on_clock(k, seen=seen):
                seen[k] = [bench.cmd(b) for b in range(NB)]

            result = await bench.apb.write(branch_reg(branch, H.SDF_BR_CMD), value,
                                           on_clock=on_clock)
            assert not result.error
            expected = 0
            for name, field in fields.items():
                expected = L.BRANCH_CMD.put(expected, name, field)
            for k, commands in seen.items():
                want = [expected if (k == 4 and b == branch) else 0 for b in range(NB)]
                assert commands == want, f"clock {k}: {commands} for {value:#x}"
    assert await bench.read(branch_reg(0, H.SDF_BR_CMD)) == 0

    dut._log.info("no command without the byte strobe")
    seen = []
    await bench.apb.write(branch_reg(1, H.SDF_BR_CMD), 0x1F, strb=0b1110,
                          on_clock=lambda k: seen.append(bench.cmd(1)))
    assert not any(seen)

    dut._log.info("swap and rollback refused while busy, and together")
    bench.set_stat(1, "swap_busy", 1)
    for value in (H.SDF_BR_CMD_SWAP_MASK, H.SDF_BR_CMD_ROLLBACK_MASK,
                  H.SDF_BR_CMD_SWAP_MASK | H.SDF_BR_CMD_TRIP_CLEAR_MASK | H.SDF_BR_CMD_GROUP_TRIP_CLEAR_MASK):
        seen = []
        result = await bench.apb.write(branch_reg(1, H.SDF_BR_CMD), value,
                                       on_clock=lambda k: seen.append(bench.cmd(1)))
        assert result.error and not any(seen), f"{value:#x} while busy"
    seen = []
    result = await bench.apb.write(branch_reg(1, H.SDF_BR_CMD), H.SDF_BR_CMD_TRIP_CLEAR_MASK,
                                   on_clock=lambda k: seen.append(bench.cmd(1)))
    assert not result.error and L.BRANCH_CMD.put(0, "trip_clear", 1) in seen
    result = await bench.apb.write(branch_reg(2, H.SDF_BR_CMD), H.SDF_BR_CMD_SWAP_MASK)
    assert not result.error, "busy of another branch refused a swap"
    bench.set_stat(1, "swap_busy", 0)
    seen = []
    result = await bench.apb.write(branch_reg(1, H.SDF_BR_CMD),
                                   H.SDF_BR_CMD_SWAP_MASK | H.SDF_BR_CMD_ROLLBACK_MASK,
                                   on_clock=lambda k: seen.append(bench.cmd(1)))
    assert result.error and not any(seen)


@cocotb.test()
async def rollback_without_copy(dut):
    """A rollback without a valid rollback copy is refused, and accepted once a swap has saved one."""
    bench = Bench(dut)
    await bench.start()
    command = branch_reg(3, H.SDF_BR_CMD)
    rollback = L.BRANCH_CMD.put(0, "rollback", 1)

    dut._log.info("rollback after reset")
    for value in (H.SDF_BR_CMD_ROLLBACK_MASK,
                  H.SDF_BR_CMD_ROLLBACK_MASK | H.SDF_BR_CMD_TRIP_CLEAR_MASK):
        seen = []
        result = await bench.apb.write(command, value, on_clock=lambda k: seen.append(bench.cmd(3)))
        assert result.error and not any(seen), f"{value:#x} without a rollback copy"
    status = await bench.read(branch_reg(3, H.SDF_BR_STATUS))
    assert not status & H.SDF_BR_STATUS_ROLLBACK_VALID_MASK

    dut._log.info("swap needs no rollback copy")
    seen = []
    result = await bench.apb.write(command, H.SDF_BR_CMD_SWAP_MASK,
                                   on_clock=lambda k: seen.append(bench.cmd(3)))
    assert not result.error and L.BRANCH_CMD.put(0, "swap", 1) in seen

    dut._log.info("rollback after the swap has completed")
    bench.set_stat(3, "rollback_valid", 1)
    result = await bench.apb.write(branch_reg(2, H.SDF_BR_CMD), H.SDF_BR_CMD_ROLLBACK_MASK)
    assert result.error, "rollback copy of another branch accepted a rollback"
    seen = []
    result = await bench.apb.write(command, H.SDF_BR_CMD_ROLLBACK_MASK,
                                   on_clock=lambda k: seen.append(bench.cmd(3)))
    assert not result.error and seen.count(rollback) == 1, "rollback with a valid copy refused"


@cocotb.test()
async def error_responses(dut):
    """Unmapped, cross-group and memory errors answer PSLVERR and change nothing."""
    bench = Bench(dut)
    await bench.start()
    await bench.write(branch_reg(2, H.SDF_BR_GROUP), 0b0100)
    cfgs = [bench.cfg(b) for b in range(NB)]
    scratch = await bench.read(H.SDF_GLOBAL_BASE + H.SDF_SCRATCH)
    unmapped = [0x00018, 0x0001C, 0x00028, 0x00FFC, 0x0101C, 0x01040 + 4 * 12, 0x0107C,
                0x0109C, 0x010C0, 0x01118, 0x01130, 0x01160, 0x01FFC, 0x05000, 0x0D000,
                0x0BFFC, 0x20020, 0x2007C, 0x20400, 0x20FFC, 0x24000, 0x2F000,
                0x34000, 0x3FFFC]
    for addr in unmapped:
        for write in (False, True):
            result = await bench.apb.transfer(addr, write, 0xFFFF_FFFF)
            assert result.error and result.data == 0, f"{addr:#07x} write={write}"
    dut._log.info(f"{len(unmapped)} unmapped addresses answered PSLVERR")

    dut._log.info("cross-group carrier access")
    for group, carrier, allowed in ((0, 2, False), (1, 2, True), (1, 1, False), (0, 1, True)):
        for offset in (H.SDF_CAR_GAIN, H.SDF_CAR_POWER, H.SDF_CAR_PULSE(3)):
            for write in (False, True):
                before = len(bench.pulse.log)
                result = await bench.apb.transfer(carrier_reg(group, 2, carrier, offset), write,
                                                  0x7FFF if offset != H.SDF_CAR_GAIN else 0x4000)
                assert result.error != allowed, f"group {group} carrier {carrier} {offset:#x}"
                if not allowed:
                    assert len(bench.pulse.log) == before
    assert [bench.cfg(b) for b in range(NB)] == cfgs
    assert await bench.read(H.SDF_GLOBAL_BASE + H.SDF_SCRATCH) == scratch

    dut._log.info("memory error response")
    bench.lut.error_addrs = {H.SDF_LUT_OFFSET(13, 0, 0) // 4}
    result = await bench.apb.read(H.SDF_LUT_BASE(1) + H.SDF_LUT_OFFSET(13, 0, 0))
    assert result.error and result.data == 0
    result = await bench.apb.read(H.SDF_LUT_BASE(1) + H.SDF_LUT_OFFSET(11, 0, 0))
    assert not result.error
    bench.pulse.error_addrs = {(1 << 5) | 4}
    result = await bench.apb.write(carrier_reg(0, 0, 1, H.SDF_CAR_PULSE(4)), 3)
    assert result.error


@cocotb.test()
async def configuration_outputs(dut):
    """Reset values and every register field reach the right bits of branch_cfg."""
    bench = Bench(dut)
    await bench.start()
    await ClockCycles(dut.clk, 2)
    for branch in range(NB):
        cfg = bench.cfg(branch)
        assert L.cfg_field(cfg, "soft_reset") == 0
        for c in range(4):
            assert L.cfg_field(cfg, f"carrier[{c}].enable") == 0
            assert L.cfg_field(cfg, f"carrier[{c}].gain") == 0x4000
            assert L.cfg_field(cfg, f"carrier[{c}].evm_budget") == 1638
        for s in range(2):
            assert L.cfg_field(cfg, f"cfr[{s}].threshold") == 0xFFFF
        for j in range(12):
            assert L.cfg_field(cfg, f"dpd_term[{j}].mem_lag") == j % 4
            assert L.cfg_field(cfg, f"dpd_term[{j}].env_lag") == (j % 4 + j // 4) % 4
        assert L.cfg_field(cfg, "protect.mean_limit") == 0
        assert L.cfg_field(cfg, "protect.peak_limit") == 0
        assert L.cfg_field(cfg, "group_limit.limit[0]") == 0

    rng = random.Random(11)
    branch = 2
    checks = []
    for c in range(4):
        for offset, path, width in ((H.SDF_CAR_CTRL, "enable", 1), (H.SDF_CAR_GAIN, "gain", 16),
                                    (H.SDF_CAR_FREQ, "freq", 32),
                                    (H.SDF_CAR_EVM_BUDGET, "evm_budget", 16),
                                    (H.SDF_CAR_CFR_WEIGHT, "cfr_weight", 16),
                                    (H.SDF_CAR_PULSE_ENERGY, "pulse_energy", 16),
                                    (H.SDF_CAR_METER_WINDOW, "meter_window", 4)):
            checks.append((carrier_reg(0, branch, c, offset), 0, f"carrier[{c}].{path}", width))
    for s in range(2):
        checks += [(branch_reg(branch, H.SDF_BR_CFR_THRESHOLD(s)), 0, f"cfr[{s}].threshold", 16),
                   (branch_reg(branch, H.SDF_BR_CFR_PULSE(s)), 0, f"cfr[{s}].pulse_len", 5),
                   (branch_reg(branch, H.SDF_BR_CFR_PULSE(s)), 8, f"cfr[{s}].leak_shift", 5),
                   (branch_reg(branch, H.SDF_BR_CFR_SHARE(s)), 0, f"cfr[{s}].budget_share", 16),
                   (branch_reg(branch, H.SDF_BR_CFR_GUARANTEE(s)), 0, f"cfr[{s}].guaranteed[0]", 4),
                   (branch_reg(branch, H.SDF_BR_CFR_GUARANTEE(s)), 4, f"cfr[{s}].guaranteed[1]", 4)]
    for j in range(12):
        checks += [(branch_reg(branch, H.SDF_BR_DPD_LAG(j)), 0, f"dpd_term[{j}].mem_lag", 2),
                   (branch_reg(branch, H.SDF_BR_DPD_LAG(j)), 4, f"dpd_term[{j}].env_lag", 2)]
    checks += [(branch_reg(branch, H.SDF_BR_PROT_WINDOW), 0, "protect.window_log2", 5),
               (branch_reg(branch, H.SDF_BR_PROT_MEAN_LIMIT), 0, "protect.mean_limit", 32),
               (branch_reg(branch, H.SDF_BR_PROT_PEAK_LIMIT), 0, "protect.peak_limit", 32),
               (branch_reg(branch, H.SDF_BR_PROT_RAMP), 0, "protect.ramp_len", 16),
               (branch_reg(branch, H.SDF_BR_GLIM_WINDOW), 0, "group_limit.window_log2", 5),
               (branch_reg(branch, H.SDF_BR_GLIM_LIMIT(0)), 0, "group_limit.limit[0]", 32),
               (branch_reg(branch, H.SDF_BR_GLIM_LIMIT(1)), 0, "group_limit.limit[1]", 32),
               (branch_reg(branch, H.SDF_BR_CTRL), 0, "soft_reset", 1)]
    others = [bench.cfg(b) for b in range(NB) if b != branch]
    for addr, shift, path, width in checks:
        value = rng.getrandbits(width) | 1
        current = await bench.read(addr)
        mask = ((1 << width) - 1) << shift
        await bench.write(addr, (current & ~mask) | (value << shift))
        assert L.cfg_field(bench.cfg(branch), path) == value, path
        assert (await bench.read(addr) & mask) >> shift == value, path
    assert [bench.cfg(b) for b in range(NB) if b != branch] == others
    dut._log.info(f"{len(checks)} fields reach branch_cfg of branch {branch}")

    dut._log.info("group assignment")
    await bench.write(branch_reg(branch, H.SDF_BR_GROUP), 0b1010)
    groups = [L.cfg_field(bench.cfg(branch), f"carrier[{c}].group") for c in range(4)]
    assert groups == [0, 1, 0, 1]


@cocotb.test()
async def memory_windows(dut):
    """Memory windows forward word addresses and data, and return read data."""
    bench = Bench(dut)
    await bench.start()
    await bench.write(branch_reg(1, H.SDF_BR_GROUP), 0b1000)
    await bench.write(carrier_reg(1, 1, 3, H.SDF_CAR_PULSE(31)), 0x0000_8001)
    await bench.write(carrier_reg(0, 1, 0, H.SDF_CAR_PULSE(0)), 0x0000_1234)
    assert bench.pulse.log[-2] == (1, 1, (3 << 5) | 31, 0x8001)
    assert bench.pulse.log[-1] == (1, 1, 0, 0x1234)
    assert await bench.read(carrier_reg(1, 1, 3, H.SDF_CAR_PULSE(31))) == 0x8001
    await bench.write(H.SDF_LUT_BASE(3) + H.SDF_LUT_OFFSET(11, 63, 1), 0x3_FFFF)
    assert bench.lut.log[-1] == (3, 1, (11 << 7) | (63 << 1) | 1, 0x3_FFFF)
    await bench.read(H.SDF_LUT_BASE(3) + H.SDF_LUT_ACTIVE + H.SDF_LUT_OFFSET(4, 2, 0))
    assert bench.lut.log[-1][:3] == (3, 0, 0x800 | (4 << 7) | (2 << 1))
    assert await bench.read(H.SDF_LUT_BASE(3) + H.SDF_LUT_OFFSET(11, 63, 1)) == 0x3_FFFF
    assert all(entry[0] == 3 for entry in bench.lut.log)


@cocotb.test()
async def random_access(dut):
    """Random reads and writes with random strobes and windows against a register model."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(2026)
    registers = [reg for reg in register_instances(H, NB) if reg.access == "RW"]
    values = {(reg.scope, reg.branch, reg.carrier, reg.offset): reg.reset for reg in registers}
    groups = [0] * NB
    unmapped = [0x00018, 0x00FFC, 0x0101C, 0x0107C, 0x010C0, 0x01160, 0x05000, 0x0D000,
                0x20020, 0x20400, 0x2F000, 0x3FFFC]
    mismatches = 0
    for index in range(1500):
        kind = rng.random()
        if kind < 0.05:
            addr = rng.choice(unmapped)
            result = await bench.apb.transfer(addr, rng.random() < 0.5, rng.getrandbits(32))
            if not result.error:
                dut._log.error(f"{index}: unmapped {addr:#07x} without PSLVERR")
                mismatches += 1
            continue
        reg = rng.choice(registers)
        group = rng.randint(0, 1) if reg.scope == "carrier" else 0
        allowed = reg.scope != "carrier" or groups[reg.branch] >> reg.carrier & 1 == group
        key = (reg.scope, reg.branch, reg.carrier, reg.offset)
        addr = reg.address(H, group)
        if rng.random() < 0.5:
            data = rng.getrandbits(32)
            strb = rng.getrandbits(4)
            result = await bench.apb.write(addr, data, strb)
            if allowed:
                mask = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
                mask &= reg.writable
                values[key] = (values[key] & ~mask) | (data & mask)
                if reg.scope == "branch" and reg.offset == H.SDF_BR_GROUP:
                    groups[reg.branch] = values[key]

                # Clear every held delay on a write to the lag range, which needs a strobe
                if reg.scope == "engine" and reg.offset == H.SDF_ENG_LAG and strb != 0:
                    for other in values:
                        if other[0] == "engine_branch" and other[3] == H.SDF_ENG_BR_LAG:
                            values[other] &= ~H.SDF_ENG_BR_LAG_VALID_MASK
        else:
            result = await bench.apb.read(addr)
            if allowed and result.data != values[key]:
                dut._log.error(f"{index}: {reg.label} read {result.data:#x}, model {values[key]:#x}")
                mismatches += 1
        if result.error == allowed:
            dut._log.error(f"{index}: {reg.label} group {group} pslverr {result.error}")
            mismatches += 1
    dut._log.info(f"1500 random transfers, {mismatches} mismatches")
    assert mismatches == 0


@cocotb.test()
async def spill_table_and_stale(dut):
    """Spill entries reach the branch, and operator retunes with a detector on mark them stale."""
    bench = Bench(dut)
    await bench.start()
    branch = 1

    dut._log.info("spill table, diagonal never stored")
    for source in range(4):
        for target in range(4):
            await bench.write(branch_reg(branch, H.SDF_BR_CFR_SPILL(source, target)),
                              0x0100_0000 * (source + 1) + 0x10 * target + 7)
    for source in range(4):
        for target in range(4):
            expected = 0 if source == target else 0x0100_0000 * (source + 1) + 0x10 * target + 7
            seen = await bench.read(branch_reg(branch, H.SDF_BR_CFR_SPILL(source, target)))
            assert seen == expected, f"spill [{source}][{target}] read {seen:#x}"
            field = L.BRANCH_CFG.get(bench.cfg(branch), f"cfr_spill[{source}][{target}]")
            assert field == expected, f"spill [{source}][{target}] at the branch {field:#x}"

    async def stale():
        value = await bench.read(branch_reg(branch, H.SDF_BR_CFR_STALE))
        assert value == L.BRANCH_CFG.get(bench.cfg(branch), "cfr_spill_stale"), "stale marks differ at the branch"
        return value

    dut._log.info("operator writes with both detectors off leave no mark")
    await bench.write(carrier_reg(0, branch, 1, H.SDF_CAR_FREQ), 0x1234)
    await bench.write(carrier_reg(0, branch, 2, H.SDF_CAR_PULSE(5)), 0x100)
    assert await stale() == 0

    dut._log.info("with stage 1's detector on, frequency, pulse energy and pulse writes mark their carrier")
    await bench.write(branch_reg(branch, H.SDF_BR_CFR_THRESHOLD(1)), 0x2000)
    await bench.write(carrier_reg(0, branch, 1, H.SDF_CAR_GAIN), 0x3000)
    await bench.write(carrier_reg(0, branch, 1, H.SDF_CAR_CTRL), 1)
    assert await stale() == 0, "a gain or enable write marked the carrier"
    await bench.write(carrier_reg(0, branch, 1, H.SDF_CAR_FREQ), 0x5678)
    assert await stale() == 0b0010
    await bench.write(carrier_reg(0, branch, 3, H.SDF_CAR_PULSE(31)), 0x200)
    assert await stale() == 0b1010
    await bench.write(carrier_reg(0, branch, 0, H.SDF_CAR_PULSE_ENERGY), 0x4000)
    assert await stale() == 0b1011
    assert await bench.read(branch_reg(0, H.SDF_BR_CFR_STALE)) == 0, "another branch was marked"

    dut._log.info("a written one clears its mark only")
    await bench.write(branch_reg(branch, H.SDF_BR_CFR_STALE), 0b0010)
    assert await stale() == 0b1001
    await bench.write(branch_reg(branch, H.SDF_BR_CFR_STALE), 0xFFFF_FFFF)
    assert await stale() == 0


def test_regfile():
    from common.sim import run
    run("sdf_ctrl_regs", "test_regfile", Path(__file__).parent,
        filelists=("rtl/common.f", "rtl/ctrl.f"), build_name="ctrl-regfile")
