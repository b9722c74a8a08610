# Same output from every random initial state

import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

from corner_util import Adapter, reset, run_corner, short_carriers, TimedApb
from nr.program import CfrSettings, Port, expected_rms, program_carriers, program_cfr
from tb.bench import Bench

SEEDS = (1, 2, 3)
BUILD = "system-corner1"


@cocotb.test()
async def record_output(dut):
    """Run one frame with CFR on from reset and store the DAC output of this seed."""
    carriers = short_carriers(plan="mixed", samples=1500)
    await reset(dut, first=True)
    await ClockCycles(dut.clk, 4)
    apb = TimedApb(dut)
    port = Port(Adapter(apb))
    await program_carriers(port, 0, carriers)
    await program_cfr(port, 0, CfrSettings(), expected_rms(carriers))

    bench = Bench(dut, 1)
    await FallingEdge(dut.clk)
    for index, carrier in enumerate(carriers):
        bench.lane(0, index).load(carrier.samples.real, carrier.samples.imag)
    bench.start()
    await ClockCycles(dut.clk, 3 * 1500 + 1000)
    bench.stop()
    assert not bench.unresolved, f"unknown DAC outputs at clocks {bench.unresolved[:5]}"
    clocks, samples = bench.dac(0)
    assert len(samples) > 0, "no DAC output"
    path = Path(os.environ["SDF_RANDOM_INIT_OUT"])
    np.save(path, samples)
    dut._log.info("seed %s: %d DAC samples stored", os.environ["SDF_RANDOM_INIT_SEED"], len(samples))


def test_random_init():
    from common.sim import ROOT
    outputs = {}
    failures = []
    for seed in SEEDS:
        path = ROOT / "build" / "sim" / BUILD / f"random_init_{seed}.npy"
        path.parent.mkdir(parents=True, exist_ok=True)
        path.unlink(missing_ok=True)
        os.environ["SDF_RANDOM_INIT_OUT"] = str(path)
        os.environ["SDF_RANDOM_INIT_SEED"] = str(seed)
        try:
            run_corner("test_random_init", 1, BUILD, seed=seed)
            outputs[seed] = np.load(path)
        except (AssertionError, RuntimeError, SystemExit) as error:
            failures.append(f"seed {seed}: {error}")

    # Compare every seed that ran with the first one that did
    ran = sorted(outputs)
    for seed in ran[1:]:
        if not np.array_equal(outputs[seed], outputs[ran[0]]):
            failures.append(f"seed {seed}: output differs from seed {ran[0]}")
    assert not failures, "; ".join(failures)
