"""Combiner phase sync against the model: in traffic, after clear and during clear or flush."""

import random
from pathlib import Path

import cocotb
import numpy as np

from bench import Stimulus, band_limited, freq_word, run, start_clock
from model.config import NUM_CARRIERS as CARRIERS

SYNC_DELAY = 12
PHASES = [0x1234_5678, 0x89AB_CDEF, 0x4000_0000, 0xC000_1234]


def config():
    return dict(
        enable=[1, 1, 1, 1],
        group=[0, 1, 0, 1],
        gain=[0x3000, 0x2800, 0x3800, 0x2000],
        freq=[freq_word(f) for f in (-150.0, -50.5, 60.25, 170.0)],
        meter_window=[3, 4, 5, 2],
    )


def samples():
    nprng = np.random.default_rng(21)
    return [band_limited(nprng, 512, 4000) for _ in range(CARRIERS)]


def sync(mask, phases=PHASES):
    return (mask, list(phases))


@cocotb.test()
async def sync_cases(dut):
    """Syncs during clear, in the first clock after it, in the flush after reset and in traffic."""
    await start_clock(dut)
    group_cfg = dict(window_log2=5, limit=[0, 0])
    syncs = {
        2: sync(0b0001),
        4: sync(0b0010),
        600: sync(0b0100),
        900: sync(0b1111, [PHASES[3], PHASES[2], PHASES[1], PHASES[0]]),
        1201: sync(0b0010),
        1202: sync(0b1001),
    }
    events = {"clear": (1200, 1201), "sync": syncs}
    stimulus = Stimulus(samples(), config(), group_cfg, events, gap_rate=0.02, seed=4)
    history = await run(dut, stimulus, 1800, label="sync")

    # Look at the phase words where the loads land
    for clock, mask, phases in ((612, 0b0100, PHASES), (912, 0b1111, PHASES[::-1])):
        for c in range(CARRIERS):
            if mask >> c & 1:
                seen = history[clock]["phase"][c][0]
                dut._log.info("clock %d: carrier %d phase word 0x%04x", clock, c, seen)
                assert seen == phases[c] >> 16, f"clock {clock}, carrier {c}: phase word 0x{seen:04x}"


@cocotb.test()
async def sync_leaves_others(dut):
    """A sync of one carrier in traffic leaves the other carriers bit-identical and keeps the latency."""
    await start_clock(dut)
    group_cfg = dict(window_log2=5, limit=[0, 0])
    plain = await run(dut, Stimulus(samples(), config(), group_cfg, {}, seed=6), 1200, label="plain")
    events = {"sync": {600: sync(0b0100)}}
    synced = await run(dut, Stimulus(samples(), config(), group_cfg, events, seed=6), 1200, label="synced")
    for c in (0, 1, 3):
        for key in ("phase", "energy", "enable"):
            differ = [t for t in range(1200) if plain[t][key][c] != synced[t][key][c]]
            assert not differ, f"carrier {c} {key} differs from clock {differ[0]}"
    differ = [t for t in range(1200) if plain[t]["phase"][2] != synced[t]["phase"][2]]
    dut._log.info("carrier 2 phase differs from clock %d, carriers 0, 1 and 3 identical",
                  differ[0] if differ else -1)
    assert differ and differ[0] == 600 + SYNC_DELAY
    first = [t for t in range(1200) if any(v != (0, 0) for v in synced[t]["x"])]
    first_plain = [t for t in range(1200) if any(v != (0, 0) for v in plain[t]["x"])]
    assert first[0] == first_plain[0], "the sync moved the first output"


def test_combiner_sync():
    from common.sim import run as sim_run
    here = Path(__file__).parent
    sim_run("tb_combiner", "test_combiner_sync", here,
            filelists=("rtl/common.f", "rtl/combiner.f"),
            extra_sources=(here.parents[2] / "rtl/top/sdf_cadence.sv", here / "tb_combiner.sv"),
            build_name="comb-combiner")
