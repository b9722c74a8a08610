"""Drive and capture the two CFR stages of the testbench top."""

from pathlib import Path

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model.cfr_cancel import PeakRecord, StageBus
from model.config import NUM_CARRIERS

CHARGE_W = 42

CLOCK_PS = 2712
HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]


def stage_sources(detector=False):
    """Sources of the stage testbench, with the real peak detector or the record injector."""
    from common.sim import read_filelist
    sources = read_filelist("rtl/common.f")
    sources += [ROOT / "rtl/combiner/sdf_comb_table_pkg.sv", ROOT / "rtl/combiner/sdf_sincos.sv"]
    if detector:
        sources += read_filelist("rtl/cfr_peak.f")
    else:
        sources += [path for path in read_filelist("rtl/cfr_peak.f") if path.name != "sdf_cfr_peak_detect.sv"]
    sources += read_filelist("rtl/cfr.f")
    if not detector:
        sources.append(HERE / "sdf_cfr_peak_inject.sv")
    sources.append(HERE / "sdf_cfr_tb.sv")
    return sources


def pack(fields):
    """Pack (value, width) pairs, most significant first."""
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def unpack(word, widths):
    """Split a word into signed-agnostic fields, most significant first."""
    values = []
    for width in reversed(widths):
        values.append(word & ((1 << width) - 1))
        word >>= width
    return list(reversed(values))


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def stage_cfg_word(threshold=0xFFFF, pulse_len=8, share=0x8000, leak_shift=10, guaranteed=(4, 4)):
    return pack([(threshold, 16), (pulse_len, 5), (share, 16), (leak_shift, 5),
                 (guaranteed[1], 4), (guaranteed[0], 4)])


def carrier_cfg_word(carriers):
    """carriers: list of CarrierConfig, carrier 0 first."""
    fields = []
    for carrier in reversed(carriers):
        fields += [(0, 1), (0, 1), (0x4000, 16), (0, 32), (carrier.evm_budget, 16),
                   (carrier.cfr_weight, 16), (carrier.pulse_energy, 16), (0xA, 4)]
    return pack(fields)


def peak_word(peak):
    if peak is None:
        return 0
    (i0, q0), (i1, q1) = peak.alpha
    return pack([(1, 1), (peak.slot, 1), (peak.owner, 1), (q1, 18), (i1, 18), (q0, 18), (i0, 18)])


def bus_word(inputs, u):
    if u < 0 or u >= len(inputs):
        return 0
    fields = []
    for xi, xq in ((inputs.rxi, inputs.rxq), (inputs.rx0i, inputs.rx0q), (inputs.xi, inputs.xq),
                   (inputs.x0i, inputs.x0q)):
        for slot in (1, 0):
            fields += [(xq[u][slot], 16), (xi[u][slot], 16)]
    for carrier in reversed(range(NUM_CARRIERS)):
        for slot in (1, 0):
            fields.append((inputs.phase[u][carrier][slot], 16))
    for carrier in reversed(range(NUM_CARRIERS)):
        fields.append((inputs.energy[u][carrier], 32))
    fields.append((pack([(inputs.enable[u][c], 1) for c in reversed(range(NUM_CARRIERS))]), 4))
    fields.append((pack([(inputs.group[u][c], 1) for c in reversed(range(NUM_CARRIERS))]), 4))
    for carrier in reversed(range(NUM_CARRIERS)):
        for slot in (1, 0):
            fields += [(inputs.cq[u][carrier][slot], 18), (inputs.ci[u][carrier][slot], 18)]
    for carrier in reversed(range(NUM_CARRIERS)):
        fields.append((inputs.charge[u][carrier], CHARGE_W))
    spill = spill_of(inputs)
    for carrier in reversed(range(NUM_CARRIERS)):
        fields.append((0 if spill is None else spill[u][carrier], CHARGE_W))
    return pack(fields)


def spill_of(bus):
    return getattr(bus, "spill", None)


BUS_WIDTHS = ([16] * 8 + [16] * 8 + [16] * 8 + [32] * 4 + [4, 4] + [18] * 16 + [CHARGE_W] * NUM_CARRIERS
              + [CHARGE_W] * NUM_CARRIERS)


def store_bus(target, clock, word):
    values = unpack(word, BUS_WIDTHS)
    index = 0
    for xi, xq in ((target.rxi, target.rxq), (target.rx0i, target.rx0q), (target.xi, target.xq),
                   (target.x0i, target.x0q)):
        for slot in (1, 0):
            xq[clock][slot] = signed(values[index], 16)
            xi[clock][slot] = signed(values[index + 1], 16)
            index += 2
    for carrier in reversed(range(NUM_CARRIERS)):
        for slot in (1, 0):
            target.phase[clock][carrier][slot] = values[index]
            index += 1
    for carrier in reversed(range(NUM_CARRIERS)):
        target.energy[clock][carrier] = values[index]
        index += 1
    for carrier in range(NUM_CARRIERS):
        target.enable[clock][carrier] = (values[index] >> carrier) & 1
        target.group[clock][carrier] = (values[index + 1] >> carrier) & 1
    index += 2
    for carrier in reversed(range(NUM_CARRIERS)):
        for slot in (1, 0):
            target.cq[clock][carrier][slot] = signed(values[index], 18)
            target.ci[clock][carrier][slot] = signed(values[index + 1], 18)
            index += 2
    for carrier in reversed(range(NUM_CARRIERS)):
        target.charge[clock][carrier] = values[index]
        index += 1
    spill = spill_of(target)
    for carrier in reversed(range(NUM_CARRIERS)):
        if spill is not None:
            spill[clock][carrier] = values[index]
        index += 1


CANCEL_SHIFT = 2 * CHARGE_W * NUM_CARRIERS


def store_cancel(target, clock, word):
    """Keep only the cancellation fields of a bus word."""
    word >>= CANCEL_SHIFT
    for carrier in range(NUM_CARRIERS):
        for slot in (0, 1):
            target.ci[clock][carrier][slot] = signed(word & 0x3FFFF, 18)
            target.cq[clock][carrier][slot] = signed((word >> 18) & 0x3FFFF, 18)
            word >>= 36


def table_request(valid=0, write=0, addr=0, wdata=0):
    return pack([(valid, 1), (write, 1), (addr, 16), (wdata, 32)])


def spill_word(spill_table=None):
    """Spill table of the branch, (eta, xi) of carrier c into carrier d at the position of [c][d]."""
    fields = []
    for source in reversed(range(NUM_CARRIERS)):
        for target in reversed(range(NUM_CARRIERS)):
            eta, xi = (0, 0) if spill_table is None or source == target else spill_table[source][target]
            fields += [(xi, 16), (eta, 16)]
    return pack(fields)


class Bench:
    def __init__(self, dut, injected=True):
        self.dut = dut
        self.inject = []
        if injected:
            self.inject = [dut.u_stage_0.u_peak_detect.inject, dut.u_stage_1.u_peak_detect.inject]
        self.records = [[], []]

    async def start(self, stage_cfgs, carriers, table, reset_clocks=8, spill_table=None, spill_stale=0):
        """Reset with the given settings and load the pulse table during reset.

        Reset is released at the start of the next run(), so clock 0 is the first clock out of reset.
        """
        dut = self.dut
        dut.rst_n.value = 0
        dut.clear.value = 0
        dut.stage_in.value = 0
        dut.table_req.value = 0
        dut.stage_cfg_0.value = stage_cfgs[0]
        dut.stage_cfg_1.value = stage_cfgs[1]
        dut.carrier_cfg.value = carrier_cfg_word(carriers)
        dut.spill_table.value = spill_word(spill_table)
        dut.spill_stale.value = spill_stale
        for handle in self.inject:
            handle.value = 0
        await Timer(1, unit="ns")
        if not getattr(self, "clock_started", False):
            Clock(dut.clk, CLOCK_PS, unit="ps").start()
            self.clock_started = True
        await ClockCycles(dut.clk, reset_clocks)
        await self.load_table(table)

    async def load_table(self, table):
        dut = self.dut
        for carrier in range(NUM_CARRIERS):
            for entry in range(32):
                await FallingEdge(dut.clk)
                dut.table_req.value = table_request(1, 1, (carrier << 5) | entry, table[carrier][entry])
        await FallingEdge(dut.clk)
        dut.table_req.value = 0

    def capture_records(self, clock):
        """Keep the peak records of the detectors, which are valid in this clock."""
        for stage, instance in enumerate((self.dut.u_stage_0, self.dut.u_stage_1)):
            word = int(instance.peak.value)
            valid, slot, owner, q1, i1, q0, i0 = unpack(word, [1, 1, 1, 18, 18, 18, 18])
            if valid:
                self.records[stage].append(PeakRecord(clock=clock, slot=slot, owner=owner,
                                                alpha=((signed(i0, 18), signed(q0, 18)),
                                                       (signed(i1, 18), signed(q1, 18)))))

    async def run(self, inputs, peaks, clocks, clear=None, table_writes=None, log=None, cancel_only=False,
                  cfg_writes=None, every=None):
        """Drive `clocks` clocks from clock 0 and capture both stage outputs.

        peaks: two dicts clock -> PeakRecord. table_writes: dict clock -> (address, value).
        cfg_writes: dict clock -> (stage 0 word, stage 1 word), driven from that clock on.
        every: clocks between progress lines, 20,000 with cancel_only and 1,000 otherwise by default.
        cancel_only keeps only the cancellation of stage 1, which long runs need.
        """
        dut = self.dut
        middle = StageBus.zeros(clocks)
        out = StageBus.zeros(clocks)
        drops = np.zeros((2, clocks, 2), np.int64)
        refusals = np.zeros((2, clocks, NUM_CARRIERS), np.int64)
        table_writes = table_writes or {}
        cfg_writes = cfg_writes or {}
        for clock in range(clocks):
            await FallingEdge(dut.clk)
            if clock == 0:
                dut.rst_n.value = 1
            if cancel_only:
                store_cancel(out, clock, int(dut.out.value))
            else:
                store_bus(middle, clock, int(dut.middle.value))
                store_bus(out, clock, int(dut.out.value))
            drop_words = (int(dut.peak_drop_0.value), int(dut.peak_drop_1.value))
            refusal_words = (int(dut.budget_refusal_0.value), int(dut.budget_refusal_1.value))
            for stage in range(2):
                for group in range(2):
                    drops[stage][clock][group] = (drop_words[stage] >> group) & 1
                for carrier in range(NUM_CARRIERS):
                    refusals[stage][clock][carrier] = (refusal_words[stage] >> carrier) & 1
            dut.stage_in.value = bus_word(inputs, clock)
            dut.clear.value = int(clear[clock]) if clear is not None and clock < len(clear) else 0
            for stage, handle in enumerate(self.inject):
                handle.value = peak_word(peaks[stage].get(clock))
            if not self.inject:
                self.capture_records(clock)
            if clock in cfg_writes:
                dut.stage_cfg_0.value, dut.stage_cfg_1.value = cfg_writes[clock]
            if clock in table_writes:
                address, value = table_writes[clock]
                dut.table_req.value = table_request(1, 1, address, value)
            else:
                dut.table_req.value = 0
            if log is not None and clock % (every or (20000 if cancel_only else 1000)) == 0:
                log.info("clock %d of %d", clock, clocks)
        return middle, out, drops, refusals
