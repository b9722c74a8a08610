"""Alignment unit bench"""

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from engine_bench import fbits, pack, pack_settings
from align_channel import Found
from model import engine

CLOCK_PS = 2712
TIMEOUT = 40000
MAX_WAIT = 16


# Held lag of the branches that a start does not name, valid and far from every test delay
DECOY_LAG = (1 << 12) | (8 * 200)


def pack_start(words, buffer=0, start=1, cancel=0, branch=0):
    return pack([(1, start), (2, 0), (1, cancel), (2, branch), (1, buffer), (13, words)])


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack_result(word):
    return {"inv_gain_im": word & 0xFFFFFFFF, "inv_gain_re": (word >> 32) & 0xFFFFFFFF,
            "shift": (word >> 64) & 0x3F, "gq": signed(word >> 70, 18), "gi": signed(word >> 88, 18),
            "delay_eighths": (word >> 106) & 0xFFF, "envelope_lag": (word >> 118) & 0x1FF,
            "held": (word >> 127) & 1, "ambiguous": (word >> 128) & 1}


def model_result(result):
    """Result fields the unit reports for a model outcome."""
    fields = {"inv_gain_im": 0, "inv_gain_re": 0, "shift": 0, "gq": 0, "gi": 0, "delay_eighths": 0,
              "envelope_lag": 0, "held": 0, "ambiguous": int(result.ambiguous)}
    if result.outcome != engine.OUTCOME_BAD_SETTINGS:
        fields.update(envelope_lag=result.envelope_lag, held=int(result.held))
    if result.outcome == engine.OUTCOME_ALIGN_EDGE:
        fields["delay_eighths"] = (8 * result.lag) & 0xFFF
    elif result.outcome in (engine.OUTCOME_OK, engine.OUTCOME_ALIGN_WEAK):
        fields["delay_eighths"] = result.delay_eighths
        fields["inv_gain_re"] = fbits(result.inv_gain[0])
        fields["inv_gain_im"] = fbits(result.inv_gain[1])
        if result.outcome == engine.OUTCOME_OK:
            fields.update(shift=result.shift, gi=result.gi, gq=result.gq)
    return fields


def pack_iq(value):
    return ((int(value.imag) & 0xFFFF) << 16) | (int(value.real) & 0xFFFF)


def unpack_error(word):
    return complex(signed(word, 18), signed(word >> 18, 18))


def unpack_iq(word):
    return complex(signed(word, 16), signed(word >> 16, 16))


def clock_bound(settings, length):
    window = min(2048, engine.usable_count(length, settings))
    return settings.lag_blocks * (window + 64) + 2 * (window + 32) + 200


class Bench:
    def __init__(self, dut):
        self.dut = dut
        for name in ("start", "settings", "load_valid", "load_buffer", "load_addr", "load_ref",
                     "load_obs", "go", "passes", "request_gap", "peek_addr"):
            getattr(dut, name).value = 0

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    async def load(self, x, y, buffer):
        dut = self.dut
        dut._log.info("loading %d samples into buffer %d", len(x), buffer)
        dut.load_buffer.value = buffer
        for index, (xs, ys) in enumerate(zip(x, y)):
            await FallingEdge(dut.clk)
            dut.load_valid.value = 1
            dut.load_addr.value = index
            dut.load_ref.value = pack_iq(xs)
            dut.load_obs.value = pack_iq(ys)
        await FallingEdge(dut.clk)
        dut.load_valid.value = 0

    async def start(self, settings, length, buffer, branch=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.settings.value = pack_settings(settings, branch, DECOY_LAG)
        dut.start.value = pack_start(length // 2, buffer, branch=branch)
        await FallingEdge(dut.clk)
        dut.start.value = 0
        # The unit must hold its own copy of the settings
        dut.settings.value = 0

    async def cancel(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.start.value = pack_start(0, start=0, cancel=1)
        await FallingEdge(dut.clk)
        dut.start.value = 0

    async def wait_done(self):
        """Return the outcome and the clocks from start to done, leaving the clock after done current."""
        dut = self.dut
        clocks = 1
        while True:
            done = int(dut.done.value)
            if done >> 4:
                return done & 0xF, clocks
            await FallingEdge(dut.clk)
            clocks += 1
            assert clocks < TIMEOUT, "no done"

    async def align(self, settings, x, y, buffer=0, load=True, branch=0):
        if load:
            await self.load(x, y, buffer)
        await self.start(settings, len(x), buffer, branch)
        outcome, clocks = await self.wait_done()
        seen = unpack_result(int(self.dut.result.value))
        return outcome, clocks, seen

    async def passes(self, count, gap, usable):
        """Play the accumulator for count passes, return the stream of the first pass."""
        dut = self.dut
        dut.passes.value = count
        dut.request_gap.value = gap
        dut.go.value = 1
        await FallingEdge(dut.clk)
        dut.go.value = 0
        for _ in range(count * (usable + 40) + 100):
            await FallingEdge(dut.clk)
            if int(dut.passes_done.value) == count:
                break
        done = int(dut.passes_done.value)
        assert done == count, f"{done} of {count} passes finished"
        assert int(dut.gaps.value) == 0, f"{int(dut.gaps.value)} gaps in the stream"
        assert int(dut.mismatches.value) == 0, f"{int(dut.mismatches.value)} samples differ between passes"
        assert int(dut.samples.value) == usable, f"{int(dut.samples.value)} samples, expected {usable}"
        wait = int(dut.longest_wait.value)
        assert 1 <= wait <= MAX_WAIT, f"first sample {wait} clocks after the request"
        x = []
        e = []
        for index in range(usable):
            dut.peek_addr.value = index
            await FallingEdge(dut.clk)
            x.append(unpack_iq(int(dut.peek_x.value)))
            e.append(unpack_error(int(dut.peek_e.value)))
        return np.array(x), np.array(e), wait

    async def align_against_model(self, label, settings, x, y, expected, mismatches, branch=0):
        """Align one capture, add a line to mismatches if the result differs from the model, and return it."""
        outcome, clocks, seen = await self.align(settings, x, y, branch=branch)
        if outcome != expected.outcome or seen != model_result(expected):
            mismatches.append(f"{label}: outcome {outcome}, result {seen}, model {expected.outcome}, "
                              f"{model_result(expected)}")
            self.dut._log.error("%s: differs from the model", label)
        return outcome, clocks, seen, found_from_unit(outcome, seen)

    def check_result(self, label, outcome, seen, expected):
        want = model_result(expected)
        assert outcome == expected.outcome, \
            f"{label}: outcome {outcome} ({engine.OUTCOME_NAMES.get(outcome)}), model {expected.outcome}"
        assert seen == want, f"{label}: result {seen}, model {want}"


def fp_value(word):
    return float(np.array(word, dtype=np.uint32).view(np.float32))


def found_from_unit(outcome, seen):
    """Alignment result read from the unit, in the units of the tolerances."""
    inverse = complex(fp_value(seen["inv_gain_re"]), fp_value(seen["inv_gain_im"]))
    return Found(outcome, seen["delay_eighths"], inverse, seen["gi"], seen["gq"], seen["shift"])
