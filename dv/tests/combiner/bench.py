"""Clock-by-clock driver and checker of the combiner harness."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from model.combiner import CombinerModel
from model.config import NUM_CARRIERS as CARRIERS
from model.fixed import to_signed

CLOCK_PS = 2712


def freq_word(megahertz):
    return int(round(megahertz / 737.28 * (1 << 32))) & 0xFFFFFFFF


def pack_iq(i_part, q_part):
    return ((q_part & 0xFFFF) << 16) | (i_part & 0xFFFF)


def unpack(value, width, count):
    mask = (1 << width) - 1
    return [(value >> (width * index)) & mask for index in range(count)]


def band_limited(rng, count, rms):
    """Complex noise limited to about +-45 MHz at 122.88 Msps."""
    spectrum = rng.standard_normal(count) + 1j * rng.standard_normal(count)
    bins = np.fft.fftfreq(count) * 122.88
    spectrum[np.abs(bins) > 45] = 0
    signal = np.fft.ifft(spectrum)
    signal *= rms / np.sqrt(np.mean(np.abs(signal) ** 2))
    return [(int(np.clip(round(v.real), -32768, 32767)), int(np.clip(round(v.imag), -32768, 32767)))
            for v in signal]


class Stimulus:
    """Per-carrier sample queues and a schedule of configuration changes by clock."""

    def __init__(self, samples, cfg, group_cfg, events=None, gap_rate=0.0, seed=1):
        self.samples = samples
        self.cfg = cfg
        self.group_cfg = group_cfg
        self.events = events or {}
        self.gap_rate = gap_rate
        self.random = random.Random(seed)


def read_outputs(dut):
    x = unpack(int(dut.x.value), 32, 2)
    x0 = unpack(int(dut.x0.value), 32, 2)
    phase = unpack(int(dut.phase.value), 16, 2 * CARRIERS)
    return dict(
        x=[(to_signed(v, 16), to_signed(v >> 16, 16)) for v in x],
        x0=[(to_signed(v, 16), to_signed(v >> 16, 16)) for v in x0],
        phase=[phase[2 * c:2 * c + 2] for c in range(CARRIERS)],
        energy=unpack(int(dut.energy.value), 32, CARRIERS),
        enable=unpack(int(dut.enable.value), 1, CARRIERS),
        group=unpack(int(dut.group.value), 1, CARRIERS),
        underflow=unpack(int(dut.underflow.value), 1, CARRIERS),
        sum_saturation=int(dut.sum_saturation.value),
        group_trip=unpack(int(dut.group_trip.value), 1, 2),
        group_tripped=unpack(int(dut.group_tripped.value), 1, 2),
        carrier_power=unpack(int(dut.carrier_power.value), 32, CARRIERS),
        group_power=unpack(int(dut.group_power.value), 32, 2),
    )


def expected_outputs(model, tready):
    out = dict(model.out)
    out.update(underflow=model.underflow, sum_saturation=model.sum_saturation,
               group_trip=model.group_trip, group_tripped=model.group_tripped,
               carrier_power=model.carrier_power, group_power=model.group_power,
               tready=tready)
    return out


def drive_cfg(dut, cfg, group_cfg):
    dut.cfg_enable.value = sum(cfg["enable"][c] << c for c in range(CARRIERS))
    dut.cfg_group.value = sum(cfg["group"][c] << c for c in range(CARRIERS))
    dut.cfg_gain.value = sum(cfg["gain"][c] << (16 * c) for c in range(CARRIERS))
    dut.cfg_freq.value = sum(cfg["freq"][c] << (32 * c) for c in range(CARRIERS))
    dut.cfg_meter_window.value = sum(cfg["meter_window"][c] << (4 * c) for c in range(CARRIERS))
    dut.group_window_log2.value = group_cfg["window_log2"]
    dut.group_limit.value = group_cfg["limit"][0] | (group_cfg["limit"][1] << 32)


async def run(dut, stimulus, clocks, label="run", clear_clocks=4):
    """Reset, run for a number of clocks, check every output against the model.

    Returns the list of DUT outputs per clock, counted from the first clock after reset.
    """
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.clear.value = 1
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tdata.value = 0
    dut.group_trip_clear.value = 0
    dut.nco_sync.value = 0
    dut.nco_phase.value = 0
    cfg = {key: list(value) for key, value in stimulus.cfg.items()}
    group_cfg = {key: (list(value) if isinstance(value, list) else value)
                 for key, value in stimulus.group_cfg.items()}
    drive_cfg(dut, cfg, group_cfg)
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    model = CombinerModel()
    position = [0] * CARRIERS
    gap = [False] * CARRIERS
    last_cadence = None
    history = []
    mismatches = 0
    expected = None
    for t in range(clocks):
        if t > 0:
            await FallingEdge(dut.clk)
        seen = read_outputs(dut)
        cadence = int(dut.cadence.value)
        if last_cadence is not None:
            assert cadence == (last_cadence + 1) % 3, "cadence does not count modulo 3"
        last_cadence = cadence

        # Apply scheduled changes and draw this clock's inputs
        for change in stimulus.events.get(t, []):
            change(cfg, group_cfg)
        clear = int(t < clear_clocks or t in stimulus.events.get("clear", ()))
        trip_clear = stimulus.events.get("trip_clear", {}).get(t, [0, 0])
        sync_mask, sync_phase = stimulus.events.get("sync", {}).get(t, (0, [0] * CARRIERS))
        nco_sync = [(sync_mask >> c) & 1 for c in range(CARRIERS)]
        if cadence == 1:
            for c in range(CARRIERS):
                gap[c] = cfg["enable"][c] and stimulus.random.random() < stimulus.gap_rate
        tready = model.tready(cadence, cfg, clear)
        tvalid = [0 if gap[c] else 1 for c in range(CARRIERS)]
        tdata = [pack_iq(*stimulus.samples[c][position[c] % len(stimulus.samples[c])])
                 for c in range(CARRIERS)]
        dut.clear.value = clear
        dut.group_trip_clear.value = trip_clear[0] | (trip_clear[1] << 1)
        dut.nco_sync.value = sync_mask
        dut.nco_phase.value = sum(sync_phase[c] << (32 * c) for c in range(CARRIERS))
        dut.s_axis_tvalid.value = sum(tvalid[c] << c for c in range(CARRIERS))
        dut.s_axis_tdata.value = sum(tdata[c] << (32 * c) for c in range(CARRIERS))
        drive_cfg(dut, cfg, group_cfg)
        await ReadOnly()
        seen["tready"] = unpack(int(dut.s_axis_tready.value), 1, CARRIERS)

        # Compare what the DUT shows in this clock
        if expected is not None:
            expected["tready"] = tready
            for key, value in expected.items():
                if seen[key] != value:
                    mismatches += 1
                    if mismatches <= 8:
                        dut._log.error("%s clock %d %s: seen %s expected %s",
                                       label, t, key, seen[key], value)
        history.append(seen)

        model.step(dict(clear=clear, cadence=cadence, tvalid=tvalid, tdata=tdata, cfg=cfg,
                        group_cfg=group_cfg, group_trip_clear=trip_clear, nco_sync=nco_sync,
                        nco_phase=sync_phase))
        for c in range(CARRIERS):
            if tready[c] and tvalid[c]:
                position[c] += 1
        expected = expected_outputs(model, None)
        if t % 500 == 0:
            dut._log.info("%s: clock %d of %d, %d mismatches", label, t, clocks, mismatches)
    active = sum(1 for seen in history if any(v != (0, 0) for v in seen["x"]))
    dut._log.info("%s: %d clocks checked, %d with a nonzero composite, %d mismatches",
                  label, clocks, active, mismatches)
    assert mismatches == 0, f"{label}: {mismatches} mismatches against the model"
    return history


async def start_clock(dut):
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
