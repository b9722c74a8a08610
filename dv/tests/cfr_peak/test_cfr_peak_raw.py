"""Group split of the CFR peak detector against the raw composite"""

import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import cfr_peak as model
from test_cfr_peak import QUIET_TAIL, compare, lead_in, pack_pair, start, unpack_peak

SPACING = 32
THRESHOLD = 1000
PULSE_LEN = 2


async def run_raw(dut, x, x0, raw, raw0):
    """Drive the four sample streams from the clock of reset release and return the records seen."""
    clocks = len(x) // 2 + QUIET_TAIL
    zero = [(0, 0), (0, 0)]
    seen = {}
    for clock in range(clocks):
        if clock > 0:
            await FallingEdge(dut.clk)
        word = int(dut.peak.value)
        valid, slot, owner, alpha0, alpha1 = unpack_peak(word)
        if valid:
            seen[clock] = (slot, owner, alpha0, alpha1)
        else:
            assert word == 0, f"clock {clock}: empty record with fields {word:#x}"
        span = slice(2 * clock, 2 * clock + 2)
        dut.x.value = pack_pair(x[span] or zero)
        dut.x0.value = pack_pair(x0[span] or zero)
        dut.raw_x.value = pack_pair(raw[span] or zero)
        dut.raw_x0.value = pack_pair(raw0[span] or zero)
        dut.threshold.value = THRESHOLD
        dut.pulse_len.value = PULSE_LEN
        dut.clear.value = 0
        dut.rst_n.value = 1
    return seen


def complex_array(samples):
    return np.array([complex(i, q) for i, q in samples], dtype=np.complex128)


def directed_cases():
    """(peak, group 0 part, K, K0) with the peak on a sample, one per corner of the split."""
    cases = []
    for K, K0 in (((300, 0), (0, 0)), ((-300, 120), (0, 0)), ((200, -150), (90, -60)),
                  ((-40, 30), (250, -300)), ((40, -30), (-250, 300)), ((0, 0), (-500, 0))):
        cases.append(((1600, 900), (800, 450), K, K0))

    # Group 0 share of zero and of one
    cases.append(((1500, -700), (-900, 300), (120, 40), (30, -10)))
    cases.append(((1500, -700), (1500, -700), (120, 40), (30, -10)))
    cases.append(((1500, -700), (2400, -1100), (-120, -40), (0, 0)))

    # Group 0 part clipped at the excess and at zero
    cases.append(((-1300, 900), (-1300, 900), (-2000, 1500), (0, 0)))
    cases.append(((1300, 900), (650, 450), (0, 0), (1500, 1200)))
    cases.append(((-1300, -900), (-650, -450), (0, 0), (-1500, -1200)))

    # Raw halves exactly in group 0, so an odd excess plus K rounds half up
    for index, K in enumerate(((0, 0), (2, 0), (-4, 6), (10, -8), (0, 0), (-2, -2))):
        peak = (2000 + 2 * index, -600 + 4 * index)
        raw = (peak[0] + K[0], peak[1] + K[1])
        part0 = (peak[0] // 2, peak[1] // 2)
        cases.append((peak, part0, K, (raw[0] // 2 - part0[0], raw[1] // 2 - part0[1])))

    # Excess of one LSB with raw halves, where the owner turns on the rounding
    for peak in ((-1000, -46), (1000, 46), (-46, -1000), (46, 1000)):
        cases.append((peak, (peak[0] // 2, peak[1] // 2), (0, 0), (0, 0)))
    return cases


def random_cases(rng, count):
    cases = []
    for _ in range(count):
        magnitude = THRESHOLD + rng.randint(1, 4000)
        angle = rng.uniform(0, 2 * np.pi)
        peak = (int(magnitude * np.cos(angle)), int(magnitude * np.sin(angle)))
        if peak[0] ** 2 + peak[1] ** 2 <= (THRESHOLD + 1) ** 2:
            continue
        share = rng.uniform(-0.4, 1.4)
        part0 = (int(peak[0] * share + rng.randint(-300, 300)), int(peak[1] * share + rng.randint(-300, 300)))
        K = (rng.randint(-3000, 3000), rng.randint(-3000, 3000))
        K0 = (rng.randint(-4000, 4000), rng.randint(-4000, 4000))
        cases.append((peak, part0, K, K0))
    return cases


def build_stream(cases):
    """Isolated impulses, one per case, with the raw composite differing only on the peak sample."""
    x = lead_in()
    samples = len(x) + SPACING * (len(cases) + 1)
    x += [(0, 0)] * (samples - len(x))
    x0 = list(x)
    raw = list(x)
    raw0 = list(x)
    positions = []
    for index, (peak, part0, K, K0) in enumerate(cases):
        n = len(lead_in()) + SPACING * (index + 1) + index % 2
        x[n] = peak
        x0[n] = part0
        raw[n] = (peak[0] + K[0], peak[1] + K[1])
        raw0[n] = (part0[0] + K0[0], part0[1] + K0[1])
        positions.append(n)
    return x, x0, raw, raw0, positions


def classify(record, x, x0, raw, raw0):
    """Corners of the split that a record reaches, recomputed from the rules."""
    n = record.sample()
    excess = record.alpha[0] + record.alpha[1]
    alpha = (int(excess.real), int(excess.imag))
    r, r0 = raw[n], raw0[n]
    total = r[0] ** 2 + r[1] ** 2
    inphase = r0[0] * r[0] + r0[1] * r[1]
    share = 0 if inphase <= 0 else (1 << 18) if inphase >= total else (inphase << 18) // total
    K = (r[0] - x[n][0], r[1] - x[n][1])
    K0 = (r0[0] - x0[n][0], r0[1] - x0[n][1])
    corners = set()
    if share == 0:
        corners.add("share zero")
    if share == 1 << 18:
        corners.add("share one")
    for part, k, k0 in zip(alpha, K, K0):
        product = (part + k) * share
        value = ((product + (1 << 17)) >> 18) - k0
        if part > 0 and value > part or part < 0 and value < part:
            corners.add("clip at the excess")
        if part > 0 and value < 0 or part < 0 and value > 0:
            corners.add("clip at zero")
        if product % (1 << 18) == 1 << 17:
            corners.add("rounding tie")
        if k > 0:
            corners.add("K positive")
        if k < 0:
            corners.add("K negative")
        if k0 > 0:
            corners.add("K0 positive")
        if k0 < 0:
            corners.add("K0 negative")
        if abs(k0) > abs(k):
            corners.add("K0 larger than K")
    if abs(sum(alpha)) == 1 and share == 1 << 17:
        corners.add(f"one LSB excess, owner {record.owner}")
    return corners


@cocotb.test()
async def raw_split(dut):
    """Isolated peaks whose raw composite and group 0 part differ from the detector input."""
    rng = random.Random(23)
    cases = directed_cases() + random_cases(rng, 300)
    x, x0, raw, raw0, positions = build_stream(cases)
    records = model.detect(complex_array(x), complex_array(x0), THRESHOLD, PULSE_LEN, complex_array(raw),
                           complex_array(raw0))
    found = sorted(record.sample() for record in records)
    assert found == positions, "the stream does not give one record per case"

    # List the corners that the expected records reach
    corners = {}
    for record in records:
        for corner in classify(record, x, x0, raw, raw0):
            corners[corner] = corners.get(corner, 0) + 1
    dut._log.info("%d cases, corners reached: %s", len(cases),
                  ", ".join(f"{name} {count}" for name, count in sorted(corners.items())))
    wanted = ("share zero", "share one", "clip at the excess", "clip at zero", "rounding tie", "K positive",
              "K negative", "K0 positive", "K0 negative", "K0 larger than K", "one LSB excess, owner 0",
              "one LSB excess, owner 1")
    assert all(corner in corners for corner in wanted), f"corners not reached: {set(wanted) - set(corners)}"

    expected = {}
    for record in records:
        alpha0, alpha1 = ((int(alpha.real), int(alpha.imag)) for alpha in record.alpha)
        expected[record.clock] = (record.slot, record.owner, alpha0, alpha1)
    await start(dut)
    seen = await run_raw(dut, x, x0, raw, raw0)
    compare(dut, "raw split", seen, expected)


def test_cfr_peak_raw():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_cfr_peak_raw_tb", "test_cfr_peak_raw", here,
        filelists=("rtl/common.f", "rtl/cfr_peak.f"),
        extra_sources=(here / "sdf_cfr_peak_raw_tb.sv",),
        build_name="peak-cfr_peak_raw")
