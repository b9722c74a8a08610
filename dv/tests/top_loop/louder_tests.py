# Louder signal on a branch whose table is in service

import time

import cocotb
import numpy as np

from model import combiner, engine
from model.config import BranchConfig
from tb.apb import ApbMaster
from tb.bench import NUM_CARRIERS
from tb.loop import Receiver, RfSwitch, loop_amplifiers
from tb.regs import Registers
from tests.top_loop.drive_tests import (CHANNEL_BANDWIDTH, PERIOD, RECEIVER_DELAY, RECEIVER_GAIN, SLOT,
                                        SWITCH_SETTLE, DriveLoop, PlanBench, peaked, smallest_capture_peak)

# One wide carrier whose captures peak at node 30, raised by a gain of 1.9 to node 57
QUIET_RMS = 3000
QUIET_PEAK = 15400
UNITY_GAIN = 0x4000
LOUDER_GAIN = 0x799A
PEAK_NODE = 56

# The PA compresses harder than in the drive test, so the quiet table bends up above its fit node
SATURATION_SCALE = 0.8

QUIET_ADAPTATIONS = 4
LOUDER_ADAPTATIONS = 3
LOUDER_SLOTS = 8


def composite(waveform, gain):
    """DPD input of one period of the carrier, from the combiner model."""
    config = BranchConfig()
    config.carriers[0].enable = True
    config.carriers[0].gain = gain
    inputs = [np.zeros(3 * PERIOD) for _ in range(NUM_CARRIERS)]
    inputs[0] = np.tile(waveform, 3)
    bus = combiner.combine(inputs, config)
    return np.asarray(bus["x"]).reshape(-1)[2 * 3 * PERIOD:4 * 3 * PERIOD]


class LouderLoop(DriveLoop):
    """Drive loop of one branch with one carrier."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.apb = ApbMaster(dut, timeout=4000)
        self.regs = Registers(self.apb)
        self.waveform = peaked(CHANNEL_BANDWIDTH, QUIET_RMS, QUIET_PEAK, 30)
        self.plan = [[(0, self.waveform)]]
        self.amplifiers = loop_amplifiers(1)
        self.amplifiers[0].saturation *= SATURATION_SCALE
        self.bench = PlanBench(dut, self.plan, amplifiers=self.amplifiers,
                               receiver=Receiver(delay=RECEIVER_DELAY, gain=RECEIVER_GAIN, noise_rms=4.0, seed=11),
                               switch=RfSwitch(settle_clocks=SWITCH_SETTLE))
        self.apb.counter = lambda: self.bench.clock

    async def clamped(self):
        word = await self.regs.read_engine_branch(0, "ENG_BR_OUTCOME")
        return (word & self.regs.mask("ENG_BR_OUTCOME_CLAMPED")) >> self.regs.shift("ENG_BR_OUTCOME_CLAMPED")

    async def nodes(self):
        """Fit node and held nodes kept with the current coefficients of the branch."""
        regs = self.regs
        base = regs.const("COEF_BASE", 0) + regs.const("COEF_CURRENT")
        fit = await regs._read(base + regs.const("COEF_FIT"), "fit node", True) & 0x3F
        held = []
        for word in range(regs.const("COEF_HELD_WORDS")):
            value = await regs._read(base + regs.const("COEF_HELD", word), f"held nodes {word}", True)
            held += [(value >> (8 * slot)) & 0x7F for slot in range(4)]
        return fit, held


@cocotb.test()
async def louder_after_service(dut):
    """A table adapted to a quiet carrier adapts again after the carrier's gain lifts every capture to node 56."""
    started = time.monotonic()
    loop = LouderLoop(dut)

    # Check the drive on the model's DPD input
    quiet_node = smallest_capture_peak(composite(loop.waveform, UNITY_GAIN))
    louder_node = smallest_capture_peak(composite(loop.waveform, LOUDER_GAIN))
    loop.log.info(f"model: every capture peaks at node {quiet_node} or more, and at {louder_node} or more "
                  f"with the louder gain")
    assert louder_node >= PEAK_NODE, f"a louder capture can peak at node {louder_node}"

    await loop.start()
    await loop.identity(0)
    await loop.regs.write_engine("ENG_SLOT_LEN", SLOT)

    loop.log.info("adapt to the quiet carrier")
    slots, accepted = await loop.adapt([0], QUIET_ADAPTATIONS)
    fit, held = await loop.nodes()
    loop.log.info(f"quiet: {accepted[0]} accepted in {slots[0]} slots, {await loop.clamped()} entries clamped, "
                  f"fit node {fit}, held nodes {held}")
    assert accepted[0] >= QUIET_ADAPTATIONS, "the quiet carrier did not adapt"

    loop.log.info("raise the carrier gain and measure the table in service")
    await loop.regs.write_carrier(0, 0, "CAR_GAIN", LOUDER_GAIN)
    before = (await loop.leakages([0], "louder, table of the quiet carrier"))[0]

    loop.log.info("adapt to the louder signal")
    slots, accepted = await loop.adapt([0], LOUDER_ADAPTATIONS, max_slots=LOUDER_SLOTS)
    after = (await loop.leakages([0], "louder, adapted"))[0]
    fit, held = await loop.nodes()
    loop.log.info(f"louder: {accepted[0]} accepted in {slots[0]} slots, {await loop.clamped()} entries clamped, "
                  f"fit node {fit}, held nodes {held}, ACLR {before:.1f} dBc before and {after:.1f} dBc after, "
                  f"{loop.bench.clock} clocks in {time.monotonic() - started:.0f} s")
    assert accepted[0] >= LOUDER_ADAPTATIONS, f"{accepted[0]} adaptations in {slots[0]} slots to the louder signal"
    assert fit > PEAK_NODE, f"fit node {fit} after adapting to the louder signal"
    assert after < before, "ACLR did not improve on the table of the quiet carrier"
