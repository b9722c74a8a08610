"""Interpolation passband ripple and image rejection, and the SFDR of the NCO and mixer."""

from pathlib import Path

import cocotb
import numpy as np
from scipy.signal import windows

from bench import Stimulus, freq_word, run, start_clock
from model.config import NUM_CARRIERS as CARRIERS

INPUT_RATE = 122.88
BLOCK = 1024
SETTLE_CLOCKS = 300

# Limits stated in the combiner specification
RIPPLE_DB = 0.02
IMAGE_REJECTION_DB = 76.0
SFDR_DB = 90.0


def composite(history, start, clocks):
    """Complex composite samples of out.x over a span of clocks."""
    samples = []
    for seen in history[start:start + clocks]:
        for i_part, q_part in seen["x"]:
            samples.append(i_part + 1j * q_part)
    return np.array(samples)


def idle_config(freq0=0):
    return dict(enable=[1, 0, 0, 0], group=[0, 0, 0, 0], gain=[0x4000] * CARRIERS,
                freq=[freq0, 0, 0, 0], meter_window=[4] * CARRIERS)


@cocotb.test()
async def passband_and_images(dut):
    """Multitone through carrier 0: tone gains give the ripple, image bins the rejection."""
    await start_clock(dut)
    bins = [-407, -350, -281, -203, -130, -61, -9, 17, 88, 157, 236, 302, 371, 407]
    rng = np.random.default_rng(21)
    phases = rng.uniform(0, 2 * np.pi, len(bins))
    n = np.arange(BLOCK)
    tone_sum = sum(1800 * np.exp(1j * (2 * np.pi * b * n / BLOCK + p)) for b, p in zip(bins, phases))
    block = [(int(round(v.real)), int(round(v.imag))) for v in tone_sum]
    silent = [(0, 0)] * 8
    samples = [block, silent, silent, silent]
    history = await run(dut, Stimulus(samples, idle_config(), dict(window_log2=6, limit=[0, 0])),
                        SETTLE_CLOCKS + 3 * BLOCK + 3, label="multitone")

    # Find a capture that starts on the first output pair of a period
    start = next(t for t in range(SETTLE_CLOCKS, SETTLE_CLOCKS + 3)
                 if history[t - 19 + 0]["tready"][0])
    output = composite(history, start, 3 * BLOCK)
    spectrum = np.fft.fft(output) / len(output)
    reference = np.fft.fft([complex(*v) for v in block]) / BLOCK
    total = 6 * BLOCK
    gains = []
    rejection = []
    for b in bins:
        tone = spectrum[b % total]
        gains.append(abs(tone) / abs(reference[b % BLOCK]))
        for k in range(1, 6):
            image = spectrum[(b + k * BLOCK) % total]
            rejection.append(20 * np.log10(abs(tone) / max(abs(image), 1e-12)))
    ripple = 20 * np.log10(max(gains) / min(gains))
    worst = min(rejection)
    dut._log.info("passband ripple %.4f dB peak to peak over +-49 MHz, gain %.4f dB",
                  ripple, 20 * np.log10(np.mean(gains)))
    dut._log.info("image rejection %.1f dB worst over %d images", worst, len(rejection))
    assert ripple <= RIPPLE_DB, f"ripple {ripple:.4f} dB above {RIPPLE_DB} dB"
    assert worst >= IMAGE_REJECTION_DB, f"image rejection {worst:.1f} dB below {IMAGE_REJECTION_DB}"


@cocotb.test()
async def nco_sfdr(dut):
    """Constant input mixed to an off-bin tone; spurs outside the filter images."""
    await start_clock(dut)
    clocks = 4096
    worst = 1e9
    for megahertz in (100.123, -231.77):
        samples = [[(16000, 0)], [(0, 0)], [(0, 0)], [(0, 0)]]
        history = await run(dut, Stimulus(samples, idle_config(freq_word(megahertz)),
                                          dict(window_log2=6, limit=[0, 0])),
                            SETTLE_CLOCKS + clocks, label=f"tone {megahertz}")
        output = composite(history, SETTLE_CLOCKS, clocks)
        total = len(output)
        power = np.abs(np.fft.fft(output * windows.nuttall(total))) ** 2
        peak = int(np.argmax(power))
        spurs = power.copy()
        excluded = []
        for k in range(0, 6):
            centre = peak + k * total * INPUT_RATE / 737.28
            excluded.append(int(round(centre)))
        image_levels = []
        for index, centre in enumerate(excluded):
            span = np.arange(centre - 12, centre + 13) % total
            if index:
                image_levels.append(10 * np.log10(power[peak] / spurs[span].max()))
            spurs[span] = 0
        sfdr = 10 * np.log10(power[peak] / spurs.max())
        worst = min(worst, sfdr)
        dut._log.info("tone %.3f MHz: SFDR %.1f dBc, filter images %.1f dBc and below",
                      megahertz, sfdr, min(image_levels))
    assert worst >= SFDR_DB, f"SFDR {worst:.1f} dBc below {SFDR_DB} dBc"


def test_combiner_spectrum():
    from common.sim import run as sim_run
    here = Path(__file__).parent
    sim_run("tb_combiner", "test_combiner_spectrum", here,
            filelists=("rtl/common.f", "rtl/combiner.f"),
            extra_sources=(here.parents[2] / "rtl/top/sdf_cadence.sv", here / "tb_combiner.sv"),
            build_name="comb-combiner")
