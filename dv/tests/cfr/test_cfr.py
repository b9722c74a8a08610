"""CFR stage tests: allocator, generators, budget gate and both stages in series."""

from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, Timer

from model.cfr_cancel import STAGE_LATENCY, PeakRecord, StageBus, run_stage
from model.cfr_peak import PEAK_LATENCY
from model.config import NUM_CARRIERS, CarrierConfig, CfrStageConfig
from harness import Bench, stage_cfg_word, table_request, signed, stage_sources
from signals import CarrierPlan, carrier_settings, evm, find_peaks, make_inputs, pulse_half

HERE = Path(__file__).resolve().parent
LATENCY = STAGE_LATENCY
EVM_MARGIN = 0.003

PLANS = [
    CarrierPlan(offset_hz=-180e6, bandwidth_hz=40e6, rms=1500, group=0),
    CarrierPlan(offset_hz=-60e6, bandwidth_hz=20e6, rms=1500, group=0),
    CarrierPlan(offset_hz=50e6, bandwidth_hz=40e6, rms=1500, group=1),
    CarrierPlan(offset_hz=170e6, bandwidth_hz=20e6, rms=1500, group=1),
]


def band_tables(plans):
    return [pulse_half(plan.bandwidth_hz) for plan in plans]


def static_table(tables):
    return lambda clock: tables


def compare(log, name, model, rtl, first, last):
    """Every field of the model and RTL buses over clocks [first, last)."""
    fields = ("xi", "xq", "x0i", "x0q", "phase", "energy", "enable", "group", "ci", "cq", "charge", "spill")
    for field in fields:
        if getattr(model, field, None) is None or getattr(rtl, field, None) is None:
            raise AssertionError(f"{name}.{field} missing from the model or the capture")
        expected = np.asarray(getattr(model, field)[first:last], dtype=np.int64)
        seen = np.asarray(getattr(rtl, field)[first:last], dtype=np.int64)
        if not np.array_equal(expected, seen):
            mismatch = np.argwhere(expected != seen)[0]
            clock = first + int(mismatch[0])
            raise AssertionError(
                f"{name}.{field} differs first in clock {clock} at {tuple(mismatch[1:])}: "
                f"expected {expected[tuple(mismatch)]}, seen {seen[tuple(mismatch)]}")
    log.info("%s matches the model in clocks %d to %d", name, first, last - 1)


def compare_events(log, name, expected, seen, first, last):
    if not np.array_equal(expected[first:last], seen[first:last]):
        clocks = np.nonzero(np.any(expected[first:last] != seen[first:last], axis=1))[0]
        clock = first + int(clocks[0])
        raise AssertionError(f"{name} differs first in clock {clock}: expected {expected[clock]}, "
                             f"seen {seen[clock]}")
    log.info("%s matches the model (%d strobes)", name, int(np.sum(expected[first:last])))


def stage_settings(share=0x8000, leak_shift=10, guaranteed=(4, 4)):
    return CfrStageConfig(share=share, leak_shift=leak_shift, guarantee=guaranteed)


def cfg_words(settings, thresholds=(0x2000, 0x1800), pulse_len=8):
    return [stage_cfg_word(threshold=thresholds[index], pulse_len=pulse_len, share=s.share,
                           leak_shift=s.leak_shift, guaranteed=s.guarantee)
            for index, s in enumerate(settings)]


async def run_both(bench, log, inputs, peaks, settings, carriers, table_at, clocks, clear=None,
                   table_writes=None, spill_table=None):
    """Run the RTL and the model of both stages and compare everything."""
    spill = {} if spill_table is None else {"spill_table": spill_table}
    log.info("model, stage 0")
    model0 = run_stage(0, inputs, list(peaks[0].values()), settings[0], carriers, table_at,
                       clear if clear is not None else np.zeros(clocks, bool), clocks, **spill)
    log.info("model, stage 1")
    model1 = run_stage(1, model0.out, list(peaks[1].values()), settings[1], carriers, table_at,
                       clear if clear is not None else np.zeros(clocks, bool), clocks, **spill)
    log.info("RTL, %d clocks", clocks)
    middle, out, drops, refusals = await bench.run(inputs, peaks, clocks, clear=clear,
                                                   table_writes=table_writes, log=log)
    compare(log, "stage 0 output", model0.out, middle, 0, clocks)
    compare(log, "stage 1 output", model1.out, out, 0, clocks)
    compare_events(log, "stage 0 peak_drop", model0.drop, drops[0], 0, clocks)
    compare_events(log, "stage 1 peak_drop", model1.drop, drops[1], 0, clocks)
    compare_events(log, "stage 0 budget_refusal", model0.refusal, refusals[0], 0, clocks)
    compare_events(log, "stage 1 budget_refusal", model1.refusal, refusals[1], 0, clocks)
    return model0, model1, middle, out, drops, refusals


def plain_carriers(energy=1024, budget=0xFFFF):
    """Settings that let every pulse through."""
    return [CarrierConfig(cfr_weight=16384, evm_budget=budget, pulse_energy=energy) for _ in range(NUM_CARRIERS)]


def quiet_inputs(clocks, seed, rms=1000):
    plans = [CarrierPlan(p.offset_hz, p.bandwidth_hz, rms, p.group) for p in PLANS]
    inputs, _ = make_inputs(plans, clocks, seed)
    return inputs


@cocotb.test()
async def table_access(dut):
    """Pulse table writes, reads, sign extension and errors."""
    bench = Bench(dut)
    settings = [stage_settings(), stage_settings()]
    tables = [np.zeros(32, np.int64) for _ in range(NUM_CARRIERS)]
    await bench.start(cfg_words(settings), plain_carriers(), tables)
    await bench.run(StageBus.zeros(4), [{}, {}], 4)

    async def access(write, address, value=0):
        await FallingEdge(dut.clk)
        dut.table_req.value = table_request(1, write, address, value)
        await Timer(100, unit="ps")
        response = int(dut.table_rsp.value)
        ready, error, rdata = response >> 33, (response >> 32) & 1, response & 0xFFFFFFFF
        assert ready == 1, f"no ready for address {address}"
        return error, rdata

    expected = {}
    rng = np.random.default_rng(3)
    for address in range(128):
        value = int(rng.integers(-32768, 32768))
        error, _ = await access(1, address, (value & 0xFFFF) | 0xABCD0000)
        assert error == 0
        expected[address] = value
    for address in range(128):
        error, rdata = await access(0, address)
        assert error == 0
        assert signed(rdata, 32) == expected[address], f"address {address}: read {rdata:#x}"
    for address in (128, 200, 0xFFFF):
        error, rdata = await access(1, address, 0x1234)
        assert error == 1 and rdata == 0, f"address {address} not refused"
        error, rdata = await access(0, address)
        assert error == 1 and rdata == 0
    for address in range(128):
        error, rdata = await access(0, address)
        assert signed(rdata, 32) == expected[address], "refused write changed the table"
    await FallingEdge(dut.clk)
    dut.table_req.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.table_rsp.value) >> 33 == 0, "ready without a request"
    dut._log.info("128 entries written and read back, 6 out-of-range accesses refused")


@cocotb.test()
async def isolated_peaks(dut):
    """One peak per pulse length, centre on the peak sample, bit-true."""
    log = dut._log
    bench = Bench(dut)
    spacing = 200
    lengths = list(range(2, 17))
    clocks = 150 + spacing * len(lengths) + LATENCY + 60
    inputs = quiet_inputs(clocks, seed=11)
    settings = [stage_settings(leak_shift=10), stage_settings(leak_shift=10)]
    carriers = plain_carriers()

    # Hold the energies at their mean, because a quiet carrier's saved room is smaller than the
    # dips of its fast meter and every part must go in whole here
    inputs.energy[:] = np.mean(inputs.energy, axis=0).astype(np.int64)

    # Tables per pulse length, each written in the gap before its peak
    tables_by_length = {length: [pulse_half(0, main_lobe=length) for _ in range(NUM_CARRIERS)]
                        for length in lengths}
    peaks = {}
    table_writes = {}
    changes = []
    for index, length in enumerate(lengths):
        sample_clock = 150 + spacing * index
        slot = index % 2
        owner = (index // 2) % 2
        clock = sample_clock + PEAK_LATENCY
        excess = complex(2400 - 100 * index, -1300 + 60 * index)
        part1 = excess * (0.3 + 0.03 * index)
        part0 = excess - part1
        peaks[clock] = PeakRecord(clock=clock, slot=slot, owner=owner,
                            alpha=((round(part0.real), round(part0.imag)),
                                   (round(part1.real), round(part1.imag))))
        if index > 0:
            start = sample_clock - spacing + PEAK_LATENCY + 60
            for carrier in range(NUM_CARRIERS):
                for entry in range(32):
                    write = start + 32 * carrier + entry
                    table_writes[write] = ((carrier << 5) | entry,
                                           int(tables_by_length[length][carrier][entry]))
            changes.append((start + 128, length))

    # One entry changes in the middle of the last pulse
    last_sample_clock = 150 + spacing * (len(lengths) - 1)
    late_write = last_sample_clock + PEAK_LATENCY + 12 + 2 + 20
    late_value = -5000
    table_writes[late_write] = ((2 << 5) | 15, late_value)
    late_table = [row.copy() for row in tables_by_length[lengths[-1]]]
    late_table[2][15] = late_value

    def table_at(clock, late=True):
        if late and clock > late_write:
            return late_table
        current = lengths[0]
        for change_clock, length in changes:
            if clock >= change_clock:
                current = length
        return tables_by_length[current]

    await bench.start(cfg_words(settings), carriers, tables_by_length[lengths[0]])
    model0, _, middle, _, drops, _ = await run_both(
        bench, log, inputs, [peaks, {}], settings, carriers, table_at, clocks,
        table_writes=table_writes)
    assert not drops.any(), "isolated peak dropped"
    unchanged = run_stage(0, inputs, list(peaks.values()), settings[0], carriers,
                          lambda clock: table_at(clock, late=False), np.zeros(clocks, bool), clocks)
    assert not np.array_equal(unchanged.out.ci, model0.out.ci), "the late table write had no effect"
    log.info("a table write in the middle of a pulse changed the rest of that pulse")

    # Centre of every carrier's pulse and of the total
    cancel = (middle.ci + 1j * middle.cq)
    removed = ((inputs.xi + 1j * inputs.xq)[:clocks - LATENCY]
               - (middle.xi + 1j * middle.xq)[LATENCY:])
    for index, length in enumerate(lengths):
        sample = 2 * (150 + spacing * index) + index % 2
        window = range(sample - 40, sample + 41)
        for carrier in range(NUM_CARRIERS):
            values = [abs(cancel[n // 2 + LATENCY][carrier][n % 2]) for n in window]
            centre = window[int(np.argmax(values))]
            assert centre == sample, (f"pulse length {length}, carrier {carrier}: centre at sample "
                                      f"{centre}, peak at {sample}")
        values = [abs(removed[n // 2][n % 2]) for n in window]
        centre = window[int(np.argmax(values))]
        assert centre == sample, f"pulse length {length}: total centre at {centre}, peak at {sample}"
        peak = peaks[sample // 2 + PEAK_LATENCY]
        excess = complex(*peak.alpha[0]) + complex(*peak.alpha[1])
        error = abs(removed[sample // 2][sample % 2] - excess)
        assert error <= 4 + 1e-3 * abs(excess), (
            f"pulse length {length}: removed {removed[sample // 2][sample % 2]} at the peak, "
            f"excess {excess}")
        log.info("pulse length %d: every carrier's pulse centre on sample %d", length, sample)


@cocotb.test()
async def dense_peaks(dut):
    """More qualifying peaks than generators within one span."""
    log = dut._log
    bench = Bench(dut)
    clocks = 700 + LATENCY
    inputs = quiet_inputs(clocks, seed=12)
    # Carrier 1 moves to group 1 while pulses are in flight
    inputs.group[410:, 1] = 1
    settings = [stage_settings(guaranteed=(4, 4)), stage_settings()]
    carriers = plain_carriers()
    peaks = {}
    rng = np.random.default_rng(5)
    bursts = [(100, 24, "mixed"), (250, 16, 0), (400, 16, 1), (520, 40, "random")]
    for start, count, owner in bursts:
        for index in range(count):
            sample_clock = start + (index if owner == "random" else 2 * index)
            if owner == "mixed":
                group = index % 2
            elif owner == "random":
                group = int(rng.integers(0, 2))
            else:
                group = owner
            clock = sample_clock + PEAK_LATENCY
            peaks[clock] = PeakRecord(clock=clock, slot=int(rng.integers(0, 2)), owner=group,
                                alpha=((int(rng.integers(-3000, 3000)), int(rng.integers(-3000, 3000))),
                                       (int(rng.integers(-3000, 3000)), int(rng.integers(-3000, 3000)))))
    await bench.start(cfg_words(settings), carriers, band_tables(PLANS))

    grants = []

    async def watch():
        allocator = dut.u_stage_0.u_alloc
        for clock in range(clocks):
            await FallingEdge(dut.clk)
            if int(allocator.grant.value):
                grants.append((clock, int(allocator.grant_index.value)))

    watcher = cocotb.start_soon(watch())
    model0, _, _, _, drops, _ = await run_both(bench, log, inputs, [peaks, {}], settings, carriers,
                                               static_table(band_tables(PLANS)), clocks)
    watcher.cancel()

    # Independent check of the RTL grants: no generator twice within its span
    last = {}
    for clock, index in grants:
        if index in last:
            assert clock - last[index] >= 32, f"generator {index} granted at {last[index]} and {clock}"
        last[index] = clock
    assert len(grants) == len(model0.grants), "grant count differs from the model"
    dropped = drops[0].sum(axis=0)
    log.info("%d peaks, %d granted, dropped per group %s", len(peaks), len(grants), dropped.tolist())
    assert dropped.sum() == len(peaks) - len(grants)
    assert dropped[0] > 0 and dropped[1] > 0, "the bursts should drop peaks of both groups"


@cocotb.test()
async def guaranteed_shares(dut):
    """A flooding group leaves the other group's guaranteed generators free."""
    log = dut._log
    bench = Bench(dut)
    clocks = 420 + LATENCY
    inputs = quiet_inputs(clocks, seed=13)
    carriers = plain_carriers()
    alpha = ((1500, -700), (-800, 1200))

    def flood(start, flood_group, flood_count, other_count):
        peaks = {}
        for index in range(flood_count):
            clock = start + index + PEAK_LATENCY
            peaks[clock] = PeakRecord(clock=clock, slot=0, owner=flood_group, alpha=alpha)
        for index in range(other_count):
            clock = start + flood_count + 2 + index + PEAK_LATENCY
            peaks[clock] = PeakRecord(clock=clock, slot=1, owner=1 - flood_group, alpha=alpha)
        return peaks

    cases = [((6, 2), 0, 2, 6), ((3, 5), 1, 3, 5), ((12, 7), 1, 0, 0), ((0, 0), 0, 0, 8)]
    for shares, flood_group, other_grants, flood_grants in cases:
        settings = [stage_settings(guaranteed=shares), stage_settings()]
        peaks = flood(100, flood_group, 10, 3)
        if shares == (12, 7):
            peaks = flood(100, 1, 10, 3)
        await bench.start(cfg_words(settings), carriers, band_tables(PLANS))
        model0, _, _, _, drops, _ = await run_both(bench, log, inputs, [peaks, {}], settings,
                                                   carriers, static_table(band_tables(PLANS)), clocks)
        granted = [0, 0]
        for _, _, record in model0.grants:
            granted[peaks[record].owner] += 1
        log.info("shares %s: flood of group %d, grants per group %s, drops per group %s",
                 shares, flood_group, granted, drops[0].sum(axis=0).tolist())
        if shares == (12, 7):
            # Group 0 keeps all eight, so group 1 gets none while group 0 is idle
            assert granted == [3, 0], f"shares past eight: grants {granted}"
        elif shares == (0, 0):
            assert granted[flood_group] == 8 and granted[1 - flood_group] == 0
        else:
            assert granted[flood_group] == flood_grants, f"flooding group got {granted}"
            assert granted[1 - flood_group] == other_grants, f"guaranteed group got {granted}"


@cocotb.test()
async def saturation(dut):
    """Excess near full scale and large weights drive every clamp of the datapath."""
    log = dut._log
    bench = Bench(dut)
    clocks = 400 + LATENCY
    inputs = quiet_inputs(clocks, seed=14, rms=9000)
    settings = [stage_settings(), stage_settings()]
    carriers = [CarrierConfig(cfr_weight=0xFFFF, evm_budget=0xFFFF, pulse_energy=0) for _ in range(NUM_CARRIERS)]
    rng = np.random.default_rng(6)
    peaks = {}
    for index in range(12):
        clock = 100 + 3 * index + PEAK_LATENCY
        big = lambda: int(rng.choice([-1, 1]) * rng.integers(60000, 131071))
        peaks[clock] = PeakRecord(clock=clock, slot=index % 2, owner=index % 2,
                            alpha=((big(), big()), (big(), big())))
    second = {clock + LATENCY: peak for clock, peak in peaks.items()}
    second = {clock: PeakRecord(clock=clock, slot=peak.slot, owner=peak.owner, alpha=peak.alpha)
              for clock, peak in second.items() if clock < clocks - 40}
    await bench.start(cfg_words(settings), carriers, band_tables(PLANS))
    model0, model1, middle, out, _, _ = await run_both(
        bench, log, inputs, [peaks, second], settings, carriers, static_table(band_tables(PLANS)),
        clocks)
    clamped = {
        "cancellation at 18 bits": int(np.sum(np.abs(middle.ci) == 131071) + np.sum(middle.ci == -131072)),
        "output at 16 bits": int(np.sum(np.abs(out.xi) == 32767) + np.sum(out.xi == -32768)),
    }
    log.info("clamped values: %s", clamped)
    assert all(count > 0 for count in clamped.values()), "a clamp was not reached"


async def budget_case(dut, gain_steps, disable_at, clocks, seed, share=0x8000, level=2.2):
    log = dut._log
    bench = Bench(dut)
    inputs, signals = make_inputs(PLANS, clocks, seed, gain_steps=gain_steps, disable_at=disable_at)
    tables = band_tables(PLANS)
    carriers = carrier_settings(PLANS, tables)
    settings = [stage_settings(share=share, leak_shift=10), stage_settings(leak_shift=10)]
    rms = np.sqrt(np.mean(inputs.xi.astype(float) ** 2 + inputs.xq.astype(float) ** 2))
    peaks = find_peaks(inputs, threshold=level * rms, spacing=4, last=clocks - LATENCY - 40)
    log.info("composite rms %.0f, %d peaks", rms, len(peaks))
    await bench.start(cfg_words(settings), carriers, tables)
    return bench, inputs, signals, tables, carriers, settings, peaks


def carrier_cancel(bus, carrier, clocks):
    """Baseband cancellation of a carrier by input clock."""
    values = (bus.ci + 1j * bus.cq)[:, carrier, :]
    return values[LATENCY:clocks]


@cocotb.test()
async def budget_step(dut):
    """Power step of -10 dB and a disable in mid-frame under dense peaks."""
    log = dut._log
    clocks = 5200
    step, disable = 2000, 3600
    bench, inputs, signals, tables, carriers, settings, peaks = await budget_case(
        dut, {1: (step, -10.0)}, {3: disable}, clocks, seed=21, share=0xFFFF, level=1.7)
    overlapping = sum(1 for clock in peaks if any(0 < other - clock < 16 for other in peaks))
    log.info("%d of %d peaks are followed by another within half a span", overlapping, len(peaks))
    model0, _, middle, _, _, refusals = await run_both(bench, log, inputs, [peaks, {}], settings,
                                                       carriers, static_table(tables), clocks)
    usable = clocks - LATENCY
    segments = {0: [(200, usable)], 1: [(200, step), (step, usable)], 2: [(200, usable)],
                3: [(200, disable)]}
    worst = 0.0
    for carrier in range(NUM_CARRIERS):
        cancel = carrier_cancel(middle, carrier, clocks)
        for first, last in segments[carrier]:
            value = evm(cancel, signals[carrier][:usable], first, last)
            budget = carriers[carrier].evm_budget / 65536
            log.info("carrier %d, clocks %d to %d: EVM %.2f%% (budget %.2f%%, refusals %d)",
                     carrier, first, last, 100 * value, 100 * budget, int(refusals[0][:, carrier].sum()))
            assert value <= budget + EVM_MARGIN, f"carrier {carrier} EVM {value:.4f} over budget"
            worst = max(worst, value)
    after = carrier_cancel(middle, 3, clocks)[disable:]
    assert not np.any(after), "disabled carrier still receives cancellation"
    assert refusals[0].sum() > 0, "the budget gate never refused, so the test does not load it"
    fractions = sum(1 for _, _, shift, _ in model0.admissions if shift > 0)
    log.info("worst EVM %.2f%%, %d refusals, %d of them admitted as a fraction", 100 * worst,
             int(refusals[0].sum()), fractions)
    assert fractions > 0, "no part was admitted as a fraction"


@cocotb.test()
async def small_fractions(dut):
    """Excesses of a few LSB against a tiny budget, so fractions of small negative coefficients go in."""
    log = dut._log
    clocks = 2400
    bench = Bench(dut)
    inputs, _ = make_inputs(PLANS, clocks, 51)
    tables = band_tables(PLANS)
    carriers = carrier_settings(PLANS, tables)
    for carrier in carriers:
        carrier.evm_budget = 0x0030
    settings = [stage_settings(share=0xFFFF, leak_shift=8), stage_settings(leak_shift=8)]
    rng = np.random.default_rng(51)
    peaks = {}
    for clock in range(PEAK_LATENCY + 100, clocks - LATENCY - 40, 3):
        peaks[clock] = PeakRecord(clock=clock, slot=int(rng.integers(2)), owner=int(rng.integers(2)),
                            alpha=tuple(tuple(int(v) for v in rng.integers(-40, 41, 2)) for _ in range(2)))
    await bench.start(cfg_words(settings), carriers, tables)
    model0, model1, _, _, _, _ = await run_both(bench, log, inputs, [peaks, {}], settings, carriers,
                                                static_table(tables), clocks)
    small = [(shift, gamma) for _, _, shift, gamma in model0.admissions
             if shift > 0 and min(gamma) < 0 and min(gamma) >= -9]
    log.info("%d parts admitted as a fraction, %d of them with a component from -9 to -1",
             sum(1 for _, _, shift, _ in model0.admissions if shift > 0), len(small))
    for value in (-1, -3, -9):
        assert any(value in gamma for _, gamma in small), f"no fraction of a coefficient part {value}"


@cocotb.test()
async def two_stage_overlap(dut):
    """Both stages cancel the same peaks with the same pulses, where per-stage checks would exceed the budget."""
    log = dut._log
    clocks = 3600

    # Place peaks from 1.9 times the rms, dense enough that per-stage checks would exceed the budget
    bench, inputs, signals, tables, carriers, settings, peaks = await budget_case(
        dut, None, None, clocks, seed=31, level=1.9)
    second = {clock + LATENCY: PeakRecord(clock=clock + LATENCY, slot=peak.slot, owner=peak.owner,
                                    alpha=peak.alpha)
              for clock, peak in peaks.items() if clock + LATENCY < clocks - LATENCY - 40}
    model0, model1, middle, out, _, refusals = await run_both(
        bench, log, inputs, [peaks, second], settings, carriers, static_table(tables), clocks)

    # What a second stage that checked only its own pulses against its share would inject
    naive = run_stage(0, model0.out, list(second.values()), settings[0], carriers,
                      static_table(tables), np.zeros(clocks, bool), clocks)
    usable = clocks - 2 * LATENCY
    exceeded = []
    for carrier in range(NUM_CARRIERS):
        first_stage = carrier_cancel(middle, carrier, clocks)[:usable]
        both = (out.ci + 1j * out.cq)[2 * LATENCY:clocks, carrier, :]
        naive_both = first_stage + (naive.out.ci + 1j * naive.out.cq)[2 * LATENCY:clocks, carrier, :]
        budget = carriers[carrier].evm_budget / 65536
        value = evm(both, signals[carrier][:usable], 200, usable)
        naive_value = evm(naive_both, signals[carrier][:usable], 200, usable)
        log.info("carrier %d: EVM after both stages %.2f%%, with per-stage checks it would be "
                 "%.2f%% (budget %.2f%%)", carrier, 100 * value, 100 * naive_value, 100 * budget)
        assert value <= budget + EVM_MARGIN, f"carrier {carrier} EVM {value:.4f} over budget"
        exceeded.append(naive_value > budget)
    assert any(exceeded), "per-stage checks would have met the budget, so the case is not exercised"
    log.info("stage 1 refused %d parts", int(refusals[1].sum()))


@cocotb.test()
async def clear_midstream(dut):
    """Soft reset with pulses in flight, then a restart."""
    log = dut._log
    clocks = 2600
    start, length = 1100, 20
    bench, inputs, signals, tables, carriers, settings, peaks = await budget_case(
        dut, None, None, clocks, seed=41)
    second = {clock + LATENCY: PeakRecord(clock=clock + LATENCY, slot=peak.slot, owner=peak.owner,
                                    alpha=((peak.alpha[0][0] // 2, peak.alpha[0][1] // 2),
                                           (peak.alpha[1][0] // 2, peak.alpha[1][1] // 2)))
              for clock, peak in peaks.items() if clock + LATENCY < clocks - 40}
    clear = np.zeros(clocks, bool)
    clear[start:start + length] = True
    release = start + length

    # Pulses running at the soft reset, records it cuts off, and peaks after it
    for offset in (-75, -65, -55, -30, -10, length + 10, length + 40):
        clock = start + offset + PEAK_LATENCY
        peaks[clock] = PeakRecord(clock=clock, slot=offset % 2, owner=int(offset % 4 == 0),
                            alpha=((2500, -1200), (900, 1400)))
    in_flight = [clock for clock in peaks if start - 84 < clock - PEAK_LATENCY < start - 50]
    log.info("%d peaks granted before the soft reset with pulses still running", len(in_flight))
    _, _, middle, out, _, _ = await run_both(bench, log, inputs, [peaks, second], settings, carriers,
                                             static_table(tables), clocks, clear=clear)
    for name, bus in (("stage 0", middle), ("stage 1", out)):
        quiet = slice(start + 1, release + LATENCY)
        assert not np.any(bus.xi[quiet]) and not np.any(bus.ci[quiet]), f"{name} output in soft reset"
    assert np.any(out.xi[release + 2 * LATENCY:]), "no output after the restart"
    log.info("outputs zero from clock %d to %d, both stages match the model after the restart",
             start + 1, release + LATENCY - 1)


def test_cfr():
    from common.sim import run
    sources = stage_sources()
    run("sdf_cfr_tb", "test_cfr", HERE, filelists=(), extra_sources=sources, build_name="cfr-stage")
