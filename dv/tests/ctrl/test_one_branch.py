"""Register file with its job sequencer in a one-branch build: the map shrinks to branch 0."""

from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

import layout as L
from ctrl_bench import H, Bench, branch_reg, carrier_reg


def engine_reg(branch, offset):
    return H.SDF_ENG_BRANCH_BASE(branch) + offset


@cocotb.test()
async def one_branch_map(dut):
    """BUILD0 reads one branch, and branches 1 to 3 are unmapped in every window."""
    bench = Bench(dut, branches=1, sequencer=True)
    for name in ("eng_evt", "align_result", "accum_result", "normalized_error"):
        getattr(dut, name).value = 0
    await bench.start()
    build0 = await bench.read(H.SDF_GLOBAL_BASE + H.SDF_BUILD0)
    dut._log.info(f"BUILD0 {build0:#010x}")
    assert (build0 & H.SDF_BUILD0_BRANCHES_MASK) >> H.SDF_BUILD0_BRANCHES_SHIFT == 1

    dut._log.info("branch 0 works")
    await bench.write(branch_reg(0, H.SDF_BR_PROT_RAMP), 0x1234)
    assert await bench.read(branch_reg(0, H.SDF_BR_PROT_RAMP)) == 0x1234
    await bench.write(carrier_reg(0, 0, 3, H.SDF_CAR_GAIN), 0x2000)
    assert await bench.read(carrier_reg(0, 0, 3, H.SDF_CAR_GAIN)) == 0x2000
    await bench.write(carrier_reg(0, 0, 3, H.SDF_CAR_PULSE(9)), 0x77)
    assert bench.pulse.log[-1] == (0, 1, (3 << 5) | 9, 0x77)
    await bench.write(H.SDF_LUT_BASE(0) + H.SDF_LUT_OFFSET(1, 2, 1), 0x55)
    assert bench.lut.log[-1] == (0, 1, (1 << 7) | (2 << 1) | 1, 0x55)

    dut._log.info("branches 1 to 3 answer PSLVERR")
    for branch in (1, 2, 3):
        for addr in (branch_reg(branch, H.SDF_BR_CTRL), branch_reg(branch, H.SDF_BR_EVT_FLAG),
                     carrier_reg(0, branch, 0, H.SDF_CAR_GAIN),
                     carrier_reg(1, branch, 0, H.SDF_CAR_GAIN),
                     carrier_reg(0, branch, 1, H.SDF_CAR_PULSE(0)),
                     H.SDF_LUT_BASE(branch), H.SDF_LUT_BASE(branch) + H.SDF_LUT_ACTIVE):
            for write in (False, True):
                result = await bench.apb.transfer(addr, write, 0xFFFF_FFFF)
                assert result.error, f"{addr:#07x} write={write}"
    assert len(bench.pulse.log) == 1 and len(bench.lut.log) == 1

    dut._log.info("engine blocks and coefficient windows of branches 1 to 3 answer PSLVERR")
    for branch in (1, 2, 3):
        for addr in (engine_reg(branch, H.SDF_ENG_BR_CMD), engine_reg(branch, H.SDF_ENG_BR_STATUS),
                     engine_reg(branch, H.SDF_ENG_BR_CTRL), H.SDF_COEF_BASE(branch),
                     H.SDF_COEF_BASE(branch) + H.SDF_COEF_PREVIOUS + H.SDF_COEF_OFFSET(23, 1)):
            for write in (False, True):
                result = await bench.apb.transfer(addr, write, 0xFFFF_FFFF)
                assert result.error, f"{addr:#07x} write={write}"
    assert not bench.coef.log

    dut._log.info("engine registers of branch 0 reach the scheduler settings")
    await bench.write(engine_reg(0, H.SDF_ENG_BR_CTRL), 0x3 << H.SDF_ENG_BR_CTRL_WEIGHT_SHIFT)
    sched = int(dut.sched_cfg.value)
    assert [L.SCHED_CFG.get(sched, f"weight[{b}]") for b in range(4)] == [3, 0, 0, 0]
    assert [L.SCHED_CFG.get(sched, f"enable[{b}]") for b in range(4)] == [0, 0, 0, 0]
    assert await bench.read(H.SDF_ENG_BASE + H.SDF_ENG_SLOT_STATUS) == 0
    await bench.write(H.SDF_COEF_BASE(0) + H.SDF_COEF_OFFSET(5, 1), 0x3F80_0000)
    assert bench.coef.log[-1] == (0, 1, (5 << 1) | 1, 0x3F80_0000)

    dut._log.info("BUILD without valid coefficients is refused")
    result = await bench.apb.write(engine_reg(0, H.SDF_ENG_BR_CMD), H.SDF_ENG_BR_CMD_BUILD_MASK)
    assert result.error
    status = await bench.read(engine_reg(0, H.SDF_ENG_BR_STATUS))
    assert status & H.SDF_ENG_BR_STATUS_BUILD_BUSY_MASK == 0, f"ENG_BR_STATUS {status:#x}"

    dut._log.info("interrupt of branch 0")
    await bench.write(branch_reg(0, H.SDF_BR_EVT_ENABLE), H.SDF_EVT_DPD_SAT_MASK)
    await bench.strobe(0, ["dpd_saturation"])
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1
    assert await bench.read(H.SDF_GLOBAL_BASE + H.SDF_IRQ_STATUS) == 1
    assert await bench.read(branch_reg(0, H.SDF_BR_CNT_DPD_SAT)) == 1


def test_one_branch():
    from common.sim import run
    run("sdf_ctrl_one_branch_tb", "test_one_branch", Path(__file__).parent,
        filelists=("rtl/common.f", "rtl/ctrl.f"),
        extra_sources=(Path(__file__).parent / "sdf_ctrl_one_branch_tb.sv",),
        build_name="ctrl-one-branch")
