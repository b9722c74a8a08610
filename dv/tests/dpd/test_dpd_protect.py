"""Power monitor and PA protection tests, run behind the actuator in bypass."""

from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from dpd_harness import PathHarness, unpack_pair
from model.dpd import ACTUATOR_LATENCY, PROTECT_LATENCY, TRIP_DELAY, encode_protect


async def configure(h, **fields):
    await FallingEdge(h.dut.clk)
    h.dut.protect_cfg.value = encode_protect(**fields)
    # Give the ramp step time to follow the new ramp length
    await ClockCycles(h.dut.clk, 40)


def spike_source(h, level, spike_edge, spike):
    """Random samples below level, with one chosen pair at the edge spike_edge."""
    def source():
        if h.edge + 1 == spike_edge:
            return spike
        return tuple((h.rng.randint(-level, level), h.rng.randint(-level, level)) for _ in range(2))
    return source


@cocotb.test()
async def windows(dut):
    """Mean and peak over windows of several lengths, including the clamped ones."""
    h = PathHarness(dut, seed=31)
    await h.start()
    for window_log2, level in ((3, 30000), (1, 20000), (5, 5000), (0, 32767), (6, 100), (2, 0)):
        dut._log.info(f"window_log2 {window_log2}, level {level}")
        await configure(h, window_log2=window_log2)
        h.random_x(level)
        await ClockCycles(dut.clk, 150)
    await h.settle()
    h.finish("windows")


@cocotb.test()
async def peak_trip_ramp(dut):
    """One sample over the peak limit trips the branch and ramps the output down."""
    h = PathHarness(dut, seed=32)
    await h.start()
    limit = 20000 * 20000
    for ramp_len in (37, 0, 1, 2, 200):
        await configure(h, window_log2=4, peak_limit=limit, ramp_len=ramp_len)
        spike_edge = h.edge + 30
        h.x_source = spike_source(h, 12000, spike_edge, ((1000, -2000), (-20001, 1)))
        dut._log.info(f"ramp_len {ramp_len}, spike at edge {spike_edge}")
        await ClockCycles(dut.clk, 40 + ACTUATOR_LATENCY + ramp_len // 2)
        # The pair holding the spike reaches the monitor one clock after it leaves the actuator
        monitor_edge = spike_edge + ACTUATOR_LATENCY
        assert int(dut.tripped.value) == 1
        assert h.protect.dead.get(monitor_edge) is False
        trip_edges = [e for e in range(spike_edge, h.edge) if h.protect.outputs_log.get(e, {}).get("trip")]
        assert trip_edges == [monitor_edge + TRIP_DELAY], f"trip after edges {trip_edges}"
        gains = h.protect.gains[monitor_edge]
        expected_first = 0 if ramp_len <= 1 else 65536 - 65536 // ramp_len
        assert gains[0] == expected_first, f"first ramp gain {gains[0]}"
        await ClockCycles(dut.clk, 20)
        assert h.protect.outputs(h.edge)["dac"] == ((0, 0), (0, 0))
        dut._log.info("clearing the trip")
        await h.pulse("trip_clear")
        await ClockCycles(dut.clk, 20)
        assert int(dut.tripped.value) == 0
    await h.settle()
    h.finish("peak_trip_ramp")


@cocotb.test()
async def mean_trip(dut):
    """A rising level trips on the running window mean, and a crossing with trip_clear trips again."""
    h = PathHarness(dut, seed=33)
    await h.start()
    await configure(h, window_log2=6, mean_limit=10000 * 10000, ramp_len=50)
    for level in (4000, 8000, 11000, 16000):
        dut._log.info(f"level {level}")
        h.random_x(level)
        await ClockCycles(dut.clk, 100)
    assert int(dut.tripped.value) == 1
    dut._log.info("trip_clear while the level stays high")
    await h.pulse("trip_clear")
    await ClockCycles(dut.clk, 100)
    h.random_x(2000)
    await ClockCycles(dut.clk, 150)
    await h.pulse("trip_clear")
    await ClockCycles(dut.clk, 100)
    assert int(dut.tripped.value) == 0
    await h.settle()
    h.finish("mean_trip")


@cocotb.test()
async def clear_and_reset(dut):
    """Soft reset and reset in mid-ramp and mid-window, with traffic in the first clock after."""
    h = PathHarness(dut, seed=34)
    await h.start()
    await configure(h, window_log2=3, peak_limit=25000 * 25000, ramp_len=64)
    for offset, signal in ((3, "clear"), (10, "clear"), (0, "rst_n"), (17, "rst_n"), (5, "clear")):
        h.random_x(12000)
        await ClockCycles(dut.clk, 50)
        spike_edge = h.edge + 5
        h.x_source = spike_source(h, 12000, spike_edge, ((30000, 30000), (0, 0)))
        await ClockCycles(dut.clk, ACTUATOR_LATENCY + PROTECT_LATENCY + offset)
        dut._log.info(f"{signal} {offset} clocks into the ramp")
        await FallingEdge(dut.clk)
        getattr(dut, signal).value = 0 if signal == "rst_n" else 1
        await FallingEdge(dut.clk)
        getattr(dut, signal).value = 1 if signal == "rst_n" else 0
        await ClockCycles(dut.clk, 80)
        assert int(dut.tripped.value) == 0
    await h.settle()
    h.finish("clear_and_reset")


@cocotb.test()
async def clear_around_trip(dut):
    """A one-clock clear at each clock around a peak, before and after it trips."""
    h = PathHarness(dut, seed=35)
    await h.start()
    await configure(h, window_log2=2, peak_limit=25000 * 25000, ramp_len=9)
    for offset in range(-2, 12):
        h.random_x(12000)
        await ClockCycles(dut.clk, 30)
        spike_edge = h.edge + 3
        h.x_source = spike_source(h, 12000, spike_edge, ((12, 30000), (-30000, 5)))
        # The spike enters the monitor at spike_edge + ACTUATOR_LATENCY
        clear_edge = spike_edge + ACTUATOR_LATENCY + offset
        while h.edge + 1 < clear_edge:
            await FallingEdge(dut.clk)
        dut.clear.value = 1
        await FallingEdge(dut.clk)
        dut.clear.value = 0
        await ClockCycles(dut.clk, 30)
        dut._log.info(f"clear {offset} clocks after the spike reached the monitor, "
                      f"tripped {int(dut.tripped.value)}")
        if int(dut.tripped.value):
            await h.pulse("trip_clear")
    await h.settle()
    h.finish("clear_around_trip")


@cocotb.test()
async def retrip_with_clear(dut):
    """trip_clear while every pair stays over the peak limit leaves the branch tripped at zero gain."""
    h = PathHarness(dut, seed=36)
    await h.start()
    await configure(h, window_log2=3, peak_limit=1000 * 1000, ramp_len=20)
    h.x_source = lambda: ((20000, -20000), (20000, 20000))
    await ClockCycles(dut.clk, 60)
    assert int(dut.tripped.value) == 1
    for gap in (3, 10, 40):
        dut._log.info(f"trip_clear with the level over the limit, then {gap} clocks")
        await h.pulse("trip_clear")
        await ClockCycles(dut.clk, gap)
        assert int(dut.tripped.value) == 1
    h.random_x(500)
    await ClockCycles(dut.clk, 40)
    await h.pulse("trip_clear")
    await ClockCycles(dut.clk, 30)
    assert int(dut.tripped.value) == 0
    await h.settle()
    assert h.events["trip"] == 4, f"{h.events['trip']} trips, expected 4"
    h.finish("retrip_with_clear")


async def expect_zero_dac(h, clocks):
    """Require a zero dac from the DUT for a number of clocks."""
    for _ in range(clocks):
        await FallingEdge(h.dut.clk)
        seen = unpack_pair(int(h.dut.dac.value))
        assert seen == ((0, 0), (0, 0)), f"edge {h.edge}: dac {seen} on a tripped branch"


@cocotb.test()
async def ramp_len_after_ramp(dut):
    """ramp_len written after the ramp ended and while ramping keeps the running trip on the length it started with."""
    h = PathHarness(dut, seed=37)
    await h.start()
    limit = 20000 * 20000
    spike = ((25000, 0), (0, 0))
    await configure(h, window_log2=4, peak_limit=limit, ramp_len=64)
    spike_edge = h.edge + 10
    h.x_source = spike_source(h, 12000, spike_edge, spike)
    await ClockCycles(dut.clk, 10 + ACTUATOR_LATENCY + 32 + 20)
    assert int(dut.tripped.value) == 1
    dut._log.info("ramp of 64 ended, writing ramp_len 1000")
    await FallingEdge(dut.clk)
    dut.protect_cfg.value = encode_protect(window_log2=4, peak_limit=limit, ramp_len=1000)
    await expect_zero_dac(h, 120)

    dut._log.info("clearing the trip after the spike has gone")
    await h.pulse("trip_clear")
    await ClockCycles(dut.clk, 20)
    assert int(dut.tripped.value) == 0

    for new_len in (4, 65535, 0):
        spike_edge = h.edge + 10
        h.x_source = spike_source(h, 12000, spike_edge, spike)
        await ClockCycles(dut.clk, 10 + ACTUATOR_LATENCY + 30)
        assert int(dut.tripped.value) == 1
        dut._log.info(f"writing ramp_len {new_len} 30 clocks into a ramp of 1000")
        await FallingEdge(dut.clk)
        dut.protect_cfg.value = encode_protect(window_log2=4, peak_limit=limit, ramp_len=new_len)
        await ClockCycles(dut.clk, 60)
        gains = [g for e, pair in h.protect.gains.items() if e >= spike_edge + ACTUATOR_LATENCY for g in pair]
        assert all(0 < g < 65536 for g in gains[:400]), "ramp of 1000 left its length"
        await FallingEdge(dut.clk)
        dut.protect_cfg.value = encode_protect(window_log2=4, peak_limit=limit, ramp_len=1000)
        await ClockCycles(dut.clk, 500)
        await expect_zero_dac(h, 20)
        await h.pulse("trip_clear")
        await ClockCycles(dut.clk, 40)
        assert int(dut.tripped.value) == 0
    await h.settle()
    h.finish("ramp_len_after_ramp")


@cocotb.test()
async def clear_while_over_limit(dut):
    """trip_clear while the cause persists, mid-ramp and after the ramp, on the peak and on the mean."""
    h = PathHarness(dut, seed=38)
    await h.start()
    await configure(h, window_log2=3, peak_limit=1000 * 1000, ramp_len=200)
    h.x_source = lambda: ((20000, -20000), (20000, 20000))
    await ClockCycles(dut.clk, 40)
    assert int(dut.tripped.value) == 1
    for gap in (5, 150):
        dut._log.info(f"trip_clear {gap} clocks into the ramp with every pair over the peak limit")
        await ClockCycles(dut.clk, gap)
        await h.pulse("trip_clear")
        assert int(dut.tripped.value) == 1
        await ClockCycles(dut.clk, PROTECT_LATENCY)
        await expect_zero_dac(h, 40)
    assert h.events["trip"] == 3, f"{h.events['trip']} trips, expected 3"

    dut._log.info("mean trip, then trip_clear while the level stays high")
    h.random_x(500)
    await ClockCycles(dut.clk, 40)
    await h.pulse("trip_clear")
    await ClockCycles(dut.clk, 20)
    assert int(dut.tripped.value) == 0
    await configure(h, window_log2=6, mean_limit=10000 * 10000, ramp_len=300)
    h.random_x(16000)
    await ClockCycles(dut.clk, 80)
    assert int(dut.tripped.value) == 1
    for _ in range(6):
        await h.pulse("trip_clear")
        assert int(dut.tripped.value) == 1
        await ClockCycles(dut.clk, PROTECT_LATENCY)
        await expect_zero_dac(h, 7)
    await h.settle()
    h.finish("clear_while_over_limit")


@cocotb.test()
async def clear_after_cause_gone(dut):
    """trip_clear once the level is back under the limit restores unity, mid-ramp and after the ramp."""
    h = PathHarness(dut, seed=39)
    await h.start()
    limit = 20000 * 20000
    await configure(h, window_log2=4, peak_limit=limit, ramp_len=100)
    for wait in (12, 80):
        spike_edge = h.edge + 10
        h.x_source = spike_source(h, 12000, spike_edge, ((-1, 30000), (2, 3)))
        await ClockCycles(dut.clk, 10 + ACTUATOR_LATENCY + wait)
        assert int(dut.tripped.value) == 1
        dut._log.info(f"trip_clear {wait} clocks after the spike reached the monitor")
        await h.pulse("trip_clear")
        clear_edge = h.edge
        await ClockCycles(dut.clk, 30)
        assert int(dut.tripped.value) == 0
        # Pairs decided after the clear leave at unity
        for e in range(clear_edge + PROTECT_LATENCY, h.edge + 1):
            pair_edge = e - (PROTECT_LATENCY - 1)
            assert h.protect.outputs_log[e]["dac"] == h.protect.pairs[pair_edge], f"edge {e} not at unity"
    await h.settle()
    assert h.events["trip"] == 2, f"{h.events['trip']} trips, expected 2"
    h.finish("clear_after_cause_gone")


def test_dpd_protect():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_dpd_path_tb", "test_dpd_protect", here, filelists=("rtl/common.f", "rtl/dpd.f"),
        extra_sources=[here / "sdf_dpd_path_tb.sv"], build_name="dpd-protect")
