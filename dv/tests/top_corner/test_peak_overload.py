# More qualifying peaks than pulse generators in one window

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from corner_util import Adapter, branch_address, reset, run_corner, TimedApb, value
from nr.measure import evm
from nr.program import CfrSettings, Port, expected_rms, program_carriers, program_cfr
from nr.waveform import load_plan
from tb.bench import Bench

SYMBOLS = 1
EVM_MARGIN = 0.3
DENSE = CfrSettings(threshold_db=(3.0, 3.0), pulse_len=2, guarantee=((4, 4), (4, 4)))


async def dense_run(dut, carriers, first, silent_group=None):
    """Run a frame with thresholds low enough that peaks outnumber the generators."""
    await reset(dut, first)
    await ClockCycles(dut.clk, 4)
    apb = TimedApb(dut)
    port = Port(Adapter(apb))
    await program_carriers(port, 0, carriers, log=dut._log if first else None,
                           budgets=DENSE.budgets)
    live = [carrier for carrier in carriers if carrier.group != silent_group]
    await program_cfr(port, 0, DENSE, expected_rms(live), log=dut._log if first else None)
    await apb.write(branch_address(0, "SDF_BR_EVT_ENABLE"), value("SDF_EVT_PEAK_DROP_MASK"))

    bench = Bench(dut, 1)
    await FallingEdge(dut.clk)
    for index, carrier in enumerate(carriers):
        samples = carrier.samples * (0 if carrier.group == silent_group else 1)
        bench.lane(0, index).load(samples.real, samples.imag)
    bench.start()
    await apb.write(branch_address(0, "SDF_BR_EVT_FLAG"), 0xFFFFFFFF)
    while bench.lane(0, 0).pending():
        await ClockCycles(dut.clk, 3000)
        dut._log.info("%d carrier samples left", bench.lane(0, 0).pending())
    await ClockCycles(dut.clk, 1500)
    bench.stop()

    drops = [[await apb.read(branch_address(0, "SDF_BR_CNT_PEAK_DROP", stage, group))
              for group in range(2)] for stage in range(2)]
    refusals = [[await apb.read(branch_address(0, "SDF_BR_CNT_BUDGET_REFUSAL", stage, carrier))
                 for carrier in range(4)] for stage in range(2)]
    flags = await apb.read(branch_address(0, "SDF_BR_EVT_FLAG"))
    irq = int(dut.irq.value)
    _, samples = bench.dac(0)
    return drops, refusals, flags, irq, samples


@cocotb.test()
async def both_groups_overloaded(dut):
    """Both groups drop peaks, count them per group, and every carrier still meets its budget."""
    carriers = load_plan("mixed", symbols=SYMBOLS)
    drops, refusals, flags, irq, samples = await dense_run(dut, carriers, first=True)
    dut._log.info("peak drops [stage][group] %s, budget refusals %s, flags 0x%x", drops, refusals, flags)
    for stage in range(1):
        for group in range(2):
            assert drops[stage][group] > 0, f"no drop counted for group {group} in stage {stage}"
            bit = value("SDF_EVT_PEAK_DROP_BIT", stage, group)
            assert flags >> bit & 1, f"peak drop flag of stage {stage} group {group} not set"
    assert irq == 1, "peak drop did not raise the enabled interrupt"

    failures = []
    for index, carrier in enumerate(carriers):
        result = evm(samples, carrier)
        limit = 100 * DENSE.budgets[index] + EVM_MARGIN
        dut._log.info("carrier %d (%d MHz %s): %s, limit %.2f%%", index, carrier.bandwidth_mhz,
                      carrier.modulation, result, limit)
        if not result.percent <= limit:
            failures.append(f"carrier {index} EVM {result.percent:.3f}% above {limit:.2f}%")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def one_group_overloaded(dut):
    """With group 1 silent, only group 0 drops peaks."""
    carriers = load_plan("mixed", symbols=1)
    for carrier in carriers:
        carrier.samples = carrier.samples[:3000]
    drops, refusals, flags, irq, _ = await dense_run(dut, carriers, first=True, silent_group=1)
    dut._log.info("group 1 silent: peak drops [stage][group] %s, budget refusals %s", drops, refusals)
    assert drops[0][0] > 0, "group 0 dropped no peak"
    assert drops[0][1] == 0 and drops[1][1] == 0, f"silent group 1 counted drops {drops}"
    assert refusals[0][2] == 0 and refusals[0][3] == 0, "silent group 1 carriers charged"


def test_peak_overload():
    run_corner("test_peak_overload", 1, "system-corner1")
