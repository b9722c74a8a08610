# NR frame runs at the top level

import os
import time
from pathlib import Path

import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotb.utils import get_sim_time

from nr.measure import evm, papr
from nr.program import (CfrSettings, Port, expected_rms, program_carriers, program_cfr, program_spill,
                        value)
from nr.waveform import INTERPOLATION, OUTPUT_RATE, nco_word
from tb.apb import ApbMaster
from tb.bench import CLOCK_PS, Bench, start_clock_and_reset
from common.sim import CheckFailed

PAPR_TARGET_DB = 7.5
EVM_MARGIN = 0.3
DRAIN_CLOCKS = 1500
ALIGN_CLOCKS = 1024

# Best settings found for the mixed plan at the default 2.5% budgets, from the bit-true sweep of
# the CFR study. Lower thresholds spend the budget on small excursions, and the gate then cuts the
# largest peaks.
TUNED = dict(threshold_db=(8.2, 8.2), leak_shift=14, share=(0.8, 1.0), pulse_len=8)


def settings_from_environment():
    """Tuned settings, overridden by SDF_NR_THRESHOLDS, _LEAK, _SHARE, _PULSE_LEN and _BUDGET."""
    environ = os.environ
    thresholds = environ.get("SDF_NR_THRESHOLDS")
    return CfrSettings(
        threshold_db=tuple(float(level) for level in thresholds.split(",")) if thresholds
        else TUNED["threshold_db"],
        leak_shift=int(environ.get("SDF_NR_LEAK", TUNED["leak_shift"])),
        share=(float(environ.get("SDF_NR_SHARE", TUNED["share"][0])), 1.0),
        pulse_len=int(environ.get("SDF_NR_PULSE_LEN", TUNED["pulse_len"])),
        budgets=[float(environ.get("SDF_NR_BUDGET", 0.025))] * 4)


async def bring_up(dut, branches):
    """Reset, check the ID register and return the register access and the bench."""
    await start_clock_and_reset(dut)
    await ClockCycles(dut.clk, 4)
    port = Port(ApbMaster(dut))
    identifier = await port.read(value("SDF_ID"))
    assert identifier == value("SDF_ID_RESET"), f"ID reads 0x{identifier:08x}"
    bench = Bench(dut, branches)
    bench.start()
    return port, bench


def snap_offsets(carriers):
    """Move every carrier onto the frequency grid whose phase repeats after ALIGN_CLOCKS clocks."""
    step = 2 ** 32 // (2 * ALIGN_CLOCKS)
    for carrier in carriers:
        word = nco_word(carrier.offset_mhz * 1e6)
        signed = word - 2 ** 32 if word >= 2 ** 31 else word
        carrier.offset_mhz = round(signed / step) * step / 2 ** 32 * OUTPUT_RATE / 1e6


async def program_branches(dut, port, branches, carriers, settings=None):
    """Program every branch alike; with several branches the NCO phases are kept equal.

    An NCO phase runs from reset, so a frequency written a clocks later on another branch
    leaves a phase offset of 2 * a * freq. The frequencies are written exactly ALIGN_CLOCKS
    clocks apart from branch to branch, on a grid where that offset is a whole turn.
    """
    aligned = branches > 1
    for branch in range(branches):
        await program_carriers(port, branch, carriers, log=dut._log if branch == 0 else None,
                               budgets=settings.budgets if settings else None, tune=not aligned)
        if settings is not None:
            await program_spill(port, branch, carriers, log=dut._log if branch == 0 else None)
            await program_cfr(port, branch, settings, expected_rms(carriers),
                              log=dut._log if branch == 0 else None)
    if not aligned:
        return
    await FallingEdge(dut.clk)
    start = get_sim_time("ps")
    for branch in range(branches):
        target = start + (branch * ALIGN_CLOCKS + 1) * CLOCK_PS - CLOCK_PS // 4
        await Timer(target - get_sim_time("ps"), unit="ps")
        for index, carrier in enumerate(carriers):
            await port.write_carrier(carrier.group, branch, index, "SDF_CAR_FREQ",
                                     nco_word(carrier.offset_mhz * 1e6))
    dut._log.info("frequencies written %d clocks apart on %d branches", ALIGN_CLOCKS, branches)


async def play(dut, bench, branches, carriers):
    """Feed every carrier of every branch from the same cadence clock and wait for the output."""
    await FallingEdge(dut.clk)
    bench.clear_record()
    for branch in range(branches):
        for index, carrier in enumerate(carriers):
            bench.lane(branch, index).load(carrier.samples.real, carrier.samples.imag)
    total = len(carriers[0].samples)
    started = time.time()
    while bench.lane(0, 0).pending():
        await ClockCycles(dut.clk, 3000)
        done = total - bench.lane(0, 0).pending()
        rate = 3 * done / max(time.time() - started, 1e-3)
        dut._log.info("fed %d of %d carrier samples, %.0f clocks/s", done, total, rate)
    await ClockCycles(dut.clk, DRAIN_CLOCKS)
    elapsed = time.time() - started
    dut._log.info("frame of %d input samples done in %.1f s", total, elapsed)


def frame_output(bench, branch, carriers):
    """DAC samples of one branch over the frame, located by correlation with carrier 0."""
    _, samples = bench.dac(branch)
    frame = len(carriers[0].samples) * INTERPOLATION
    assert len(samples) > frame, f"only {len(samples)} DAC samples for a frame of {frame}"
    return samples


def measure(dut, samples, carriers, budgets=None, name=None):
    """PAPR over the frame and EVM of every carrier; returns (papr, [evm])."""
    if name and os.environ.get("SDF_NR_DUMP"):
        np.save(Path(os.environ["SDF_NR_DUMP"]) / f"{name}.npy", samples)
    frame = len(carriers[0].samples) * INTERPOLATION
    results = [evm(samples, carrier) for carrier in carriers]
    start = min(result.delay for result in results)
    region = samples[start:start + frame]
    figure = papr(region)
    dut._log.info("output RMS %.1f LSB, peak %.0f LSB, %s", np.sqrt(np.mean(np.abs(region) ** 2)),
                  np.max(np.abs(region)), figure)
    for index, (carrier, result) in enumerate(zip(carriers, results)):
        budget = "" if budgets is None else f", budget {100 * budgets[index]:.2f}%"
        dut._log.info("carrier %d (%d MHz %s, group %d): %s%s", index, carrier.bandwidth_mhz,
                      carrier.modulation, carrier.group, result, budget)
    return figure, results


def check_evm(figures):
    """Fail unless every carrier's EVM of a run's figures is within its budget plus EVM_MARGIN."""
    failures = []
    for index, (percent, budget) in enumerate(zip(figures["evm_percent"], figures["budgets"], strict=True)):
        limit = 100 * budget + EVM_MARGIN
        print(f"carrier {index}: EVM {percent:.3f}%, limit {limit:.2f}%", flush=True)
        if not percent <= limit:
            failures.append(f"carrier {index} EVM {percent:.3f}% above {limit:.2f}%")
    if failures:
        raise CheckFailed("; ".join(failures))


def check_papr(figures):
    """Fail unless the PAPR at 0.01% CCDF of a run's figures is at most PAPR_TARGET_DB."""
    print(f"PAPR {figures['papr_db']:.2f} dB, target {PAPR_TARGET_DB} dB", flush=True)
    if not figures["papr_db"] <= PAPR_TARGET_DB:
        raise CheckFailed(f"PAPR {figures['papr_db']:.2f} dB above {PAPR_TARGET_DB} dB")
