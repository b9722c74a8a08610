"""Phase sync in the frame and clock forms of the combiner model"""

import numpy as np
import pytest

from model.combiner import LATENCY, SYNC_DELAY, CombinerModel, combine
from model.config import NUM_CARRIERS, BranchConfig

PERIODS = 300
CLEAR_CLOCKS = 4
PHASES = [0x12345678, 0xFEDCBA98, 0x80000000, 0x00010000]


def clock_run(data, cfg, sync_clock, selected):
    """Clock model from reset with one sync of the selected carriers in sync_clock."""
    model = CombinerModel()
    position = [0] * NUM_CARRIERS
    accepted = [[] for _ in range(NUM_CARRIERS)]
    first_accept = None
    outputs = {}
    for clock in range(3 * PERIODS):
        cadence = clock % 3
        clear = int(clock < CLEAR_CLOCKS)
        ready = model.tready(cadence, cfg, clear)
        if cadence == 0 and any(ready) and first_accept is None:
            first_accept = clock
        tdata = [(int(data[c][position[c]].real) & 0xFFFF) | ((int(data[c][position[c]].imag) & 0xFFFF) << 16)
                 for c in range(NUM_CARRIERS)]
        sync = [int(clock == sync_clock and c in selected) for c in range(NUM_CARRIERS)]
        model.step(dict(clear=clear, cadence=cadence, tvalid=[1] * NUM_CARRIERS, tdata=tdata, cfg=cfg,
                        group_cfg=dict(window_log2=10, limit=[0, 0]), group_trip_clear=[0, 0],
                        nco_sync=sync, nco_phase=PHASES))
        for c in range(NUM_CARRIERS):
            if ready[c]:
                accepted[c].append(data[c][position[c]])
                position[c] += 1
        outputs[clock + 1] = model.out
    first_live = min(clock for clock, (_, live) in model.out_hist.items() if live)
    return outputs, accepted, first_accept + LATENCY, first_live


@pytest.mark.parametrize("sync_clock, selected", [(400, (1, 3)), (CLEAR_CLOCKS + 1, (0, 1, 2, 3)),
                                                  (CLEAR_CLOCKS - 1, (2,))])
def test_sync_model_forms(sync_clock, selected):
    noise = np.random.default_rng(sync_clock)
    cfg = dict(enable=[1] * NUM_CARRIERS, group=[0, 1, 0, 1], gain=[0x4000] * NUM_CARRIERS,
               freq=[0x0B1C71C7, 0x7FFF1234, 0x04A3D70A, 0xE9C71C72], meter_window=[4] * NUM_CARRIERS)
    data = [(noise.normal(0, 5000, PERIODS) + 1j * noise.normal(0, 5000, PERIODS)).round()
            for _ in range(NUM_CARRIERS)]
    print(f"sync of carriers {selected} in clock {sync_clock}, clear in clocks 0 to {CLEAR_CLOCKS - 1}", flush=True)
    outputs, accepted, start, first_live = clock_run(data, cfg, sync_clock, selected)

    # Give the frame form the restart phase, the held phase or the load in traffic
    config = BranchConfig()
    for c, settings in enumerate(config.carriers):
        settings.enable = True
        settings.group = cfg["group"][c]
        settings.freq = cfg["freq"][c]
    taken = sync_clock >= CLEAR_CLOCKS
    load = sync_clock + SYNC_DELAY
    phase0, syncs = [], {}
    for c in range(NUM_CARRIERS):
        if taken and c in selected and load <= first_live:
            phase0.append((PHASES[c] + (start - load) * 2 * cfg["freq"][c]) % (1 << 32))
        else:
            phase0.append((start - first_live) * 2 * cfg["freq"][c] % (1 << 32))
        if taken and c in selected and load > first_live:
            syncs[c] = [(load - start, PHASES[c])]
    bus = combine([np.array(samples) for samples in accepted], config, phase0=phase0, syncs=syncs)

    # Compare the phases and sums
    clocks = min(len(bus["x"]), 3 * PERIODS - start)
    wrong = []
    for k in range(clocks):
        seen = outputs[start + k]
        if seen["phase"] != bus["phase"][:, k, :].tolist():
            wrong.append((k, "phase"))
        if seen["x"] != [(int(v.real), int(v.imag)) for v in bus["x"][k]]:
            wrong.append((k, "x"))
    print(f"{clocks} clocks compared from clock {start}, {len(wrong)} mismatches", flush=True)
    assert not wrong, f"first mismatches {wrong[:4]}"
