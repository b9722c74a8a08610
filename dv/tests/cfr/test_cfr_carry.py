"""Stage 1 budget decisions with stage 0's charge on the same peak"""

from pathlib import Path

import cocotb
import numpy as np

from model.cfr_cancel import STAGE_LATENCY, PeakRecord, coefficient, run_stage
from model.cfr_peak import PEAK_LATENCY
from harness import Bench, stage_sources
from signals import carrier_settings, make_inputs
from test_cfr import PLANS, band_tables, cfg_words, run_both, stage_settings

HERE = Path(__file__).resolve().parent
LATENCY = STAGE_LATENCY
GRANT_DELAY = 12
LEAK = 8
STAGE0_SHARE = 0xC000
CARRIER = 0

# Each stage 0 peak sits in slot 0 of its clock u, and stage 1 gets one peak at a clock offset and slot
# from it. Offsets -32 to +15 are decided with stage 0's charge, -33 and -76 before it counts.
ALIGNMENTS = ((-76, 1), (-33, 1), (-32, 0), (-17, 1), (-16, 0), (-1, 1), (0, 0), (15, 1))
CHARGED = range(-32, 16)
FIRST_PAIR = 3000
PAIR_SPACING = 2000

# The part of carrier 0 is sized to 0.6 of stage 1's room, which fits stage 0's room (0.75 of it) whole
# but no longer fits stage 1 whole once stage 0's charge counts.
ROOM_FRACTION = 0.6


def predicted(alpha, carrier_cfg, phase):
    gamma = coefficient(alpha, carrier_cfg.cfr_weight, phase)
    return ((gamma[0] ** 2 + gamma[1] ** 2) * carrier_cfg.pulse_energy) >> 10


def sized_alpha(carrier_cfg, phase, room):
    """Excess of the carrier's group whose part predicts about ROOM_FRACTION of the room."""
    unit = predicted((1000, 0), carrier_cfg, phase)
    amplitude = int(round(1000 * np.sqrt(ROOM_FRACTION * room / unit)))
    return (amplitude, 0)


@cocotb.test()
async def charge_alignments(dut):
    """A stage 1 peak whose pulse can overlap stage 0's is decided with stage 0's charge, one before it without."""
    log = dut._log
    clocks = FIRST_PAIR + PAIR_SPACING * len(ALIGNMENTS) + 2 * LATENCY + 200
    inputs, _ = make_inputs(PLANS, clocks, seed=211)

    # Hold every carrier's energy at its mean, so that each stage's room stays at a fixed fraction of the allowance
    inputs.energy[:] = np.mean(inputs.energy, axis=0).astype(np.int64)
    tables = band_tables(PLANS)
    carriers = carrier_settings(PLANS, tables)

    # Silence carrier 1, the other carrier of group 0
    # Every part of a peak goes in at the largest own shift, so carrier 1's part would set carrier 0's shift.
    carriers[1].cfr_weight = 0
    settings = [stage_settings(share=STAGE0_SHARE, leak_shift=LEAK), stage_settings(leak_shift=LEAK)]
    table_at = lambda clock: tables
    quiet = np.zeros(clocks, bool)

    # Read each stage's room on the carrier from a run without peaks
    idle0 = run_stage(0, inputs, [], settings[0], carriers, table_at, quiet, clocks)
    idle1 = run_stage(1, idle0.out, [], settings[1], carriers, table_at, quiet, clocks)

    def room(result, decision):
        state = result.state
        return int(state["allowance"][decision][CARRIER]) - int(state["bucket"][decision][CARRIER])

    # Place the pairs
    peaks = [{}, {}]
    pairs = []
    for index, (offset, slot) in enumerate(ALIGNMENTS):
        u = FIRST_PAIR + PAIR_SPACING * index
        record0 = u + PEAK_LATENCY
        record1 = u + offset + PEAK_LATENCY + LATENCY
        room1 = room(idle1, record1 + GRANT_DELAY)
        room0 = room(idle0, record0 + GRANT_DELAY)
        alpha = sized_alpha(carriers[CARRIER], int(inputs.phase[u][CARRIER][0]), room1)
        part = predicted(alpha, carriers[CARRIER], int(inputs.phase[u][CARRIER][0]))
        log.info("stage 1 peak %+d clocks from stage 0's, slot %d: excess %s, part %d, rooms %d and %d",
                 offset, slot, alpha, part, room0, room1)
        assert part <= room0 and 2 * part > room1, "the sized part misses the rooms it is meant for"
        peaks[0][record0] = PeakRecord(clock=record0, slot=0, owner=0, alpha=(alpha, (0, 0)))
        peaks[1][record1] = PeakRecord(clock=record1, slot=slot, owner=0, alpha=(alpha, (0, 0)))
        pairs.append((offset, record0, record1))

    # Run against the model
    bench = Bench(dut)
    await bench.start(cfg_words(settings), carriers, tables)
    _, _, _, _, _, refusals = await run_both(bench, log, inputs, peaks, settings, carriers, table_at, clocks)

    # Check the decisions on the carrier
    failures = []
    for offset, record0, record1 in pairs:
        refused0 = bool(refusals[0][record0 + GRANT_DELAY + 1][CARRIER])
        refused1 = bool(refusals[1][record1 + GRANT_DELAY + 1][CARRIER])
        charged = offset in CHARGED
        log.info("offset %+d: stage 0 %s, stage 1 %s (charge %s)", offset, "refused" if refused0 else "whole",
                 "refused" if refused1 else "whole", "counted" if charged else "not yet counted")
        if refused0:
            failures.append(f"stage 0 refused its part at offset {offset:+d}")
        if refused1 != charged:
            failures.append(f"stage 1 {'refused' if refused1 else 'admitted'} its part whole at offset {offset:+d}")
    assert not failures, "; ".join(failures)


def test_cfr_charge_alignments():
    from common.sim import run
    run("sdf_cfr_tb", "test_cfr_carry", HERE, filelists=(), extra_sources=stage_sources(), build_name="cfr-stage",
        testcase="charge_alignments")
