"""Register file in a one-branch build: the map shrinks to branch 0."""

from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from ctrl_bench import H, Bench, branch_reg, carrier_reg


@cocotb.test()
async def one_branch_map(dut):
    """BUILD0 reads one branch, and branches 1 to 3 are unmapped in every window."""
    bench = Bench(dut, branches=1)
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
