"""Frame and clock forms of the combiner model"""

import random

import numpy as np
import pytest

from model.combiner import (LATENCY, CombinerModel, combine, gain_stage, gained, halfband, last_period, mix,
                            mix_sample, polyphase)
from model.config import NUM_CARRIERS, BranchConfig
from model.fixed import to_signed

PERIODS = 400


def clock_run(data, cfg, group_cfg):
    """Run the clock model from reset with every carrier valid; returns its outputs and records."""
    model = CombinerModel()
    position = [0] * NUM_CARRIERS
    accepted = [[] for _ in range(NUM_CARRIERS)]
    first_accept = None
    outputs = {}
    for clock in range(3 * PERIODS):
        cadence = clock % 3
        clear = int(clock < 4)
        ready = model.tready(cadence, cfg, clear)
        if cadence == 0 and any(ready) and first_accept is None:
            first_accept = clock
        tdata = [(int(data[c][position[c]].real) & 0xFFFF) | ((int(data[c][position[c]].imag) & 0xFFFF) << 16)
                 for c in range(NUM_CARRIERS)]
        model.step(dict(clear=clear, cadence=cadence, tvalid=[1] * NUM_CARRIERS, tdata=tdata, cfg=cfg,
                        group_cfg=group_cfg, group_trip_clear=[0, 0]))
        for c in range(NUM_CARRIERS):
            if ready[c]:
                accepted[c].append(data[c][position[c]])
                position[c] += 1
        outputs[clock + 1] = (model.out, list(model.group_trip))
    first_live = min(clock for clock, (_, live) in model.out_hist.items() if live)
    return outputs, accepted, first_accept + LATENCY, first_live


@pytest.mark.parametrize("seed, limits, window_log2", [(2, (30_000_000, 0), 4), (4, (20_000_000, 20_000_000), 3)])
def test_combiner_model_forms(seed, limits, window_log2):
    rng = random.Random(seed)
    noise = np.random.default_rng(seed)
    cfg = dict(enable=[1] * NUM_CARRIERS, group=[0, 1, 0, 1],
               gain=[rng.randrange(0x2000, 0x6000) for _ in range(NUM_CARRIERS)],
               freq=[rng.randrange(1 << 32) for _ in range(NUM_CARRIERS)], meter_window=[4] * NUM_CARRIERS)
    group_cfg = dict(window_log2=window_log2, limit=list(limits))
    data = [(noise.normal(0, 6000, PERIODS) + 1j * noise.normal(0, 6000, PERIODS)).round().clip(-32768, 32767)
            for _ in range(NUM_CARRIERS)]
    print(f"seed {seed}: clock model over {3 * PERIODS} clocks", flush=True)
    outputs, accepted, start, first_live = clock_run(data, cfg, group_cfg)

    # Start the frame form at the first output clock, with the NCO phase reached by then
    config = BranchConfig()
    for c, settings in enumerate(config.carriers):
        settings.enable = True
        settings.group = cfg["group"][c]
        settings.gain = cfg["gain"][c]
        settings.freq = cfg["freq"][c]
    config.group_limit.window_log2 = window_log2
    config.group_limit.limit = limits
    phase0 = [(start - first_live) * 2 * cfg["freq"][c] % (1 << 32) for c in range(NUM_CARRIERS)]
    bus = combine([np.array(samples) for samples in accepted], config, phase0=phase0,
                  window_start=first_live - start)

    # Compare every bus field and the trip strobes
    clocks = min(len(bus["x"]), 3 * PERIODS - start)
    mismatches = []
    for k in range(clocks):
        seen = outputs[start + k][0]
        expected = dict(x=[(int(v.real), int(v.imag)) for v in bus["x"][k]],
                        x0=[(int(v.real), int(v.imag)) for v in bus["x0"][k]],
                        phase=bus["phase"][:, k, :].tolist(), energy=bus["energy"][:, k].tolist(),
                        enable=[int(v) for v in bus["enable"][:, k]], group=bus["group"][:, k].tolist())
        mismatches += [(k, key) for key in expected if seen[key] != expected[key]]
    trips = [(clock - start, group) for clock, (_, strobes) in sorted(outputs.items())
             for group in range(2) if strobes[group]]
    print(f"seed {seed}: {clocks} clocks compared, {len(mismatches)} mismatches, trips {trips}, "
          f"frame form {bus['group_trips']}", flush=True)
    assert not mismatches, f"first mismatches {mismatches[:4]}"
    assert trips == bus["group_trips"]
    assert trips, "no group tripped, so the group limit is not compared"


def test_combiner_clock_arithmetic():
    rng = np.random.default_rng(9)

    # Last period of the interpolators, from one input to a full history
    for length in list(range(1, 26)) * 40:
        part = rng.integers(-32768, 32768, length)
        expected = polyphase(halfband(part))[-6:].tolist()
        assert last_period(part.tolist()) == expected, f"last period of {length} inputs"

    # Gain stage on full-scale words and gains
    words = rng.integers(0, 1 << 32, 4000)
    gains = rng.integers(0, 1 << 16, 4000)
    for word, gain in zip(words.tolist(), gains.tolist()):
        real, imag = gain_stage(np.array([complex(to_signed(word, 16), to_signed(word >> 16, 16))]), gain)
        assert gained(word, gain) == (int(real[0]), int(imag[0])), f"gain 0x{gain:04x} of 0x{word:08x}"

    # Mixer over every phase
    phases = np.arange(1 << 16)
    y_i = rng.integers(-(1 << 17), 1 << 17, len(phases))
    y_q = rng.integers(-(1 << 17), 1 << 17, len(phases))
    z_i, z_q = mix(y_i, y_q, phases)
    seen = [mix_sample(i, q, phase) for i, q, phase in zip(y_i.tolist(), y_q.tolist(), phases.tolist())]
    assert seen == list(zip(z_i.tolist(), z_q.tolist())), "mixer of one sample"
    print("last period, gain stage and mixer of the clock form equal the frame form", flush=True)
