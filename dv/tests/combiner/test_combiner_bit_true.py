"""Combiner bit-true against the model: random carriers, retune, disable, underflow and clear."""

import random
from pathlib import Path

import cocotb
import numpy as np

from bench import Stimulus, band_limited, freq_word, run, start_clock
from model.config import NUM_CARRIERS as CARRIERS


def base_config(rng):
    return dict(
        enable=[1, 1, 1, 1],
        group=[0, 1, 0, 1],
        gain=[rng.randrange(0x2000, 0x6000) for _ in range(CARRIERS)],
        freq=[freq_word(f) for f in (-150.0, -50.5, 60.25, 170.0)],
        meter_window=[3, 4, 5, 2],
    )


@cocotb.test()
async def random_carriers(dut):
    """Random carriers, gains and frequencies with underflow gaps and a clear."""
    await start_clock(dut)
    rng = random.Random(11)
    nprng = np.random.default_rng(11)
    samples = [band_limited(nprng, 512, 5000) for _ in range(CARRIERS)]
    cfg = base_config(rng)
    cfg["freq"] = [rng.randrange(1 << 32) for _ in range(CARRIERS)]
    group_cfg = dict(window_log2=5, limit=[0, 0])

    def retune(cfg, group_cfg):
        cfg["freq"][1] = rng.randrange(1 << 32)

    def regain(cfg, group_cfg):
        cfg["gain"][2] = 0xFFFF

    def regroup(cfg, group_cfg):
        cfg["group"][3] = 0

    events = {400: [retune], 700: [regain], 800: [regroup], "clear": (1000, 1001)}
    stimulus = Stimulus(samples, cfg, group_cfg, events, gap_rate=0.05, seed=3)
    history = await run(dut, stimulus, 1500, label="random")
    underflows = sum(sum(h["underflow"]) for h in history)
    saturations = sum(h["sum_saturation"] for h in history)
    dut._log.info("underflow pulses %d, saturated clocks %d", underflows, saturations)
    assert underflows > 0, "no underflow was exercised"


@cocotb.test()
async def retune_and_disable(dut):
    """A retune and a disable in mid-stream leave the other carriers unchanged."""
    await start_clock(dut)
    rng = random.Random(5)
    nprng = np.random.default_rng(5)
    samples = [band_limited(nprng, 512, 3000) for _ in range(CARRIERS)]
    cfg = base_config(rng)
    group_cfg = dict(window_log2=6, limit=[0, 0])

    def disable(cfg, group_cfg):
        cfg["enable"][2] = 0

    def retune(cfg, group_cfg):
        cfg["freq"][0] = freq_word(-120.125)

    plain = await run(dut, Stimulus(samples, cfg, group_cfg, {}, seed=9), 900, label="plain")
    changed = await run(dut, Stimulus(samples, cfg, group_cfg, {400: [disable], 500: [retune]},
                                      seed=9), 900, label="changed")

    # Carrier 0 keeps a continuous phase across the retune
    steps = []
    for t in range(480, 560):
        steps.append((changed[t + 1]["phase"][0][0] - changed[t]["phase"][0][0]) & 0xFFFF)
    old_step = (2 * freq_word(-150.0) >> 16) & 0xFFFF
    new_step = (2 * freq_word(-120.125) >> 16) & 0xFFFF
    assert all(abs(((s - old_step + 0x8000) & 0xFFFF) - 0x8000) <= 1
               or abs(((s - new_step + 0x8000) & 0xFFFF) - 0x8000) <= 1 for s in steps), \
        "phase step jumps at the retune"

    # Carriers 1 and 3 are bit-identical in both runs
    for t in range(len(plain)):
        for c in (1, 3):
            assert plain[t]["energy"][c] == changed[t]["energy"][c], f"energy {c} clock {t}"
            assert plain[t]["phase"][c] == changed[t]["phase"][c], f"phase {c} clock {t}"
    gone = [t for t in range(len(changed)) if changed[t]["enable"][2] == 0 and t > 100]
    dut._log.info("carrier 2 off from clock %d; carriers 1 and 3 identical", gone[0])
    assert all(changed[t]["energy"][2] == 0 for t in gone)


def test_combiner_bit_true():
    from common.sim import run as sim_run
    here = Path(__file__).parent
    sim_run("tb_combiner", "test_combiner_bit_true", here,
            filelists=("rtl/common.f", "rtl/combiner.f"),
            extra_sources=(here.parents[2] / "rtl/top/sdf_cadence.sv", here / "tb_combiner.sv"),
            build_name="comb-combiner")
