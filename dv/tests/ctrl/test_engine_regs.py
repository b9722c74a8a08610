"""Engine registers, coefficient and capture windows of the register file (sdf_ctrl_regs)."""

import random
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import layout as L
from apb import HOST_PROT
from ctrl_bench import H, Bench, branch_reg
from header import MAX_BASIS, register_instances

NB = 4
REG_WAIT = 4
MEM_WAIT = 5
ALL_ONES = 0xFFFF_FFFF
BUILD = H.SDF_ENG_BR_CMD_BUILD_MASK
REFUSED_PROTS = [prot for prot in range(8) if prot & 0b011 != HOST_PROT]

UNMAPPED = [0x0802C, 0x0805C, 0x08064, 0x080FC, H.SDF_ENG_BASE + H.SDF_ENG_BASIS(MAX_BASIS),
            H.SDF_ENG_BASE + H.SDF_ENG_BASIS(39), 0x081FC, 0x08200, 0x083FC, 0x08800, 0x08FFC,
            0x09000, 0x0A000, 0x0BFFC, 0x0D000, 0x0DFFC]
UNMAPPED += [H.SDF_ENG_BRANCH_BASE(b) + offset for b in range(NB) for offset in (0x38, 0x80, 0xFC)]


def engine_reg(branch, offset):
    return H.SDF_ENG_BRANCH_BASE(branch) + offset


def settings_reg(offset):
    return H.SDF_ENG_BASE + offset


class Watch:
    """Records build strobes, capture commands, window requests and settings clock by clock."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.builds = []
        self.cap_ctrl = []
        self.clock = 0
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.clock += 1
            builds = int(self.dut.build_request.value)
            if builds:
                self.builds.append((self.clock, builds))
            cap_ctrl = L.ENG_CMD.get(int(self.dut.eng_cmd.value), "cap_ctrl")
            if L.CAP_CTRL.get(cap_ctrl, "consume") or L.CAP_CTRL.get(cap_ctrl, "retire"):
                self.cap_ctrl.append((self.clock, cap_ctrl))

    def settings(self):
        return (int(self.dut.eng_cfg.value), int(self.dut.sched_cfg.value), int(self.dut.cap_cfg.value))

    def mark(self):
        return (len(self.builds), len(self.cap_ctrl), len(self.bench.coef.log), len(self.bench.capture.log),
                self.settings())

    def changes(self, mark):
        builds, cap_ctrl, coef, capture, settings = mark
        found = []
        if len(self.builds) != builds:
            found.append(f"build strobes {self.builds[builds:]}")
        if len(self.cap_ctrl) != cap_ctrl:
            found.append(f"capture commands {self.cap_ctrl[cap_ctrl:]}")
        if len(self.bench.coef.log) != coef:
            found.append(f"coefficient requests {self.bench.coef.log[coef:]}")
        if len(self.bench.capture.log) != capture:
            found.append(f"capture requests {self.bench.capture.log[capture:]}")
        if self.settings() != settings:
            found.append("engine settings changed")
        return found


async def start(dut):
    bench = Bench(dut)
    await bench.start()
    bench.watch = Watch(bench)
    for name, layout in (("eng_cfg", L.ENG_CFG), ("sched_cfg", L.SCHED_CFG), ("cap_cfg", L.CAP_CFG),
                         ("eng_cmd", L.ENG_CMD), ("readback", L.ENG_BRANCH_STAT),
                         ("coef_state", L.COEF_STATE), ("cap_stat", L.CAP_STAT),
                         ("slot_stat", L.ENG_SLOT_STAT), ("eng_branch_evt", L.ENG_BRANCH_EVT),
                         ("slot_ok", L.SLOT_OK), ("slot_copy", L.SLOT_COPY), ("slot_end", L.SLOT_END)):
        count = NB if name in ("readback", "coef_state", "eng_branch_evt", "slot_ok", "slot_copy", "slot_end") else 1
        width = len(getattr(dut, name))
        assert width == layout.width * count, f"{name}: {width} bits, layout {layout.width * count}"
    return bench


async def refused(bench, addr, write, data=0, strb=0xF, prot=HOST_PROT, on_clock=None):
    """Run a transfer that the register file must refuse, and check that it changed nothing."""
    mark = bench.watch.mark()
    result = await bench.apb.transfer(addr, write, data, strb, prot, on_clock)
    await ClockCycles(bench.dut.clk, 2)
    label = f"{'write' if write else 'read'} {addr:#07x} strb {strb:04b} pprot {prot:03b}"
    assert result.error and result.data == 0, f"{label}: {result}"
    assert result.wait_states == REG_WAIT, f"{label}: {result.wait_states} wait states"
    changes = bench.watch.changes(mark)
    assert not changes, f"{label}: {changes}"


@cocotb.test()
async def engine_map(dut):
    """Reset values, access types and writable bits of every engine register, and the unmapped words around them."""
    bench = await start(dut)
    registers = [reg for reg in register_instances(H, NB) if reg.scope in ("engine", "engine_branch")]
    dut._log.info(f"{len(registers)} engine register instances in the header")
    failures = []
    for reg in registers:
        addr = reg.address(H)
        result = await bench.apb.read(addr)
        expected = 0 if reg.access == "WO" else reg.reset
        if result.error or (expected is not None and result.data != expected):
            failures.append(f"{reg.label}: reset read {result}, header {expected}")
        if reg.access == "RW":
            for value, want in ((ALL_ONES, reg.writable), (0, 0)):
                await bench.write(addr, value)
                seen = await bench.read(addr)
                if seen != want:
                    failures.append(f"{reg.label}: wrote {value:#x}, read {seen:#x}, mask {want:#x}")
            await bench.write(addr, reg.reset)
        elif reg.access == "RO" and expected is not None:
            await bench.write(addr, ~expected & ALL_ONES)
            if await bench.read(addr) != expected:
                failures.append(f"{reg.label}: read-only register took a write")
    dut._log.info("reset values and writable bits checked")

    for addr in UNMAPPED:
        await refused(bench, addr, False)
        await refused(bench, addr, True, ALL_ONES)
    dut._log.info(f"{len(UNMAPPED)} unmapped engine words refused on read and write")
    for failure in failures:
        dut._log.error(failure)
    assert not failures


@cocotb.test()
async def settings_reach_units(dut):
    """Every engine setting reaches its field of eng_cfg, sched_cfg or cap_cfg."""
    bench = await start(dut)
    eng = int(dut.eng_cfg.value)
    for t in range(40):
        entry = L.BASIS_TERM.put(0, "term", H.SDF_ENG_BASIS_RESET(t) & 0xF) if t < MAX_BASIS else 0
        entry = L.BASIS_TERM.put(entry, "power", H.SDF_ENG_BASIS_RESET(t) >> 4) if t < MAX_BASIS else 0
        assert L.ENG_CFG.get(eng, f"basis[{t}]") == entry, f"basis {t} after reset"
    sched = int(dut.sched_cfg.value)
    assert [L.SCHED_CFG.get(sched, f"weight[{b}]") for b in range(NB)] == [1] * NB
    assert L.CAP_CFG.get(int(dut.cap_cfg.value), "capture_words") == 4096

    rng = random.Random(31)
    checks = [(H.SDF_ENG_BASIS_COUNT, 0, "eng", "basis_count", 6), (H.SDF_ENG_LAG, 0, "eng", "lag_first", 8),
              (H.SDF_ENG_LAG, 8, "eng", "lag_blocks", 4), (H.SDF_ENG_QUALITY, 0, "eng", "quality", 16),
              (H.SDF_ENG_DIAG_FLOOR, 0, "eng", "diag_floor_log2", 6), (H.SDF_ENG_LAMBDA, 0, "eng", "lambda", 32),
              (H.SDF_ENG_MU, 0, "eng", "mu", 32), (H.SDF_ENG_PIVOT, 0, "eng", "pivot_fraction", 32),
              (H.SDF_ENG_STEP_LIMIT, 0, "eng", "step_limit", 32),
              (H.SDF_ENG_ERR_RATIO, 0, "eng", "error_ratio", 32),
              (H.SDF_ENG_SLOT_LEN, 0, "sched", "slot_len", 20), (H.SDF_ENG_SETTLE, 0, "sched", "settle", 16),
              (H.SDF_ENG_BOUND, 0, "sched", "bound", 4), (H.SDF_ENG_CLIP, 0, "cap", "clip_level", 16),
              (H.SDF_ENG_CLIP, 16, "cap", "clip_limit", 16), (H.SDF_ENG_REF_FLOOR, 0, "cap", "ref_floor", 32),
              (H.SDF_ENG_OBS_FLOOR, 0, "cap", "obs_floor", 32), (H.SDF_ENG_CAP_HOLD, 0, "cap", "hold", 1)]
    checks += [(H.SDF_ENG_BASIS(t), 0, "basis", t, 4) for t in range(MAX_BASIS)]
    outputs = {"eng": ("eng_cfg", L.ENG_CFG), "sched": ("sched_cfg", L.SCHED_CFG), "cap": ("cap_cfg", L.CAP_CFG)}
    for offset, shift, unit, field, width in checks:
        value = rng.getrandbits(width) | 1
        current = await bench.read(settings_reg(offset))
        mask = ((1 << width) - 1) << shift
        await bench.write(settings_reg(offset), (current & ~mask) | (value << shift))
        if unit == "basis":
            entry = L.ENG_CFG.get(int(dut.eng_cfg.value), f"basis[{field}]")
            assert L.BASIS_TERM.get(entry, "term") == value, f"basis {field}"
            continue
        name, layout = outputs[unit]
        assert layout.get(int(getattr(dut, name).value), field) == value, f"{name}.{field}"
    for part, offset in (("re", H.SDF_ENG_GAIN_RE), ("im", H.SDF_ENG_GAIN_IM)):
        value = rng.getrandbits(32)
        await bench.write(settings_reg(offset), value)
        assert L.CFP32.get(L.ENG_CFG.get(int(dut.eng_cfg.value), "gain_target"), part) == value
    dut._log.info(f"{len(checks) + 2} settings reach their unit fields")

    dut._log.info("branch enables and weights")
    for branch in range(NB):
        await bench.write(engine_reg(branch, H.SDF_ENG_BR_CTRL), ((branch + 5) << 4) | (branch & 1))
    sched = int(dut.sched_cfg.value)
    assert [L.SCHED_CFG.get(sched, f"enable[{b}]") for b in range(NB)] == [0, 1, 0, 1]
    assert [L.SCHED_CFG.get(sched, f"weight[{b}]") for b in range(NB)] == [5, 6, 7, 8]

    dut._log.info("capture length in words, zero for a length the capture cannot take")
    for length, words in ((8192, 4096), (1024, 512), (2048, 1024), (4000, 2000), (1022, 0), (1025, 0),
                          (8191, 0), (8194, 0), (16382, 0), (0, 0)):
        await bench.write(settings_reg(H.SDF_ENG_CAP_LEN), length)
        seen = L.CAP_CFG.get(int(dut.cap_cfg.value), "capture_words")
        dut._log.info(f"ENG_CAP_LEN {length}: {seen} words")
        assert seen == words, f"length {length}: {seen} words"


def random_field(rng, layout, names):
    value = 0
    for name in names:
        value = layout.put(value, name, rng.getrandbits(layout.widths[name]))
    return value


@cocotb.test()
async def readback_registers(dut):
    """Readback, status and slot registers show the fields of the sequencer and solver inputs."""
    bench = await start(dut)
    rng = random.Random(5)
    for round_index in range(3):
        for branch in range(NB):
            for field in ("outcome", "outcome_count", "x_energy", "e_energy", "normalized_error", "build_busy"):
                bench.set_engine("readback", field, rng.getrandbits(L.ENG_BRANCH_STAT.widths[field]), branch)
            align = random_field(rng, L.ALIGN_RESULT, L.ALIGN_RESULT.widths)
            bench.set_engine("readback", "align", align, branch)
            bench.set_engine("readback", "coef", random_field(rng, L.COEF_STATE, L.COEF_STATE.widths), branch)
            for field in L.COEF_STATE.widths:
                bench.set_engine("coef_state", field, rng.getrandbits(L.COEF_STATE.widths[field]), branch)
        for field in L.CAP_STAT.widths:
            bench.set_engine("cap_stat", field, rng.getrandbits(L.CAP_STAT.widths[field]))
        for field in L.ENG_SLOT_STAT.widths:
            bench.set_engine("slot_stat", field, rng.getrandbits(L.ENG_SLOT_STAT.widths[field]))
        await ClockCycles(dut.clk, 1)

        for branch in range(NB):
            stat = L.element(bench.engine["readback"], branch, L.ENG_BRANCH_STAT)
            coef = L.element(bench.engine["coef_state"], branch, L.COEF_STATE)
            align = L.ENG_BRANCH_STAT.get(stat, "align")
            x_energy = L.ENG_BRANCH_STAT.get(stat, "x_energy")
            e_energy = L.ENG_BRANCH_STAT.get(stat, "e_energy")
            expected = {
                H.SDF_ENG_BR_STATUS: (L.COEF_STATE.get(coef, "coef_valid")
                                      | L.COEF_STATE.get(coef, "previous_valid") << 1
                                      | L.COEF_STATE.get(coef, "compare_pending") << 2
                                      | L.ENG_BRANCH_STAT.get(stat, "build_busy") << 3
                                      | L.COEF_STATE.get(coef, "current_half") << 4),
                H.SDF_ENG_BR_OUTCOME: (L.ENG_BRANCH_STAT.get(stat, "outcome")
                                       | L.ENG_BRANCH_STAT.get(stat, "clamped") << 4
                                       | L.ENG_BRANCH_STAT.get(stat, "outcome_count") << 16),
                H.SDF_ENG_BR_DELAY: (L.ALIGN_RESULT.get(align, "delay_eighths")
                                     | L.ALIGN_RESULT.get(align, "envelope_lag") << 16
                                     | L.ALIGN_RESULT.get(align, "held") << 30
                                     | L.ALIGN_RESULT.get(align, "ambiguous") << 31),
                H.SDF_ENG_BR_INV_GAIN_RE: L.ALIGN_RESULT.get(align, "inv_gain_re"),
                H.SDF_ENG_BR_INV_GAIN_IM: L.ALIGN_RESULT.get(align, "inv_gain_im"),
                H.SDF_ENG_BR_X_ENERGY_LO: x_energy & ALL_ONES,
                H.SDF_ENG_BR_X_ENERGY_HI: x_energy >> 32,
                H.SDF_ENG_BR_E_ENERGY_LO: e_energy & ALL_ONES,
                H.SDF_ENG_BR_E_ENERGY_HI: e_energy >> 32,
                H.SDF_ENG_BR_NERR: L.ENG_BRANCH_STAT.get(stat, "normalized_error"),
                H.SDF_ENG_BR_NERR_REF: L.COEF_STATE.get(coef, "error_ref"),
            }
            for offset, value in expected.items():
                seen = await bench.read(engine_reg(branch, offset))
                assert seen == value, f"branch {branch} offset {offset:#x}: {seen:#x}, expected {value:#x}"
        cap = bench.engine["cap_stat"]
        expected = (L.CAP_STAT.get(cap, "state[0]") | L.CAP_STAT.get(cap, "state[1]") << 4
                    | L.CAP_STAT.get(cap, "branch[0]") << 8 | L.CAP_STAT.get(cap, "branch[1]") << 12)
        assert await bench.read(settings_reg(H.SDF_ENG_CAP_STATUS)) == expected
        slot = bench.engine["slot_stat"]
        expected = (L.ENG_SLOT_STAT.get(slot, "busy") | L.ENG_SLOT_STAT.get(slot, "branch") << 4
                    | L.ENG_SLOT_STAT.get(slot, "slot_count") << 16)
        assert await bench.read(settings_reg(H.SDF_ENG_SLOT_STATUS)) == expected
        dut._log.info(f"round {round_index}: readback of {NB} branches, capture and slot status match")


@cocotb.test()
async def build_command(dut):
    """BUILD sends one strobe in access clock 4 and is refused on ownership, C_VALID, BUILD_BUSY or SWAP_BUSY."""
    bench = await start(dut)
    for branch in range(NB):
        bench.set_engine("coef_state", "coef_valid", 1, branch)
    watch = bench.watch

    for branch in range(NB):
        seen = {}
        result = await bench.apb.write(engine_reg(branch, H.SDF_ENG_BR_CMD), BUILD,
                                       on_clock=lambda k, seen=seen: seen.__setitem__(k, int(dut.build_request.value)))
        assert not result.error
        assert seen == {1: 0, 2: 0, 3: 0, 4: 1 << branch, 5: 0}, f"branch {branch}: {seen}"
    dut._log.info("accepted builds strobe their own branch in access clock 4")

    dut._log.info("no build without the bit or its byte strobe")
    for data, strb in ((0, 0xF), (BUILD, 0b1110), (ALL_ONES & ~BUILD, 0xF)):
        mark = watch.mark()
        result = await bench.apb.write(engine_reg(1, H.SDF_ENG_BR_CMD), data, strb)
        assert not result.error and not watch.changes(mark)

    dut._log.info("refusals")
    cases = [("engine_own", lambda on: setattr_own(dut, 2, on)),
             ("C_VALID low", lambda on: bench.set_engine("coef_state", "coef_valid", 0 if on else 1, 2)),
             ("BUILD_BUSY", lambda on: bench.set_engine("readback", "build_busy", int(on), 2)),
             ("SWAP_BUSY", lambda on: bench.set_stat(2, "swap_busy", int(on)))]
    for label, drive in cases:
        drive(True)
        await refused(bench, engine_reg(2, H.SDF_ENG_BR_CMD), True, BUILD)
        await refused(bench, engine_reg(2, H.SDF_ENG_BR_CMD), True, ALL_ONES)
        mark = watch.mark()
        result = await bench.apb.write(engine_reg(3, H.SDF_ENG_BR_CMD), BUILD)
        assert not result.error and watch.builds[mark[0]:][-1][1] == 0b1000, f"{label} of branch 2 reached 3"
        drive(False)
        await ClockCycles(dut.clk, 1)
        dut._log.info(f"{label}: refused")

    dut._log.info("each refusal is sampled in access clock 3")
    for label, drive in cases:
        for clock in range(1, 6):
            def on_clock(k, clock=clock, drive=drive):
                drive(k == clock)

            mark = watch.mark()
            result = await bench.apb.write(engine_reg(2, H.SDF_ENG_BR_CMD), BUILD, on_clock=on_clock)
            drive(False)
            await ClockCycles(dut.clk, 2)
            strobes = len(watch.builds) - mark[0]
            assert result.error == (clock == 3), f"{label} in access clock {clock}: pslverr {result.error}"
            assert strobes == (0 if clock == 3 else 1), f"{label} in access clock {clock}: {strobes} strobes"
        dut._log.info(f"{label}: sampled in access clock 3 only")


def setattr_own(dut, branch, on):
    value = int(dut.engine_own.value)
    dut.engine_own.value = value | (1 << branch) if on else value & ~(1 << branch)


def cap_states(bench, state0, state1):
    bench.set_engine("cap_stat", "state[0]", state0)
    bench.set_engine("cap_stat", "state[1]", state1)


def retire(buffer):
    return L.CAP_CTRL.put(L.CAP_CTRL.put(0, "retire", 1), "buffer", buffer)


@cocotb.test()
async def capture_free(dut):
    """FREE retires a held buffer in access clock 4, waits for an idle sequencer and ignores other buffers."""
    bench = await start(dut)
    watch = bench.watch
    command = settings_reg(H.SDF_ENG_CAP_CMD)
    held, consuming = H.SDF_CAP_HELD, H.SDF_CAP_CONSUMING

    dut._log.info("the sequencer's commands pass through")
    rng = random.Random(9)
    for _ in range(20):
        value = rng.getrandbits(L.ENG_CMD.width)
        bench.engine["sequencer_cmd"] = value
        dut.sequencer_cmd.value = value
        await ClockCycles(dut.clk, 1, rising=False)
        assert int(dut.eng_cmd.value) == value
    bench.engine["sequencer_cmd"] = 0
    dut.sequencer_cmd.value = 0

    def cap_ctrl():
        return L.ENG_CMD.get(int(dut.eng_cmd.value), "cap_ctrl")

    for buffer in (0, 1):
        cap_states(bench, held if buffer == 0 else consuming, held if buffer == 1 else consuming)
        mark = len(watch.cap_ctrl)
        seen = {}
        result = await bench.apb.write(command, 1 << buffer,
                                       on_clock=lambda k, seen=seen: seen.__setitem__(k, cap_ctrl()))
        assert not result.error
        assert seen == {1: 0, 2: 0, 3: 0, 4: retire(buffer), 5: 0}, f"buffer {buffer}: {seen}"
        assert [ctrl for _, ctrl in watch.cap_ctrl[mark:]] == [retire(buffer)]
    dut._log.info("a held buffer is retired in access clock 4")

    dut._log.info("buffers that are not held stay as they are")
    for state in (H.SDF_CAP_FREE, H.SDF_CAP_FILLING, H.SDF_CAP_FULL, consuming):
        cap_states(bench, state, state)
        mark = watch.mark()
        result = await bench.apb.write(command, 0b11)
        await ClockCycles(dut.clk, 2)
        assert not result.error and not watch.changes(mark), f"state {state}"

    dut._log.info("both held buffers are freed in turn")
    cap_states(bench, held, held)
    mark = len(watch.cap_ctrl)
    await bench.apb.write(command, 0b11)
    frees = watch.cap_ctrl[mark:]
    assert [ctrl for _, ctrl in frees] == [retire(0), retire(1)] and frees[1][0] == frees[0][0] + 1, frees

    dut._log.info("a free waits while the sequencer sends buffer commands")
    consume = L.CAP_CTRL.put(0, "consume", 1)

    async def after_edge(value):
        await RisingEdge(dut.clk)
        dut.sequencer_cmd.value = value

    # Change the sequencer's command just after a rising edge, as its register would
    def on_clock(k):
        if k in (3, 4, 5):
            cocotb.start_soon(after_edge(L.ENG_CMD.put(0, "cap_ctrl", consume)))

    mark = len(watch.cap_ctrl)
    await bench.apb.write(command, 0b01, on_clock=on_clock)
    await after_edge(0)
    await ClockCycles(dut.clk, 3)
    seen = watch.cap_ctrl[mark:]
    dut._log.info(f"capture commands by clock: {seen}")
    assert [ctrl for _, ctrl in seen] == [consume] * 3 + [retire(0)], seen
    assert seen[3][0] == seen[2][0] + 1, "free not in the first idle clock"

    dut._log.info("a buffer that the sequencer retires into held in access clock 3 stays held")
    cap_states(bench, consuming, H.SDF_CAP_FREE)

    def becomes_held(k):
        if k == 4:
            bench.set_engine("cap_stat", "state[0]", held)

    mark = watch.mark()
    await bench.apb.write(command, 0b01, on_clock=becomes_held)
    await ClockCycles(dut.clk, 3)
    assert not watch.changes(mark)


@cocotb.test()
async def engine_events(dut):
    """The sequencer's outcome, swap and rollback strobes set flags 24 to 26 and raise irq."""
    bench = await start(dut)
    for branch, (name, mask) in enumerate((("outcome", H.SDF_EVT_ENG_OUTCOME_MASK),
                                          ("swap", H.SDF_EVT_ENG_SWAP_MASK),
                                          ("rollback", H.SDF_EVT_ENG_ROLLBACK_MASK),
                                          ("outcome", H.SDF_EVT_ENG_OUTCOME_MASK))):
        await FallingEdge(dut.clk)
        bench.set_engine("eng_branch_evt", name, 1, branch)
        await FallingEdge(dut.clk)
        bench.set_engine("eng_branch_evt", name, 0, branch)
        await ClockCycles(dut.clk, 2)
        flags = await bench.read(branch_reg(branch, H.SDF_BR_EVT_FLAG))
        assert flags == mask, f"branch {branch} {name}: flags {flags:#x}"
        assert int(dut.irq.value) == 0
        await bench.write(branch_reg(branch, H.SDF_BR_EVT_ENABLE), mask)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 1 << branch
        assert await bench.read(branch_reg(branch, H.SDF_BR_EVT_PENDING)) == mask
        await bench.write(branch_reg(branch, H.SDF_BR_EVT_FLAG), mask)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 0
        dut._log.info(f"branch {branch}: {name} flagged, raised irq and cleared")
    for branch in range(NB):
        await bench.write(branch_reg(branch, H.SDF_BR_EVT_ENABLE), ALL_ONES)
        assert await bench.read(branch_reg(branch, H.SDF_BR_EVT_ENABLE)) == H.SDF_EVT_ALL_MASK


@cocotb.test()
async def coefficient_window(dut):
    """The coefficient window forwards {branch, half, term, part}, data and errors, with the strobe rule."""
    bench = await start(dut)
    rng = random.Random(17)
    for delay in (0, 2):
        bench.coef.delay = delay
        for branch in range(NB):
            for half, view in ((0, H.SDF_COEF_CURRENT), (1, H.SDF_COEF_PREVIOUS)):
                term = rng.randrange(64)
                part = rng.randrange(2)
                addr = H.SDF_COEF_BASE(branch) + view + H.SDF_COEF_OFFSET(term, part)
                word = (branch << 8) | (half << 7) | (term << 1) | part
                value = rng.getrandbits(32)
                result = await bench.apb.write(addr, value)
                assert not result.error and result.wait_states == MEM_WAIT + delay, result
                assert bench.coef.log[-1] == (0, 1, word, value)
                result = await bench.apb.read(addr)
                assert result.data == value and result.wait_states == MEM_WAIT + delay, result
                assert bench.coef.log[-1][:3] == (0, 0, word)
        dut._log.info(f"memory delay {delay}: addresses, data and {MEM_WAIT + delay} wait states")

    dut._log.info("partial strobes are refused, memory errors pass through")
    for strb in (0, 0b0001, 0b0111, 0b1110):
        await refused(bench, H.SDF_COEF_BASE(1) + H.SDF_COEF_OFFSET(3, 0), True, 1, strb)
    bench.coef.error_addrs = {(2 << 8) | (30 << 1)}
    for write in (False, True):
        result = await bench.apb.transfer(H.SDF_COEF_BASE(2) + H.SDF_COEF_OFFSET(30, 0), write, 5)
        assert result.error and result.data == 0 and result.wait_states == MEM_WAIT + 2


@cocotb.test()
async def capture_window(dut):
    """The capture window reads {BUFFER, STREAM, PAGE, word} and refuses every write."""
    bench = await start(dut)
    page_reg = settings_reg(H.SDF_ENG_CAP_PAGE)
    for buffer in (0, 1):
        for stream in (0, 1):
            for page in (0, 3):
                await bench.write(page_reg, buffer | stream << 1 | page << 2)
                for word in (0, 1, 1029, 2047):
                    sample = page * 2048 + word
                    address = (buffer << 14) | (stream << 13) | sample
                    bench.capture.contents[0][address] = 0x1000_0000 * (1 + stream) + sample
                    result = await bench.apb.read(H.SDF_CAP_WINDOW_BASE + H.SDF_CAP_WINDOW_OFFSET(word))
                    assert not result.error and result.data == bench.capture.contents[0][address]
                    assert bench.capture.log[-1][:3] == (0, 0, address)
    dut._log.info(f"{len(bench.capture.log)} capture reads reached their samples")

    dut._log.info("writes are refused, read errors pass through")
    for word in (0, 700, 2047):
        for strb in (0xF, 0):
            await refused(bench, H.SDF_CAP_WINDOW_BASE + H.SDF_CAP_WINDOW_OFFSET(word), True, 0x1234, strb)
    bench.capture.error_addrs = {(1 << 14) | (1 << 13) | (3 * 2048 + 5)}
    result = await bench.apb.read(H.SDF_CAP_WINDOW_BASE + H.SDF_CAP_WINDOW_OFFSET(5))
    assert result.error and result.data == 0 and result.wait_states == MEM_WAIT


@cocotb.test()
async def engine_protection(dut):
    """Engine registers and windows need privileged secure pprot, and a refused access changes nothing."""
    bench = await start(dut)
    for branch in range(NB):
        bench.set_engine("coef_state", "coef_valid", 1, branch)
    cap_states(bench, H.SDF_CAP_HELD, H.SDF_CAP_HELD)
    accesses = [(settings_reg(H.SDF_ENG_SLOT_LEN), True, 0x1000), (settings_reg(H.SDF_ENG_SLOT_LEN), False, 0),
                (settings_reg(H.SDF_ENG_BASIS(5)), True, 0x7F), (settings_reg(H.SDF_ENG_CAP_CMD), True, 0b11),
                (settings_reg(H.SDF_ENG_CAP_PAGE), True, 0xF), (settings_reg(H.SDF_ENG_CAP_HOLD), True, 1),
                (engine_reg(1, H.SDF_ENG_BR_CMD), True, BUILD), (engine_reg(3, H.SDF_ENG_BR_CTRL), True, 0xF1),
                (engine_reg(2, H.SDF_ENG_BR_OUTCOME), False, 0),
                (H.SDF_COEF_BASE(0) + H.SDF_COEF_OFFSET(1, 1), True, 0x3F80_0000),
                (H.SDF_COEF_BASE(3) + H.SDF_COEF_PREVIOUS, False, 0),
                (H.SDF_CAP_WINDOW_BASE + H.SDF_CAP_WINDOW_OFFSET(9), False, 0)]
    for prot in REFUSED_PROTS:
        for addr, write, data in accesses:
            await refused(bench, addr, write, data, prot=prot)
    dut._log.info(f"{len(accesses)} engine accesses refused under each of {len(REFUSED_PROTS)} pprot values")

    dut._log.info("the same accesses are served with pprot 001 and 101")
    for prot in (0b001, 0b101):
        builds, frees, coef, capture, _ = bench.watch.mark()
        for addr, write, data in accesses:
            result = await bench.apb.transfer(addr, write, data, 0xF, prot)
            assert not result.error, f"{addr:#07x} pprot {prot:03b}"
        await ClockCycles(dut.clk, 2)
        assert len(bench.watch.builds) == builds + 1 and len(bench.watch.cap_ctrl) == frees + 2
        assert len(bench.coef.log) == coef + 2 and len(bench.capture.log) == capture + 1
    assert await bench.read(settings_reg(H.SDF_ENG_SLOT_LEN)) == 0x1000


def test_engine_regs():
    from common.sim import run
    run("sdf_ctrl_regs", "test_engine_regs", Path(__file__).parent,
        filelists=("rtl/common.f", "rtl/ctrl.f"), build_name="ctrl-engine")
