"""Drive and capture the two CFR stages of the testbench top."""

from pathlib import Path

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model.cfr_cancel import PeakRecord, StageBus
from model.config import NUM_CARRIERS, NUM_GROUPS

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


def spill_of(bus):
    return getattr(bus, "spill", None)


BUS_WIDTHS = ([16] * 8 + [16] * 8 + [16] * 8 + [32] * 4 + [4, 4] + [18] * 16 + [CHARGE_W] * NUM_CARRIERS
              + [CHARGE_W] * NUM_CARRIERS)


CANCEL_SHIFT = 2 * CHARGE_W * NUM_CARRIERS


def bus_fields(bus, clocks):
    """(values, width) of every field of the stage bus, most significant first, as arrays over clocks.

    Clocks past the end of the bus are zero.
    """
    count = min(clocks, len(bus))

    def column(values):
        out = np.zeros(clocks, np.int64)
        out[:count] = np.asarray(values)[:count]
        return out

    fields = []
    for xi, xq in ((bus.rxi, bus.rxq), (bus.rx0i, bus.rx0q), (bus.xi, bus.xq), (bus.x0i, bus.x0q)):
        for slot in (1, 0):
            fields += [(column(xq[:, slot]), 16), (column(xi[:, slot]), 16)]
    for carrier in reversed(range(NUM_CARRIERS)):
        for slot in (1, 0):
            fields.append((column(bus.phase[:, carrier, slot]), 16))
    for carrier in reversed(range(NUM_CARRIERS)):
        fields.append((column(bus.energy[:, carrier]), 32))
    for flags in (bus.enable, bus.group):
        fields.append((sum((column(flags[:, carrier]) & 1) << carrier for carrier in range(NUM_CARRIERS)), 4))
    for carrier in reversed(range(NUM_CARRIERS)):
        for slot in (1, 0):
            fields += [(column(bus.cq[:, carrier, slot]), 18), (column(bus.ci[:, carrier, slot]), 18)]
    for carrier in reversed(range(NUM_CARRIERS)):
        fields.append((column(bus.charge[:, carrier]), CHARGE_W))
    spill = spill_of(bus)
    for carrier in reversed(range(NUM_CARRIERS)):
        fields.append((np.zeros(clocks, np.int64) if spill is None else column(spill[:, carrier]), CHARGE_W))
    return fields


def pack_words(fields, clocks, chunk=4096):
    """Python integers of the fields of every clock, packed as pack() does, built a chunk of clocks at a time."""
    total = sum(width for _, width in fields)
    pad = -total % 8
    size = (total + pad) // 8
    words = []
    for start in range(0, clocks, chunk):
        end = min(start + chunk, clocks)
        bits = [np.zeros((end - start, pad), np.uint8)]
        for values, width in fields:
            shifts = np.arange(width - 1, -1, -1, dtype=np.int64)
            bits.append(((values[start:end, None] >> shifts) & 1).astype(np.uint8))
        raw = np.packbits(np.concatenate(bits, axis=1), axis=1).tobytes()
        words += [int.from_bytes(raw[k:k + size], "big") for k in range(0, len(raw), size)]
    return words


def bus_words(bus, clocks):
    """Packed stage bus input of every clock from 0 to clocks - 1."""
    return pack_words(bus_fields(bus, clocks), clocks)


def unpack_columns(words, widths):
    """Fields of every word as unpack() gives them, one int64 column per field."""
    total = sum(widths)
    size = (total + 7) // 8
    mask = (1 << total) - 1
    raw = b"".join((word & mask).to_bytes(size, "big") for word in words)
    bits = np.unpackbits(np.frombuffer(raw, np.uint8).reshape(len(words), size), axis=1)[:, 8 * size - total:]
    columns = []
    offset = 0
    for width in widths:
        weights = np.left_shift(1, np.arange(width - 1, -1, -1, dtype=np.int64))
        columns.append(bits[:, offset:offset + width].astype(np.int64) @ weights)
        offset += width
    return columns


def signed_array(values, width):
    return np.where(values >> (width - 1), values - (1 << width), values)


def store_buses(target, words):
    """Store the bus fields of the k-th word in clock k of target."""
    columns = iter(unpack_columns(words, BUS_WIDTHS))
    count = len(words)
    for xi, xq in ((target.rxi, target.rxq), (target.rx0i, target.rx0q), (target.xi, target.xq),
                   (target.x0i, target.x0q)):
        for slot in (1, 0):
            xq[:count, slot] = signed_array(next(columns), 16)
            xi[:count, slot] = signed_array(next(columns), 16)
    for carrier in reversed(range(NUM_CARRIERS)):
        for slot in (1, 0):
            target.phase[:count, carrier, slot] = next(columns)
    for carrier in reversed(range(NUM_CARRIERS)):
        target.energy[:count, carrier] = next(columns)
    enable, group = next(columns), next(columns)
    for carrier in range(NUM_CARRIERS):
        target.enable[:count, carrier] = (enable >> carrier) & 1
        target.group[:count, carrier] = (group >> carrier) & 1
    for carrier in reversed(range(NUM_CARRIERS)):
        for slot in (1, 0):
            target.cq[:count, carrier, slot] = signed_array(next(columns), 18)
            target.ci[:count, carrier, slot] = signed_array(next(columns), 18)
    for carrier in reversed(range(NUM_CARRIERS)):
        target.charge[:count, carrier] = next(columns)
    spill = spill_of(target)
    for carrier in reversed(range(NUM_CARRIERS)):
        values = next(columns)
        if spill is not None:
            spill[:count, carrier] = values


def store_cancels(target, words):
    """Store the cancellation fields of the k-th word in clock k of target."""
    cancel = [word >> CANCEL_SHIFT for word in words]
    columns = iter(reversed(unpack_columns(cancel, [18] * (4 * NUM_CARRIERS))))
    for carrier in range(NUM_CARRIERS):
        for slot in (0, 1):
            target.ci[:len(words), carrier, slot] = signed_array(next(columns), 18)
            target.cq[:len(words), carrier, slot] = signed_array(next(columns), 18)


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

        # Pack the inputs of every clock ahead of the run
        stage_words = bus_words(inputs, clocks)
        peak_words = [{clock: peak_word(peak) for clock, peak in stage_peaks.items()} for stage_peaks in peaks]
        clear_words = [0] * clocks
        if clear is not None:
            clear_words[:min(clocks, len(clear))] = [int(value) for value in clear[:clocks]]

        # Keep the raw output words and decode them after the run
        out_words, middle_words, event_words = [], [], []
        edge = FallingEdge(dut.clk)
        out_port, middle_port, events_port = dut.out, dut.middle, dut.events
        stage_port, clear_port, table_port = dut.stage_in, dut.clear, dut.table_req
        inject = list(self.inject)

        # Write an input only when it changes, because each write of the wide stage bus is slow
        stage_word = clear_word = table_word = None
        inject_words = [None] * len(inject)

        for clock in range(clocks):
            await edge
            if clock == 0:
                dut.rst_n.value = 1
            out_words.append(int(out_port.value))
            if not cancel_only:
                middle_words.append(int(middle_port.value))
            event_words.append(int(events_port.value))
            if stage_words[clock] != stage_word:
                stage_word = stage_words[clock]
                stage_port.value = stage_word
            if clear_words[clock] != clear_word:
                clear_word = clear_words[clock]
                clear_port.value = clear_word
            for stage, handle in enumerate(inject):
                word = peak_words[stage].get(clock, 0)
                if word != inject_words[stage]:
                    inject_words[stage] = word
                    handle.value = word
            if not inject:
                self.capture_records(clock)
            if clock in cfg_writes:
                dut.stage_cfg_0.value, dut.stage_cfg_1.value = cfg_writes[clock]
            if clock in table_writes:
                address, value = table_writes[clock]
                word = table_request(1, 1, address, value)
            else:
                word = 0
            if word != table_word:
                table_word = word
                table_port.value = word
            if log is not None and clock % (every or (20000 if cancel_only else 1000)) == 0:
                log.info("clock %d of %d", clock, clocks)

        # Decode the outputs
        if cancel_only:
            store_cancels(out, out_words)
        else:
            store_buses(middle, middle_words)
            store_buses(out, out_words)

        # Split the event words, the drops of stages 0 and 1 below their refusals
        words = np.array(event_words, np.int64)
        for stage in range(2):
            for group in range(NUM_GROUPS):
                drops[stage, :, group] = (words >> (stage * NUM_GROUPS + group)) & 1
            for carrier in range(NUM_CARRIERS):
                refusals[stage, :, carrier] = (words >> (2 * NUM_GROUPS + stage * NUM_CARRIERS + carrier)) & 1
        return middle, out, drops, refusals
