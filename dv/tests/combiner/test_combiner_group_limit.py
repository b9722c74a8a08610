"""Group power limit: containment of a trip, a clear while loud, and a clear beside the trip."""

from pathlib import Path

import cocotb
import numpy as np

from bench import Stimulus, band_limited, freq_word, run, start_clock
from model.config import NUM_CARRIERS as CARRIERS

RAISE_CLOCK = 600
CLEAR_CLOCK = 1400
CLOCKS = 1800
TRIP_TO_OUT = 3
CLEAR_RUN_CLOCKS = 120


def group_one(seen):
    return [(xi - x0i, xq - x0q) for (xi, xq), (x0i, x0q) in zip(seen["x"], seen["x0"])]


@cocotb.test()
async def containment(dut):
    """Raise carrier 0 by 6 dB through its own gain and compare against a run without it."""
    await start_clock(dut)
    rng = np.random.default_rng(8)
    samples = [band_limited(rng, 512, 2000) for _ in range(CARRIERS)]
    cfg = dict(enable=[1, 1, 1, 1], group=[0, 0, 1, 1], gain=[0x4000] * CARRIERS,
               freq=[freq_word(f) for f in (-160.0, -55.0, 50.0, 165.0)],
               meter_window=[6] * CARRIERS)
    # Each group carries about 8e6 (two carriers of 2000 rms); the limit sits 3 dB above
    group_cfg = dict(window_log2=7, limit=[16_000_000, 16_000_000])

    def raise_gain(cfg, group_cfg):
        cfg["gain"][0] = 0x8000

    def restore_gain(cfg, group_cfg):
        cfg["gain"][0] = 0x4000

    events = {RAISE_CLOCK: [raise_gain], CLEAR_CLOCK - 200: [restore_gain],
              "trip_clear": {CLEAR_CLOCK: [1, 0]}}
    plain = await run(dut, Stimulus(samples, cfg, group_cfg, {}), CLOCKS, label="plain")
    excess = await run(dut, Stimulus(samples, cfg, group_cfg, events), CLOCKS, label="excess")

    assert not any(seen["group_trip"] != [0, 0] for seen in plain), "plain run tripped"
    trips = [t for t, seen in enumerate(excess) if seen["group_trip"][0]]
    assert len(trips) == 1, f"group 0 trip pulses at {trips}"
    assert not any(seen["group_trip"][1] or seen["group_tripped"][1] for seen in excess)
    trip = trips[0]
    dut._log.info("group 0 tripped at clock %d, %d clocks after the gain step", trip,
                  trip - RAISE_CLOCK)

    # Group 1 is bit-identical in both runs, before, during and after the trip
    for t in range(CLOCKS):
        assert group_one(plain[t]) == group_one(excess[t]), f"group 1 differs at clock {t}"
        for c in (2, 3):
            assert plain[t]["energy"][c] == excess[t]["energy"][c], f"carrier {c} clock {t}"
            assert plain[t]["phase"][c] == excess[t]["phase"][c], f"carrier {c} clock {t}"
        assert plain[t]["group_power"][1] == excess[t]["group_power"][1], f"power clock {t}"

    # Group 0 is off the air from the gate onwards until the clear
    off = range(trip + TRIP_TO_OUT, CLEAR_CLOCK)
    assert all(excess[t]["x0"] == [(0, 0), (0, 0)] for t in off), "group 0 still on the air"
    assert all(excess[t]["group_tripped"][0] for t in off)
    assert excess[trip + TRIP_TO_OUT - 1]["x0"] != [(0, 0), (0, 0)]
    back = [t for t in range(CLEAR_CLOCK, CLOCKS) if excess[t]["x0"] != [(0, 0), (0, 0)]]
    assert back, "group 0 did not return after the clear"
    dut._log.info("group 0 off from clock %d to %d; group 1 identical to the plain run",
                  trip + TRIP_TO_OUT, back[0])


@cocotb.test()
async def clear_while_loud(dut):
    """A clear while the group is still too loud lets it back for one window, then trips again."""
    await start_clock(dut)
    rng = np.random.default_rng(8)
    samples = [band_limited(rng, 512, 2000) for _ in range(CARRIERS)]
    cfg = dict(enable=[1, 1, 1, 1], group=[0, 0, 1, 1], gain=[0x8000, 0x4000, 0x4000, 0x4000],
               freq=[freq_word(f) for f in (-160.0, -55.0, 50.0, 165.0)],
               meter_window=[6] * CARRIERS)
    group_cfg = dict(window_log2=6, limit=[16_000_000, 0])
    events = {"trip_clear": {500: [1, 0]}}
    history = await run(dut, Stimulus(samples, cfg, group_cfg, events), 800, label="loud")
    trips = [t for t, seen in enumerate(history) if seen["group_trip"][0]]
    dut._log.info("group 0 trip pulses at clocks %s", trips)
    assert len(trips) == 2 and trips[0] < 500 < trips[1], f"trip pulses at {trips}"
    assert not any(seen["group_trip"][1] for seen in history), "group 1 with limit 0 tripped"


@cocotb.test()
async def trip_over_clear(dut):
    """A clear at t_e + 3 to t_e + 7 around a trip of group 1, which wins over a clear in its own clock."""
    await start_clock(dut)
    rng = np.random.default_rng(8)
    samples = [band_limited(rng, 512, 2000) for _ in range(CARRIERS)]
    cfg = dict(enable=[0, 1, 0, 0], group=[0, 1, 0, 0], gain=[0x4000] * CARRIERS,
               freq=[freq_word(f) for f in (-160.0, -55.0, 50.0, 165.0)],
               meter_window=[6] * CARRIERS)
    group_cfg = dict(window_log2=4, limit=[0, 1_000_000])

    # Find the first trip of group 1 without a clear
    plain = await run(dut, Stimulus(samples, cfg, group_cfg, {}), CLEAR_RUN_CLOCKS, label="no clear")
    trips = [t for t, seen in enumerate(plain) if seen["group_trip"][1]]
    assert trips, "group 1 did not trip"
    window_end = trips[0] - 5
    dut._log.info("group 1 trips at clock %d, window end t_e %d", trips[0], window_end)
    assert CLEAR_RUN_CLOCKS > window_end + 13, "run too short for the clears"

    # Clear group 1 at each offset from the window end
    for offset in range(3, 8):
        clear = window_end + offset
        events = {"trip_clear": {clear: [0, 1]}}
        history = await run(dut, Stimulus(samples, cfg, group_cfg, events), window_end + 13,
                            label=f"clear at t_e + {offset}")
        tripped = [seen["group_tripped"][1] for seen in history]
        trip_pulses = [t for t, seen in enumerate(history) if seen["group_trip"][1]]
        dut._log.info("clear at t_e + %d: trip pulses at %s, group_tripped[1] from t_e + 4 on %s",
                      offset, trip_pulses, tripped[window_end + 4:])
        assert trip_pulses[0] == window_end + 5, f"clear at t_e + {offset}: trip pulses {trip_pulses}"

        # Expect the group held through a clear up to the trip clock and released by a later one
        release = window_end + offset + 1 if offset > 5 else None
        for t in range(window_end + 5, window_end + 13):
            expected = 0 if release is not None and t >= release else 1
            assert tripped[t] == expected, \
                f"clear at t_e + {offset}: group_tripped[1] at t_e + {t - window_end} is {tripped[t]}"
        for t in range(window_end + 8, window_end + 13):
            back = release is not None and release + 3 <= t
            silent = history[t]["x"] == [(0, 0), (0, 0)]
            assert silent != back, \
                f"clear at t_e + {offset}: composite at t_e + {t - window_end} is {history[t]['x']}"


def test_combiner_group_limit():
    from common.sim import run as sim_run
    here = Path(__file__).parent
    sim_run("tb_combiner", "test_combiner_group_limit", here,
            filelists=("rtl/common.f", "rtl/combiner.f"),
            extra_sources=(here.parents[2] / "rtl/top/sdf_cadence.sv", here / "tb_combiner.sv"),
            build_name="comb-combiner", testcase=["containment", "clear_while_loud"])


def test_combiner_group_trip_over_clear():
    from common.sim import run as sim_run
    here = Path(__file__).parent
    sim_run("tb_combiner", "test_combiner_group_limit", here,
            filelists=("rtl/common.f", "rtl/combiner.f"),
            extra_sources=(here.parents[2] / "rtl/top/sdf_cadence.sv", here / "tb_combiner.sv"),
            build_name="comb-combiner", testcase="trip_over_clear")
