"""Job sequencer alone, with the scheduler, engine units, capture buffers and banks played from Python."""

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

BRANCHES = 4
CLOCK_PS = 2712
SWAP_CLOCKS = 65
MIN_SLOT_LEN = 256
CAPTURE, ALIGN, ACCUM, SOLVER, BUILD = range(5)
UNIT_NAMES = ["capture", "align", "accum", "solver", "build"]
OP_SOLVE, OP_LOAD, OP_COMMIT, OP_ROLLBACK = range(4)
OP_NAMES = ["solve", "load", "commit", "rollback"]
FREE, FILLING, FULL, CONSUMING, HELD = range(5)

OK = 0
ILL_CONDITIONED = 1
DIVERGING = 2
ALIGN_WEAK = 3
ALIGN_EDGE = 4
ERROR_GREW = 5
BAD_SETTINGS = 6
COEF_INVALID = 7
NO_BUFFER = 8
CLIPPED = 9
LOW_POWER = 10
TRIPPED = 11
CANCELLED = 12
TIMEOUT = 13
OBS_INVALID = 14
GAIN_CHANGED = 15

# Default unit times in clocks from start to done
UNIT_CLOCKS = {CAPTURE: 40, ALIGN: 30, ACCUM: 60, SOLVER: 25, BUILD: 35}
COMMIT_CLOCKS = 43


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Bench:
    """Drives the sequencer once per clock at the falling edge and keeps a log of its outputs.

    Clock n is the period that holds falling edge n. The outputs read at that
    edge are those of clock n, and the inputs written there are taken at the
    rising edge that ends clock n.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.events = []
        self.errors = []
        self.enable = 0
        self.slot_len = 400
        self.settle = 12
        self.capture_words = 4096
        self.basis_count = 24
        self.held_probe = 0
        self.sched_latency = 2
        self.grant_plan = []
        self.answers = {}
        self.plan = {unit: [] for unit in range(5)}
        self.running = {}
        self.dones = {}
        self.cap_state = [FREE, FREE]
        self.cap_hold = False
        self.busy_until = [0] * BRANCHES
        self.tripped = [0] * BRANCHES
        self.soft_reset = [0] * BRANCHES
        self.coef_valid = [1] * BRANCHES
        self.compare_pending = [0] * BRANCHES
        self.build_pulse = 0
        self.last_solver = None
        self.changes = {}
        self.last_own = None
        self.last_status = None
        self.delay_eighths = 0x123
        self.align_ambiguous = 0
        self.x_energy = (5 << 40) | 77
        self.e_energy = (3 << 32) | 11
        self.nerr = 0x3D00_0000
        self.build_clamped = 0x25
        self.each_clock = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        dut.rst_n.value = 0
        self.drive()
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.step()

    def note(self, kind, **details):
        self.events.append((self.cycle, kind, details))

    def find(self, kind, after=0, **match):
        for cycle, name, details in self.events:
            if name == kind and cycle >= after and all(details.get(key) == value for key, value in match.items()):
                return cycle, details
        return None

    def find_all(self, kind, after=0, **match):
        return [(cycle, details) for cycle, name, details in self.events
                if name == kind and cycle >= after
                and all(details.get(key) == value for key, value in match.items())]

    # Per-clock models
    def step(self):
        self.cycle += 1
        dut = self.dut
        cycle = self.cycle
        starts = int(dut.unit_start.value)
        cancels = int(dut.unit_cancel.value)
        swaps = int(dut.bank_swap.value)
        rollbacks = int(dut.bank_rollback.value)
        op = int(dut.solver_op.value)

        # Scheduler answers a fixed time after decide
        if int(dut.decide.value):
            request = int(dut.request.value)
            self.note("decide", request=request)
            if self.grant_plan:
                branch = self.grant_plan.pop(0)
            else:
                branch = next((b for b in range(BRANCHES) if request >> b & 1), None)
            self.answers[cycle + self.sched_latency] = branch

        # Units start, finish or stop. A capture whose done is due in the clock
        # of its cancel has already finished, so its done still comes and its
        # buffer stays full, as in the capture unit.
        for unit in range(5):
            if cancels >> unit & 1:
                self.note("cancel", unit=UNIT_NAMES[unit])
                if unit == CAPTURE and self.running.get(CAPTURE, (None,))[0] == cycle:
                    continue
                self.running.pop(unit, None)
                if unit == CAPTURE and self.cap_state.count(FILLING):
                    self.cap_state[self.cap_state.index(FILLING)] = FREE
            if starts >> unit & 1:
                branch = field(int(dut.start_branch.value), unit, 2)
                buffer = int(dut.start_buffer.value) >> unit & 1
                words = field(int(dut.start_words.value), unit, 13)
                details = {"unit": UNIT_NAMES[unit], "branch": branch, "buffer": buffer, "words": words}
                if unit == SOLVER:
                    details["op"] = OP_NAMES[op]

                # Check that the build names the operation that left its coefficients
                if unit == BUILD:
                    details["op"] = OP_NAMES[int(dut.build_op.value)]
                    if self.last_solver is None or details["op"] != OP_NAMES[self.last_solver[0]]:
                        self.errors.append(f"clock {cycle}: build started with {details['op']} after "
                                           f"{self.last_solver and OP_NAMES[self.last_solver[0]]}")
                self.note("start", **details)
                if unit in self.running:
                    self.errors.append(f"clock {cycle}: {UNIT_NAMES[unit]} started while running")
                if unit == SOLVER and op in (OP_SOLVE, OP_LOAD):
                    self.last_solver = (op, branch)
                if unit == SOLVER and op in (OP_COMMIT, OP_ROLLBACK):
                    clocks, outcome = (COMMIT_CLOCKS if op == OP_COMMIT else 1), OK
                elif self.plan[unit]:
                    clocks, outcome = self.plan[unit].pop(0)
                else:
                    clocks, outcome = UNIT_CLOCKS[unit], OK
                self.running[unit] = (cycle + clocks, outcome, branch, op)
                if unit == CAPTURE:
                    if self.cap_state[buffer] != FREE:
                        self.errors.append(f"clock {cycle}: capture into buffer {buffer} in state {self.cap_state[buffer]}")
                    self.cap_state[buffer] = FILLING

        # Buffer control
        buffer = int(dut.cap_buffer.value)
        if int(dut.consume.value):
            self.note("consume", buffer=buffer)
            if self.cap_state[buffer] != FULL:
                self.errors.append(f"clock {cycle}: consume of buffer {buffer} in state {self.cap_state[buffer]}")
            self.cap_state[buffer] = CONSUMING
        if int(dut.retire.value):
            self.note("retire", buffer=buffer)
            if self.cap_state[buffer] not in (FULL, CONSUMING):
                self.errors.append(f"clock {cycle}: retire of buffer {buffer} in state {self.cap_state[buffer]}")
            self.cap_state[buffer] = HELD if self.cap_hold else FREE

        # Bank commands, busy from the next clock for the swap time
        for branch in range(BRANCHES):
            for name, bits in (("swap", swaps), ("rollback", rollbacks)):
                if bits >> branch & 1:
                    self.note(name, branch=branch)
                    if self.busy(branch, cycle):
                        self.errors.append(f"clock {cycle}: {name} on branch {branch} while busy")
                    self.busy_until[branch] = cycle + SWAP_CLOCKS

        # Outputs worth a record
        own = int(dut.engine_own.value)
        if own != self.last_own:
            self.note("own", value=own)
        self.last_own = own
        status = (int(dut.slot_busy.value), int(dut.slot_branch.value))
        if status != self.last_status:
            self.note("status", busy=status[0], branch=status[1])
        self.last_status = status
        if int(dut.obs_sw_strobe.value):
            self.note("strobe", branch=int(dut.obs_sw_sel.value))
        copies = int(dut.slot_copy.value)
        for branch in range(BRANCHES):
            if copies >> branch & 1:
                self.note("copy", branch=branch)
        for name in ("evt_outcome", "evt_swap", "evt_rollback"):
            bits = int(getattr(dut, name).value)
            for branch in range(BRANCHES):
                if bits >> branch & 1:
                    details = {"branch": branch}
                    if name == "evt_outcome":
                        details["outcome"] = field(int(dut.rb_outcome.value), branch, 4)
                        details["count"] = field(int(dut.rb_count.value), branch, 16)
                        details["ok"] = int(dut.slot_ok.value) >> branch & 1
                        details["probe"] = int(dut.end_probe.value) >> branch & 1
                        details["solver"] = int(dut.end_solver_diverging.value) >> branch & 1
                    self.note(name, **details)

        # Apply the changes planned for this clock
        for name, value in self.changes.pop(cycle, []):
            if isinstance(name, tuple):
                getattr(self, name[0])[name[1]] = value
            else:
                setattr(self, name, value)
        if self.each_clock is not None:
            self.each_clock(cycle)

        self.drive()

    def busy(self, branch, cycle):
        return cycle <= self.busy_until[branch] and self.busy_until[branch] > 0 and \
            cycle > self.busy_until[branch] - SWAP_CLOCKS

    def drive(self):
        dut = self.dut
        cycle = self.cycle
        dut.enable.value = self.enable
        dut.slot_len.value = self.slot_len
        dut.settle.value = self.settle
        dut.capture_words.value = self.capture_words
        dut.basis_count.value = self.basis_count
        dut.held_probe.value = self.held_probe

        answer = self.answers.pop(cycle, "none")
        if answer not in ("none", None):
            self.note("grant", branch=answer)
        dut.sched_valid.value = int(answer != "none")
        dut.sched_grant.value = int(answer not in ("none", None))
        dut.sched_branch.value = answer if answer not in ("none", None) else 0

        done_bits = 0
        outcomes = 0
        for unit, (when, outcome, branch, op) in list(self.running.items()):
            if when == cycle:
                done_bits |= 1 << unit
                outcomes |= outcome << (4 * unit)
                del self.running[unit]
                self.note("done", unit=UNIT_NAMES[unit], outcome=outcome)
                if unit == CAPTURE:
                    released = HELD if self.cap_hold else FREE
                    self.cap_state[self.cap_state.index(FILLING)] = FULL if outcome == OK else released
                if unit == SOLVER and op == OP_COMMIT:
                    built = self.last_solver == (OP_LOAD, branch)
                    self.dones[cycle + 1] = ("build commit" if built else "commit", branch)
                if unit == SOLVER and op == OP_ROLLBACK:
                    self.dones[cycle + 1] = ("rollback", branch)
        dut.unit_done.value = done_bits
        dut.unit_outcome.value = outcomes

        # Coefficient flags change in the clock after the done of a commit or rollback
        change = self.dones.pop(cycle, None)
        if change:
            kind, branch = change
            self.compare_pending[branch] = int(kind == "commit")
            self.coef_valid[branch] = 1

        dut.cap_state.value = self.cap_state[0] | (self.cap_state[1] << 3)
        dut.build_request.value = self.build_pulse
        self.build_pulse = 0
        dut.swap_busy.value = sum(int(self.busy(b, cycle)) << b for b in range(BRANCHES))
        dut.tripped.value = sum(self.tripped[b] << b for b in range(BRANCHES))
        dut.soft_reset.value = sum(self.soft_reset[b] << b for b in range(BRANCHES))
        dut.coef_valid.value = sum(self.coef_valid[b] << b for b in range(BRANCHES))
        dut.compare_pending.value = sum(self.compare_pending[b] << b for b in range(BRANCHES))
        dut.delay_eighths.value = self.delay_eighths
        dut.align_ambiguous.value = self.align_ambiguous
        dut.x_energy.value = self.x_energy
        dut.e_energy.value = self.e_energy
        dut.normalized_error.value = self.nerr
        dut.build_clamped.value = self.build_clamped

    def at(self, cycle, name, value):
        """Change an input from the given clock on. A name (list, index) changes one branch."""
        assert cycle > self.cycle, "the clock has passed"
        self.changes.setdefault(cycle, []).append((name, value))

    async def until(self, predicate, limit=20000):
        for _ in range(limit):
            if predicate():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"condition not met within {limit} clocks")

    async def outcome(self, branch, count, limit=20000):
        """Wait for the given outcome record, and two clocks more so that ownership has been released."""
        await self.until(lambda: self.find("evt_outcome", branch=branch, count=count) is not None, limit)
        await ClockCycles(self.dut.clk, 2)
        return self.find("evt_outcome", branch=branch, count=count)

    def check_clean(self):
        assert not self.errors, self.errors


def slot_clocks(bench, decide):
    """Boundary, last clock and grant clock of the slot decided in clock decide."""
    boundary = decide
    last = boundary + max(bench.slot_len, MIN_SLOT_LEN) - 1
    return boundary, last, boundary + bench.sched_latency


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def slot_sequence(dut):
    """Every step of one slot in order, with the swap and commit in the last clock of the slot."""
    bench = await new_bench(dut)
    bench.enable = 1 << 2
    await bench.until(lambda: bench.find("decide") is not None)
    decide, _ = bench.find("decide")
    boundary, last, grant = slot_clocks(bench, decide)
    bench.at(last, "enable", 0)
    cycle, details = await bench.outcome(2, 1)
    dut._log.info(f"outcome {details['outcome']} recorded in clock {cycle}")
    assert details["outcome"] == OK
    assert field(int(dut.rb_delay.value), 2, 12) == bench.delay_eighths
    assert field(int(dut.rb_x_energy.value), 2, 50) == bench.x_energy
    assert field(int(dut.rb_e_energy.value), 2, 50) == bench.e_energy
    assert field(int(dut.rb_nerr.value), 2, 32) == bench.nerr

    own_rise, _ = bench.find("own", value=1 << 2)
    assert own_rise == grant + 1
    wait_end = grant + 3
    strobe, details = bench.find("strobe")
    assert (strobe, details["branch"]) == (wait_end + 1, 2)
    capture, details = bench.find("start", unit="capture")
    assert capture == wait_end + 2 + bench.settle
    assert details == {"unit": "capture", "branch": 2, "buffer": 0, "words": 4096}
    expected = capture
    for unit in ("align", "accum", "solver", "build"):
        done, _ = bench.find("done", unit=UNIT_NAMES[UNIT_NAMES.index(unit) - 1])
        started, details = bench.find("start", unit=unit)
        dut._log.info(f"{unit} starts in clock {started}, one after the done in {done}")
        assert started == done + 1 and started > expected
        assert details["branch"] == 2
        expected = started
    assert bench.find("consume", buffer=0)[0] == bench.find("start", unit="align")[0]
    assert bench.find("start", unit="solver")[1]["op"] == "solve"

    dut._log.info(f"slot from {boundary} to {last}")
    assert bench.find("swap", branch=2)[0] == last
    assert bench.find("start", unit="solver", op="commit")[0] == last
    assert bench.find("retire", buffer=0)[0] == last
    assert cycle == last
    assert bench.find("own", after=own_rise + 1)[0] == last + 1
    await bench.until(lambda: bench.find("evt_swap", branch=2) is not None)
    swap_event, _ = bench.find("evt_swap", branch=2)
    assert swap_event == last + SWAP_CLOCKS + 2
    assert int(dut.slot_count.value) == 1 and not int(dut.slot_busy.value)
    bench.check_clean()


@cocotb.test()
async def held_delay_flags(dut):
    """slot_copy in clock W, and slot_ok and slot_end with each record, for the held delay updates."""
    bench = await new_bench(dut)
    bench.enable = 1
    expected = []

    # Refuse in the solver, then in the builder, with PROBE taken in the first slot only
    bench.held_probe = 1
    bench.plan[SOLVER] = [(UNIT_CLOCKS[SOLVER], DIVERGING)]
    await bench.outcome(0, 1)
    expected.append({"outcome": DIVERGING, "ok": 0, "probe": 1, "solver": 1, "copied": True})
    bench.held_probe = 0
    bench.plan[BUILD] = [(UNIT_CLOCKS[BUILD], DIVERGING)]
    await bench.outcome(0, 2)
    expected.append({"outcome": DIVERGING, "ok": 0, "probe": 0, "solver": 0, "copied": True})

    # Succeed with PROBE taken, then trip the next slot before its clock W
    bench.held_probe = 1
    await bench.outcome(0, 3)
    expected.append({"outcome": OK, "ok": 1, "probe": 1, "solver": 0, "copied": True})
    swap, _ = bench.find("swap")
    await bench.until(lambda: bench.find("own", after=swap + 1, value=1) is not None)
    own_rise, _ = bench.find("own", after=swap + 1, value=1)
    bench.at(own_rise + 2, ("tripped", 0), 1)
    await bench.outcome(0, 4)
    bench.enable = 0
    bench.tripped[0] = 0
    expected.append({"outcome": TRIPPED, "ok": 0, "probe": 0, "solver": 0, "copied": False})

    # Compare each record, and the copy of each slot with its switch strobe
    start = 0
    for count, want in enumerate(expected, 1):
        cycle, details = bench.find("evt_outcome", branch=0, count=count)
        copies = [c for c, _ in bench.find_all("copy", after=start) if c <= cycle]
        strobes = [c for c, _ in bench.find_all("strobe", after=start) if c <= cycle]
        seen = {key: details[key] for key in ("outcome", "ok", "probe", "solver")}
        seen["copied"] = bool(copies)
        dut._log.info(f"slot {count}: record in clock {cycle} {seen}, copies in {copies}, strobes in {strobes}")
        assert seen == want, f"slot {count}: {seen}, expected {want}"
        assert copies == [strobe - 1 for strobe in strobes], f"slot {count}: copies {copies}, strobes {strobes}"
        start = cycle + 1
    assert not [c for c, d in bench.find_all("copy") if d["branch"] != 0]
    bench.check_clean()


@cocotb.test()
async def timeout(dut):
    """A build still running in the next-to-last clock is cancelled in the last one."""
    bench = await new_bench(dut)
    bench.plan[BUILD] = [(10000, OK)]
    bench.enable = 1
    cycle, details = await bench.outcome(0, 1)
    bench.enable = 0
    decide, _ = bench.find("decide")
    _, last, _ = slot_clocks(bench, decide)
    dut._log.info(f"timeout recorded in clock {cycle}, slot end {last}")
    assert details["outcome"] == TIMEOUT and cycle == last
    assert bench.find("cancel", unit="build")[0] == last
    assert bench.find("retire")[0] == last
    assert bench.find("swap") is None
    assert bench.find("own", after=bench.find("own", value=1)[0] + 1)[0] == last + 1
    bench.check_clean()


REFUSALS = [
    ("capture length", {"capture_words": 100}, None, BAD_SETTINGS, False),
    ("basis count", {"basis_count": 0}, None, BAD_SETTINGS, False),
    ("coefficients", {"coef_valid": 0}, None, COEF_INVALID, False),
    ("clipped", {}, (CAPTURE, CLIPPED), CLIPPED, True),
    ("low power", {}, (CAPTURE, LOW_POWER), LOW_POWER, True),
    ("observation", {}, (CAPTURE, OBS_INVALID), OBS_INVALID, True),
    ("gain", {}, (CAPTURE, GAIN_CHANGED), GAIN_CHANGED, True),
    ("alignment", {}, (ALIGN, ALIGN_WEAK), ALIGN_WEAK, True),
    ("alignment settings", {}, (ALIGN, BAD_SETTINGS), BAD_SETTINGS, True),
    ("accumulator", {}, (ACCUM, BAD_SETTINGS), BAD_SETTINGS, True),
    ("solver", {}, (SOLVER, ILL_CONDITIONED), ILL_CONDITIONED, True),
    ("builder", {}, (BUILD, DIVERGING), DIVERGING, True),
]


@cocotb.test()
async def refusals(dut):
    """Each refusal is recorded in the clock after its cause, with no swap and its buffer free again."""
    bench = await new_bench(dut)
    bench.enable = 1 << 1
    after = 0
    for count, (name, settings, unit_fault, outcome, captured) in enumerate(REFUSALS, start=1):
        for key, value in settings.items():
            if key == "coef_valid":
                bench.coef_valid[1] = value
            else:
                setattr(bench, key, value)
        if unit_fault:
            bench.plan[unit_fault[0]] = [(UNIT_CLOCKS[unit_fault[0]], unit_fault[1])]
        cycle, details = await bench.outcome(1, count)
        dut._log.info(f"{name}: outcome {details['outcome']} in clock {cycle}")
        assert details["outcome"] == outcome, name
        if unit_fault:
            done, _ = bench.find("done", after=after, unit=UNIT_NAMES[unit_fault[0]], outcome=unit_fault[1])
            assert cycle == done + 1, name
        else:
            assert bench.find("strobe", after=after) is None, name
        if captured and unit_fault[0] == CAPTURE:
            assert bench.find("consume", after=after) is None, name
            assert bench.find("retire", after=after) is None, name
        elif captured:
            consume = bench.find("consume", after=after)[0]
            retire = bench.find("retire", after=after)[0]
            assert retire == cycle and consume < retire, name
        assert bench.cap_state == [FREE, FREE], name
        assert bench.find("swap", after=after) is None and bench.find("rollback", after=after) is None
        assert bench.find("own", after=cycle, value=0)[0] == cycle + 1, name
        bench.coef_valid[1] = 1
        bench.capture_words = 4096
        bench.basis_count = 24
        after = cycle + 2
    bench.enable = 0
    bench.check_clean()


@cocotb.test()
async def no_free_buffer(dut):
    """With both buffers held the slot ends with no buffer after settle, and starts no capture."""
    bench = await new_bench(dut)
    bench.cap_state = [HELD, HELD]
    bench.enable = 1 << 3
    cycle, details = await bench.outcome(3, 1)
    bench.enable = 0
    strobe, _ = bench.find("strobe")
    dut._log.info(f"no buffer in clock {cycle}, strobe in {strobe}")
    assert details["outcome"] == NO_BUFFER
    assert cycle == strobe + bench.settle + 1
    assert bench.find("start", unit="capture") is None

    dut._log.info("buffer 1 free: the capture goes there")
    bench.cap_state = [HELD, FREE]
    bench.enable = 1 << 3
    await bench.outcome(3, 2)
    bench.enable = 0
    assert bench.find("start", unit="capture")[1]["buffer"] == 1
    bench.check_clean()


ROLLBACKS = [
    ("error grew", (SOLVER, ERROR_GREW), 0, 0, True),
    ("weak alignment, pending", (ALIGN, ALIGN_WEAK), 1, 0, True),
    ("ambiguous alignment, pending", (ALIGN, ALIGN_WEAK), 1, 1, True),
    ("alignment edge, pending", (ALIGN, ALIGN_EDGE), 1, 0, True),
    ("clipped, pending", (CAPTURE, CLIPPED), 1, 0, True),
    ("low power, pending", (CAPTURE, LOW_POWER), 1, 0, False),
    ("weak alignment, not pending", (ALIGN, ALIGN_WEAK), 0, 0, False),
]


@cocotb.test()
async def rollback_on_divergence(dut):
    """ERROR_GREW always rolls back, and outcomes 3, 4 and 9 only while the comparison is pending.

    An ambiguous alignment is outcome 3 too and rolls back a pending table.
    """
    bench = await new_bench(dut)
    bench.enable = 1
    after = 0
    for count, (name, (unit, code), pending, ambiguous, rolls) in enumerate(ROLLBACKS, start=1):
        bench.compare_pending[0] = pending
        bench.align_ambiguous = ambiguous
        bench.plan[unit] = [(UNIT_CLOCKS[unit], code)]
        cycle, details = await bench.outcome(0, count)
        done, _ = bench.find("done", after=after, unit=UNIT_NAMES[unit], outcome=code)
        rollback = bench.find("rollback", after=after)
        dut._log.info(f"{name}: outcome {details['outcome']} in clock {cycle}, rollback {rollback}")
        assert details["outcome"] == code
        if rolls:
            assert rollback[0] == cycle
            assert bench.find("start", after=after, unit="solver", op="rollback")[0] == cycle
            assert bench.find("evt_rollback", after=after)[0] == cycle
            assert cycle == done + (2 if unit == SOLVER else 1)
        else:
            assert rollback is None
            assert cycle == done + 1
        after = cycle + 2
        await bench.until(lambda: not bench.busy(0, bench.cycle) and 0 not in bench.running)
    bench.align_ambiguous = 0
    bench.enable = 0
    bench.check_clean()


@cocotb.test()
async def disable_mid_slot(dut):
    """Clearing ENABLE cancels the running unit and keeps ownership until the stop; in the last clock it is too late."""
    bench = await new_bench(dut)
    bench.enable = 1 << 1
    await bench.until(lambda: bench.find("start", unit="accum") is not None)
    start = bench.find("start", unit="accum")[0]
    bench.at(start + 10, "enable", 0)
    cycle, details = await bench.outcome(1, 1)
    dut._log.info(f"cancelled in clock {cycle}, enable cleared in {start + 10}")
    assert details["outcome"] == CANCELLED and cycle == start + 11
    assert bench.find("cancel", unit="accum")[0] == cycle
    assert bench.find("cancel", unit="align")[0] == cycle
    assert bench.find("retire")[0] == cycle
    assert bench.find("own", after=cycle, value=0)[0] == cycle + 1
    assert bench.find("swap") is None

    for offset, expected in ((-1, CANCELLED), (0, OK)):
        after = bench.cycle
        bench.enable = 1 << 1
        await bench.until(lambda: bench.find("decide", after=after) is not None)
        decide, _ = bench.find("decide", after=after)
        _, last, _ = slot_clocks(bench, decide)
        bench.at(last + offset, "enable", 0)
        cycle, details = await bench.outcome(1, 2 + offset + 1)
        dut._log.info(f"enable cleared in clock {last + offset}, slot end {last}: outcome {details['outcome']}")
        assert details["outcome"] == expected and cycle == last
        assert (bench.find("swap", after=after) is not None) == (expected == OK)
        await bench.until(lambda: not bench.busy(1, bench.cycle))
    bench.check_clean()


@cocotb.test()
async def trip_mid_slot(dut):
    """A trip or soft reset cancels the running unit and the swap, except from the last clock on."""
    bench = await new_bench(dut)
    bench.enable = 1
    await bench.until(lambda: bench.find("start", unit="build") is not None)
    start = bench.find("start", unit="build")[0]
    bench.at(start + 5, ("tripped", 0), 1)
    cycle, details = await bench.outcome(0, 1)
    dut._log.info(f"tripped: outcome {details['outcome']} in clock {cycle}")
    assert details["outcome"] == TRIPPED and cycle == start + 6
    assert bench.find("cancel", unit="build")[0] == cycle
    assert bench.find("swap") is None and bench.find("rollback") is None
    bench.tripped[0] = 0

    dut._log.info("soft reset while settling")
    after = bench.cycle
    await bench.until(lambda: bench.find("strobe", after=after) is not None)
    strobe = bench.find("strobe", after=after)[0]
    bench.at(strobe + 3, ("soft_reset", 0), 1)
    cycle, details = await bench.outcome(0, 2)
    assert details["outcome"] == TRIPPED and cycle == strobe + 4
    assert bench.find("start", after=after, unit="capture") is None
    bench.soft_reset[0] = 0

    dut._log.info("trip in the last clock: the swap goes ahead")
    after = bench.cycle
    await bench.until(lambda: bench.find("decide", after=after) is not None)
    decide, _ = bench.find("decide", after=after)
    _, last, _ = slot_clocks(bench, decide)
    bench.at(last, ("tripped", 0), 1)
    cycle, details = await bench.outcome(0, 3)
    bench.enable = 0
    assert details["outcome"] == OK and bench.find("swap", after=after)[0] == last
    bench.tripped[0] = 0
    bench.check_clean()


@cocotb.test()
async def trip_in_next_to_last_clock(dut):
    """A trip or soft reset in clock E - 1 of a solve on trial stops the slot as tripped and rolls back in E + 1."""
    bench = await new_bench(dut)
    bench.compare_pending[0] = 1
    bench.enable = 1
    after = 0
    for count, name in enumerate(("tripped", "soft_reset"), start=1):
        await bench.until(lambda: bench.find("start", after=after, unit="solver", op="solve") is not None)
        decide, _ = [(c, d) for c, d in bench.find_all("decide") if c <= bench.cycle][-1]
        _, last, _ = slot_clocks(bench, decide)
        _, _, unit_branch, op = bench.running[SOLVER]
        bench.running[SOLVER] = (last + 100, OK, unit_branch, op)
        bench.at(last - 1, (name, 0), 1)
        bench.at(last + 3, (name, 0), 0)
        cycle, details = await bench.outcome(0, count)
        dut._log.info(f"{name} in clock {last - 1}, slot end {last}: outcome {details['outcome']} in clock {cycle}")
        assert details["outcome"] == TRIPPED, f"{name} in clock E - 1 recorded outcome {details['outcome']}"
        assert cycle == last + 1
        assert bench.find("cancel", after=after, unit="solver")[0] == last
        assert bench.find("rollback", after=after)[0] == last + 1
        assert bench.find("swap", after=after) is None
        after = cycle + 1
        await bench.until(lambda: not bench.busy(0, bench.cycle) and SOLVER not in bench.running)
        bench.compare_pending[0] = 1
    bench.enable = 0
    bench.check_clean()


@cocotb.test()
async def trip_while_swap_pending(dut):
    """A trip while the last swap is pending rolls back once the bank and the solver are free."""
    bench = await new_bench(dut)
    bench.enable = 1
    await bench.outcome(0, 1)
    first_swap, _ = bench.find("swap")
    await bench.until(lambda: bench.find("own", after=first_swap + 1, value=1) is not None)
    own_rise, _ = bench.find("own", after=first_swap + 1, value=1)
    bench.at(own_rise + 2, ("tripped", 0), 1)
    cycle, details = await bench.outcome(0, 2)
    bench.enable = 0
    bench.tripped[0] = 0
    dut._log.info(f"swap in clock {first_swap}, trip at {own_rise + 2}, stop in {cycle}")
    assert details["outcome"] == TRIPPED
    assert cycle == first_swap + SWAP_CLOCKS + 2
    assert bench.find("rollback")[0] == cycle
    assert bench.find("strobe", after=first_swap) is None
    bench.check_clean()


@cocotb.test()
async def consecutive_slots(dut):
    """The next slot on the same branch waits for the swap of the slot before it."""
    bench = await new_bench(dut)
    bench.enable = 1 << 2
    await bench.outcome(2, 2)
    bench.enable = 0
    swaps = bench.find_all("swap", branch=2)
    strobes = bench.find_all("strobe")
    dut._log.info(f"swaps in {[c for c, _ in swaps]}, strobes in {[c for c, _ in strobes]}")
    wait_end = swaps[0][0] + SWAP_CLOCKS + 1
    assert strobes[1][0] == wait_end + 1
    decides = bench.find_all("decide")
    assert decides[1][0] == swaps[0][0] + 1
    assert int(dut.slot_count.value) >= 2
    bench.check_clean()


@cocotb.test()
async def build_between_slots(dut):
    """A build takes the next boundary ahead of the scheduler: load, build and swap, then BUILD_BUSY falls."""
    bench = await new_bench(dut)

    dut._log.info("build with the grid off")
    bench.build_pulse = 1 << 3
    request = bench.cycle + 1
    cycle, details = await bench.outcome(3, 1)
    assert details["outcome"] == OK
    assert bench.find("decide") is None
    load, details = bench.find("start", unit="solver")
    dut._log.info(f"build requested in clock {request}, load started in {load}")
    assert details["op"] == "load" and details["branch"] == 3
    assert load == request + 4
    load_done, _ = bench.find("done", unit="solver")
    build, details = bench.find("start", unit="build")
    assert build == load_done + 1 and details["branch"] == 3
    build_done, _ = bench.find("done", unit="build")
    assert bench.find("swap", branch=3)[0] == build_done + 1 == cycle
    assert bench.find("start", unit="solver", op="commit")[0] == cycle
    assert bench.find("own", value=1 << 3)[0] == request + 1
    await bench.until(lambda: bench.find("evt_swap", branch=3) is not None)
    swap_event, _ = bench.find("evt_swap", branch=3)
    assert swap_event == cycle + SWAP_CLOCKS + 2
    assert bench.find("own", after=request + 1, value=0)[0] == swap_event
    assert not field(int(dut.rb_build_busy.value), 3, 1)

    dut._log.info("build requested during a slot on another branch runs at the next boundary")
    after = bench.cycle
    bench.enable = 1
    await bench.until(lambda: bench.find("start", after=after, unit="capture") is not None)
    bench.build_pulse = 1 << 2
    slot_end, _ = await bench.outcome(0, 1)
    cycle, details = await bench.outcome(2, 1)
    bench.enable = 0
    assert details["outcome"] == OK
    decides = bench.find_all("decide", after=after)
    assert all(not (slot_end < c <= cycle) for c, _ in decides)
    assert bench.find("start", after=slot_end + 1, unit="solver", op="load")[0] == slot_end + COMMIT_CLOCKS + 2
    await bench.until(lambda: bench.find("evt_swap", branch=2) is not None)

    dut._log.info("saturated build: no swap, BUILD_BUSY falls after the outcome")
    after = bench.cycle
    bench.plan[BUILD] = [(UNIT_CLOCKS[BUILD], DIVERGING)]
    bench.build_pulse = 1 << 1
    cycle, details = await bench.outcome(1, 1)
    assert details["outcome"] == DIVERGING
    assert bench.find("swap", after=after) is None
    assert bench.find("own", after=cycle, value=0)[0] == cycle + 1
    bench.check_clean()


@cocotb.test()
async def builds_on_two_branches(dut):
    """Builds waiting on two branches take one slot each, lowest branch first, ahead of the scheduler."""
    bench = await new_bench(dut)
    bench.enable = 1 << 1
    await bench.until(lambda: bench.find("start", unit="capture") is not None)
    bench.build_pulse = 1 << 2
    await ClockCycles(dut.clk, 5)
    bench.build_pulse = 1 << 0
    slot_end, _ = await bench.outcome(1, 1)
    first, _ = await bench.outcome(0, 1)
    second, _ = await bench.outcome(2, 1)
    bench.enable = 0
    loads = [(c, d["branch"]) for c, d in bench.find_all("start", unit="solver", op="load")]
    decides = [c for c, _ in bench.find_all("decide")]
    dut._log.info(f"slot end {slot_end}, loads {loads}, decides {decides}")
    assert [branch for _, branch in loads] == [0, 2]
    assert slot_end < loads[0][0] < slot_end + bench.slot_len < loads[1][0] < slot_end + 2 * bench.slot_len
    assert not any(slot_end < c <= slot_end + 2 * bench.slot_len for c in decides)
    assert first < second
    bench.check_clean()


@cocotb.test()
async def idle_slot_and_grid_stop(dut):
    """A decide without a grant leaves the slot idle; with no enable left the grid stops."""
    bench = await new_bench(dut)
    bench.grant_plan = [None, 1]
    bench.enable = 1 << 1
    await bench.until(lambda: len(bench.find_all("decide")) == 2)
    decides = bench.find_all("decide")
    dut._log.info(f"decides in {[c for c, _ in decides]}")
    assert decides[1][0] - decides[0][0] == bench.slot_len
    _, last, _ = slot_clocks(bench, decides[1][0])
    bench.at(last, "enable", 0)
    cycle, details = await bench.outcome(1, 1)
    assert details["outcome"] == OK and cycle == last
    assert bench.find("own", value=1 << 1)[0] > decides[1][0]
    await ClockCycles(dut.clk, 3 * bench.slot_len)
    assert len(bench.find_all("decide")) == 2
    assert int(dut.slot_count.value) == 2
    bench.check_clean()


@cocotb.test()
async def capture_done_meets_cancel(dut):
    """A capture that finishes in the clock of its cancel leaves a full buffer, which the stop retires."""
    bench = await new_bench(dut)
    bench.enable = 1

    dut._log.info("timeout found in the next-to-last clock, capture done in the last")
    await bench.until(lambda: bench.find("start", unit="capture") is not None)
    capture, _ = bench.find("start", unit="capture")
    decide, _ = bench.find("decide")
    _, last, _ = slot_clocks(bench, decide)
    _, outcome, branch, op = bench.running[CAPTURE]
    bench.running[CAPTURE] = (last, outcome, branch, op)
    cycle, details = await bench.outcome(0, 1)
    dut._log.info(f"outcome {details['outcome']} in clock {cycle}, capture started in {capture}")
    assert details["outcome"] == TIMEOUT and cycle == last
    assert bench.find("cancel", unit="capture")[0] == last
    assert bench.find("done", unit="capture")[0] == last
    await ClockCycles(dut.clk, 2)
    retire = bench.find("retire", buffer=0)
    dut._log.info(f"buffer 0 retired in clock {retire and retire[0]}")
    assert retire is not None and retire[0] == last + 2
    assert bench.cap_state == [FREE, FREE]

    dut._log.info("trip in the clock before the capture's done")
    after = bench.cycle
    await bench.until(lambda: bench.find("start", after=after, unit="capture") is not None)
    done_due = bench.running[CAPTURE][0]
    bench.at(done_due - 1, ("tripped", 0), 1)
    bench.at(done_due + 1, ("tripped", 0), 0)
    cycle, details = await bench.outcome(0, 2)
    dut._log.info(f"outcome {details['outcome']} in clock {cycle}, capture done in {done_due}")
    assert details["outcome"] == TRIPPED and cycle == done_due
    assert bench.find("done", after=after, unit="capture")[0] == done_due
    await ClockCycles(dut.clk, 2)
    assert bench.find("retire", after=after) is not None
    assert bench.cap_state == [FREE, FREE]

    dut._log.info("later slots still find a free buffer")
    await bench.outcome(0, 4)
    bench.enable = 0
    outcomes = [d["outcome"] for _, d in bench.find_all("evt_outcome", branch=0)]
    dut._log.info(f"outcomes {outcomes}")
    assert NO_BUFFER not in outcomes
    bench.check_clean()


@cocotb.test()
async def build_while_pending(dut):
    """A build swap during a pending comparison carries OP_COMMIT, and the comparison ends."""
    bench = await new_bench(dut)
    bench.enable = 1
    await bench.outcome(0, 1)
    bench.enable = 0
    await bench.until(lambda: bench.compare_pending[0] == 1)
    await bench.until(lambda: not bench.busy(0, bench.cycle) and not int(dut.engine_own.value))
    after = bench.cycle
    count = field(int(dut.rb_count.value), 0, 16) + 1
    bench.build_pulse = 1
    cycle, details = await bench.outcome(0, count)
    swap, _ = bench.find("swap", after=after)
    commit = bench.find("start", after=after, unit="solver", op="commit")
    dut._log.info(f"build swap in clock {swap}, commit {commit}")
    assert details["outcome"] == OK and commit is not None and commit[0] == swap
    await ClockCycles(dut.clk, COMMIT_CLOCKS + 4)
    assert bench.compare_pending[0] == 0
    bench.check_clean()


@cocotb.test()
async def settings_held_for_the_slot(dut):
    """slot_cfg takes eng_cfg in clock W and holds it through a register write in the slot."""
    bench = await new_bench(dut)
    bench.enable = 1 << 1
    await bench.until(lambda: bench.find("strobe") is not None)
    strobe, _ = bench.find("strobe")
    assert int(dut.slot_basis_count.value) == 24
    bench.basis_count = 8
    await bench.until(lambda: bench.find("start", unit="build") is not None)
    dut._log.info(f"basis count 8 written after the strobe in {strobe}, slot copy {int(dut.slot_basis_count.value)}")
    assert int(dut.slot_basis_count.value) == 24
    await bench.outcome(1, 1)
    after = bench.cycle
    await bench.until(lambda: bench.find("strobe", after=after) is not None)
    assert int(dut.slot_basis_count.value) == 8
    bench.enable = 0
    bench.check_clean()


@cocotb.test()
async def trip_on_trial(dut):
    """A trip in the last clock, or outside the branch's slots while its table is on trial, rolls back the next slot."""
    bench = await new_bench(dut)
    bench.enable = 1
    await bench.until(lambda: bench.find("decide") is not None)
    decide, _ = bench.find("decide")
    _, last, _ = slot_clocks(bench, decide)
    bench.at(last, ("tripped", 0), 1)
    bench.at(last + 1, ("tripped", 0), 0)
    cycle, details = await bench.outcome(0, 1)
    assert details["outcome"] == OK and bench.find("swap")[0] == last
    cycle, details = await bench.outcome(0, 2)
    rollback = bench.find("rollback")
    dut._log.info(f"trip in the last clock {last}: next outcome {details['outcome']} in {cycle}, rollback {rollback}")
    assert details["outcome"] == TRIPPED and rollback is not None and rollback[0] == cycle
    bench.enable = 0
    await bench.until(lambda: not bench.busy(0, bench.cycle) and SOLVER not in bench.running)

    dut._log.info("trip between slots while the comparison is pending")
    bench.grant_plan = [0, 1, 0]
    bench.enable = 0b11
    await bench.outcome(0, 3)
    await bench.until(lambda: bench.compare_pending[0] == 1)
    await bench.until(lambda: bench.find("own", after=bench.cycle - 1, value=0b10) is not None or
                      int(dut.engine_own.value) == 0b10)
    after = bench.cycle
    bench.at(after + 5, ("soft_reset", 0), 1)
    bench.at(after + 8, ("soft_reset", 0), 0)
    cycle, details = await bench.outcome(0, 4)
    bench.enable = 0
    dut._log.info(f"soft reset from {after + 5} to {after + 7}: outcome {details['outcome']} in {cycle}")
    assert details["outcome"] == TRIPPED
    assert bench.find("rollback", after=after)[0] == cycle
    bench.check_clean()


@cocotb.test()
async def accum_done_meets_stop(dut):
    """A stop found in the clock of the accumulator's done decides the outcome, and the accumulator gets no cancel."""
    bench = await new_bench(dut)
    bench.enable = 1 << 3
    stops = (
        ("enable cleared", "enable", 0, 1 << 3, CANCELLED),
        ("trip", ("tripped", 3), 1, 0, TRIPPED),
    )
    for count, (name, signal, value, restore, expected) in enumerate(stops, start=1):
        # Put the stop in the clock of the done
        after = bench.cycle
        await bench.until(lambda: bench.find("start", after=after, unit="accum") is not None)
        done_due = bench.running[ACCUM][0]
        bench.at(done_due, signal, value)
        bench.at(done_due + 1, signal, restore)
        cycle, details = await bench.outcome(3, count)
        dut._log.info(f"{name} with the accumulator's done in clock {done_due}: "
                      f"outcome {details['outcome']} in clock {cycle}")

        # Check the outcome and the stop
        assert bench.find("done", after=after, unit="accum")[0] == done_due
        assert details["outcome"] == expected and cycle == done_due + 1
        assert bench.find("cancel", after=after, unit="accum") is None
        assert bench.find("start", after=after, unit="solver") is None
        assert bench.find("retire", after=after, buffer=0)[0] == cycle
        assert bench.find("own", after=cycle, value=0)[0] == cycle + 1
        assert bench.find("swap", after=after) is None

        # Log the alignment cancel without a check. The rules do not say whether
        # alignment is cancelled when the accumulator's done meets a stop.
        align_cancel = bench.find("cancel", after=after, unit="align")
        dut._log.info(f"alignment cancel {align_cancel and align_cancel[0]}, not checked")
    bench.enable = 0
    bench.check_clean()


@cocotb.test()
async def clamped_count_recorded(dut):
    """CLAMPED takes the builder's count after its done, and zero when the slot ends before the build."""
    bench = await new_bench(dut)
    bench.enable = 1
    cycle, details = await bench.outcome(0, 1)
    clamped = field(int(dut.rb_clamped.value), 0, 10)
    dut._log.info(f"slot ending {details['outcome']} in clock {cycle}: CLAMPED {clamped}")
    assert details["outcome"] == OK and clamped == bench.build_clamped

    # End the next slot in the solver, before the build
    await bench.until(lambda: not bench.busy(0, bench.cycle) and 0 not in bench.running)
    bench.plan[SOLVER] = [(UNIT_CLOCKS[SOLVER], DIVERGING)]
    cycle, details = await bench.outcome(0, 2)
    clamped = field(int(dut.rb_clamped.value), 0, 10)
    dut._log.info(f"slot ending {details['outcome']} in clock {cycle}: CLAMPED {clamped}")
    assert details["outcome"] == DIVERGING and clamped == 0
    bench.enable = 0
    bench.check_clean()


def own_at(bench, cycle):
    """engine_own in the given clock."""
    found = 0
    for when, name, details in bench.events:
        if name == "own" and when <= cycle:
            found = details["value"]
    return found


def status_at(bench, cycle):
    """(BUSY, BRANCH) of ENG_SLOT_STATUS in the given clock."""
    found = (None, None)
    for when, name, details in bench.events:
        if name == "status" and when <= cycle:
            found = (details["busy"], details["branch"])
    return found


async def solve_ends_late(bench, branch, after):
    """Let the slot's solve end with ERROR_GREW in the next-to-last clock, so its rollback stops it after the boundary."""
    await bench.until(lambda: bench.find("start", after=after, unit="solver", op="solve") is not None)
    decide, _ = [(c, d) for c, d in bench.find_all("decide") if c <= bench.cycle][-1]
    _, last, _ = slot_clocks(bench, decide)
    _, _, unit_branch, op = bench.running[SOLVER]
    assert unit_branch == branch
    bench.running[SOLVER] = (last - 1, ERROR_GREW, unit_branch, op)
    return last


@cocotb.test()
async def late_build_slot_status(dut):
    """A build slot that starts late behind a rollback shows BUSY and its branch from the clock after the stop."""
    bench = await new_bench(dut)
    bench.enable = 1
    await bench.until(lambda: bench.find("start", unit="capture") is not None)
    bench.build_pulse = 1 << 2
    last = await solve_ends_late(bench, 0, 0)
    cycle, details = await bench.outcome(0, 1)
    bench.enable = 0
    await bench.outcome(2, 1)
    stop = last + 1
    load, _ = bench.find("start", unit="solver", op="load")
    dut._log.info(f"slot end {last}, rollback stop in {cycle}, build load in {load}")
    assert details["outcome"] == ERROR_GREW and cycle == stop
    assert bench.find("rollback", branch=0)[0] == stop
    assert load > stop

    # Look at every clock from the first grant to the build's stop
    grant = slot_clocks(bench, bench.find("decide")[0])[2]
    build_stop = bench.find("evt_outcome", branch=2)[0]
    for clock in range(grant + 1, build_stop + 1):
        busy, branch = status_at(bench, clock)
        expected = 0 if clock <= stop else 2
        assert busy == 1, f"BUSY low in clock {clock}, slot stop {stop}, build stop {build_stop}"
        assert branch == expected, f"BRANCH {branch} in clock {clock}, expected {expected}"
    dut._log.info(f"BUSY high from clock {grant + 1} to {build_stop}, BRANCH 2 from {stop + 1}")
    bench.check_clean()


@cocotb.test()
async def late_slot_after_rollback(dut):
    """A slot that starts right after a rollback is not charged with a trip of the rolled-back table.

    The scheduler answers in the boundary clock here, so the grant comes before the rollback stop
    and the next slot on the branch starts late.
    """
    bench = await new_bench(dut)
    bench.sched_latency = 0
    bench.compare_pending[0] = 1
    bench.enable = 1
    last = await solve_ends_late(bench, 0, 0)
    bench.at(last, ("soft_reset", 0), 1)
    bench.at(last + 1, ("soft_reset", 0), 0)
    cycle, details = await bench.outcome(0, 1)
    stop = last + 1
    assert details["outcome"] == ERROR_GREW and cycle == stop
    assert bench.find("rollback", branch=0)[0] == stop
    cycle, details = await bench.outcome(0, 2)
    bench.enable = 0
    own_rise = bench.find("own", after=stop + 1, value=1)[0]
    dut._log.info(f"soft reset in clock {last}, rollback stop in {stop}, next slot owns from {own_rise} "
                  f"and ends {details['outcome']} in clock {cycle}")
    assert own_rise == stop + 2
    assert details["outcome"] == OK, "the late slot was charged with the trip of the rolled-back table"
    assert status_at(bench, stop + 1) == (1, 0), "BUSY low between the rollback and the late slot"
    assert bench.find("rollback", after=stop + 1) is None
    bench.check_clean()


@cocotb.test()
async def build_ends_trial(dut):
    """A build swap drops the trip remembered during the trial, before the store clears COMPARE_PENDING."""
    bench = await new_bench(dut)
    bench.enable = 1
    await bench.outcome(0, 1)
    bench.enable = 0
    await bench.until(lambda: bench.compare_pending[0] == 1)
    await bench.until(lambda: not bench.busy(0, bench.cycle) and not int(dut.engine_own.value))

    # Trip between slots while the table is on trial, then build
    bench.at(bench.cycle + 2, ("tripped", 0), 1)
    bench.at(bench.cycle + 4, ("tripped", 0), 0)
    await ClockCycles(dut.clk, 8)
    after = bench.cycle
    count = field(int(dut.rb_count.value), 0, 16)
    bench.build_pulse = 1
    await bench.until(lambda: bench.find("start", after=after, unit="build") is not None)
    load = bench.find("start", after=after, unit="solver", op="load")[0]
    _, _, unit_branch, op = bench.running[BUILD]
    boundary = load - 2
    last = boundary + bench.slot_len - 1
    bench.running[BUILD] = (last - 3, OK, unit_branch, op)
    bench.at(last - 1, "enable", 1)
    cycle, details = await bench.outcome(0, count + 1)
    swap = bench.find("swap", after=after)
    dut._log.info(f"build load in clock {load}, slot end {last}, outcome {details['outcome']} in clock {cycle}, "
                  f"swap {swap}")
    assert details["outcome"] == OK and swap is not None and swap[0] == last - 2
    swap = swap[0]

    # The next slot on the branch starts before the build's commit clears COMPARE_PENDING
    cycle, details = await bench.outcome(0, count + 2)
    bench.enable = 0
    dut._log.info(f"build swap in clock {swap}, next slot outcome {details['outcome']} in clock {cycle}")
    assert details["outcome"] != TRIPPED, "the slot after the build was charged with a trip of the replaced table"
    assert bench.find("rollback", after=after) is None
    bench.check_clean()


RANDOM_CLOCKS = 20000


@cocotb.test()
async def random_events(dut):
    """Trips, soft resets, enables, builds, refusals and unit times at random over the shortest slots.

    The grid's own assertions catch a grant that meets a waiting one and a slot not taken up by
    the next boundary. BUSY must be high from the clock after every grant to the slot's ownership.
    """
    rng = random.Random(11)
    bench = await new_bench(dut)
    bench.slot_len = MIN_SLOT_LEN
    bench.settle = 4
    refusals = {CAPTURE: [CLIPPED, LOW_POWER], ALIGN: [ALIGN_WEAK], ACCUM: [BAD_SETTINGS],
                SOLVER: [ERROR_GREW, ILL_CONDITIONED], BUILD: [DIVERGING]}

    # Let the solve run long at times, so that an event meets it late in the slot
    def plan_units():
        for unit in range(5):
            longest = 250 if unit == SOLVER else 60
            while len(bench.plan[unit]) < 4:
                outcome = rng.choice(refusals[unit]) if rng.random() < 0.1 else OK
                bench.plan[unit].append((rng.randint(3, longest), outcome))

    # Pulse trips and soft resets for a few clocks
    def pulse(name, branch, cycle):
        if not getattr(bench, name)[branch]:
            getattr(bench, name)[branch] = 1
            bench.at(cycle + rng.randint(1, 6), (name, branch), 0)

    # Aim some trips and soft resets at the last clocks of a slot, where a stop can make the next one late
    boundary = {"count": None, "aim": None}

    def each_clock(cycle):
        plan_units()
        count = int(dut.slot_count.value)
        if count != boundary["count"]:
            boundary["count"] = count
            boundary["aim"] = cycle + MIN_SLOT_LEN - rng.randint(2, 4) if rng.random() < 0.7 else None
        if cycle == boundary["aim"]:
            pulse(rng.choice(("tripped", "tripped", "soft_reset")), int(dut.slot_branch.value), cycle)
        for branch in range(BRANCHES):
            if rng.random() < 0.0003:
                pulse("tripped", branch, cycle)
            if rng.random() < 0.0001:
                pulse("soft_reset", branch, cycle)
            if rng.random() < 0.002:
                bench.compare_pending[branch] ^= 1
        if rng.random() < 0.001:
            bench.enable ^= 1 << rng.randrange(BRANCHES)
        if rng.random() < 0.002:
            bench.sched_latency = rng.choice((0, 0, 0, 1, 2))

        # Request a build only where the register file would accept it
        own = int(dut.engine_own.value)
        building = int(dut.rb_build_busy.value)
        branch = rng.randrange(BRANCHES)
        if rng.random() < 0.002 and not building and not own >> branch & 1 and not bench.busy(branch, cycle):
            bench.build_pulse = 1 << branch

    bench.enable = 0b1011
    bench.each_clock = each_clock
    start = bench.cycle
    for done in range(0, RANDOM_CLOCKS, 2000):
        await ClockCycles(dut.clk, 2000)
        records = len(bench.find_all("evt_outcome", after=start))
        dut._log.info(f"{done + 2000} random clocks, {records} outcomes recorded")
    bench.each_clock = None
    bench.enable = 0
    end = bench.cycle
    await ClockCycles(dut.clk, 2 * MIN_SLOT_LEN)

    # Check BUSY from every grant to the ownership of its slot
    grants = bench.find_all("grant", after=start)
    late = 0
    for grant, details in grants:
        if grant > end:
            continue
        bit = 1 << details["branch"]
        rise = grant + 1 if own_at(bench, grant + 1) & bit else next(
            (cycle for cycle, name, own in bench.events if name == "own" and cycle > grant and own["value"] & bit),
            None)
        assert rise is not None, f"grant of branch {details['branch']} in clock {grant} never took ownership"
        late += any(grant <= cycle <= grant + 2 for cycle, _ in bench.find_all("evt_outcome", after=grant - 1))
        for clock in range(grant + 1, rise + 1):
            assert status_at(bench, clock)[0] == 1, f"BUSY low in clock {clock} after the grant in clock {grant}"
    kinds = {}
    for _, details in bench.find_all("evt_outcome", after=start):
        kinds[details["outcome"]] = kinds.get(details["outcome"], 0) + 1
    dut._log.info(f"{len(grants)} grants, {late} of them in or just before the stop of the slot before, "
                  f"outcomes {sorted(kinds.items())}")
    bench.check_clean()


def test_job_seq():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_job_seq_tb", "test_job_seq", here,
        filelists=("rtl/common.f", "rtl/ctrl.f"),
        extra_sources=(here / "sdf_job_seq_tb.sv",),
        build_name="job-seq")
