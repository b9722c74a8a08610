# Job sequencer under swaps of other branches and soft resets, in every slot state

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from test_job_seq import (ACCUM, ALIGN, CAPTURE, CLOCK_PS, COMMIT_CLOCKS, ERROR_GREW, OK, SOLVER,
                          SWAP_CLOCKS, TRIPPED, UNIT_CLOCKS, Bench)

SLOT_LEN = 256
FAST = 2

# Branches 0 and 1 take the slots, and branches 2 and 3 swap beside them
SWAPPING = (2, 3)
SWAP_PERIOD = SWAP_CLOCKS + 1
PHASES = SWAP_PERIOD // len(SWAPPING)
SCENARIO_CLOCKS = 4 * SLOT_LEN + 200


class StateBench(Bench):
    """Bench that can be reset and started again on the clock of the first run."""

    async def begin(self, first):
        dut = self.dut
        if not first:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.drive()
        if first:
            cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.task = cocotb.start_soon(self.run())

    def end(self):
        self.task.cancel()


async def scenario(bench, rollback=True):
    """Four slots from reset, with every state of the sequencer in them.

    Slot 1 adapts branch 0 and swaps. Slot 2 adapts branch 1 with fast units, so its solve
    waits for the commit of slot 1. A build of branch 0, requested in slot 2, takes slot 3
    and waits for the commit of slot 2 before its load. Slot 4 adapts branch 1 again, and with
    rollback its solve ends with a grown error, so the slot waits for the solver and rolls back.
    """
    bench.slot_len = SLOT_LEN
    bench.grant_plan = [0, 1, 1]
    bench.enable = 0b11

    # Slot 1
    await bench.outcome(0, 1)

    # Slot 2, with the build request after its strobe
    for unit in (CAPTURE, ALIGN, ACCUM):
        bench.plan[unit] = [(FAST, OK)]
    await bench.until(lambda: bench.find("strobe", branch=1) is not None)
    bench.build_pulse = 1
    await bench.outcome(1, 1)

    # Slot 3, the build
    for unit in (CAPTURE, ALIGN, ACCUM):
        bench.plan[unit] = []
    await bench.outcome(0, 2)

    # Slot 4, with ENABLE cleared in its last clock so that the grid stops after it
    if rollback:
        bench.plan[SOLVER] = [(UNIT_CLOCKS[SOLVER], ERROR_GREW)]
    await bench.until(lambda: len(bench.find_all("decide")) == 3)
    bench.at(bench.find_all("decide")[2][0] + SLOT_LEN - 1, "enable", 0)
    await bench.outcome(1, 2)
    await bench.until(lambda: not any(bench.busy(b, bench.cycle) for b in (0, 1)) and SOLVER not in bench.running)
    await ClockCycles(bench.dut.clk, 4)


def slot_log(bench):
    """Every sequencer event of the run, with the clock counted from its reset."""
    return [(cycle, kind, tuple(sorted(details.items()))) for cycle, kind, details in bench.events]


def outcomes(bench):
    return [(d["branch"], d["outcome"]) for _, d in bench.find_all("evt_outcome")]


@cocotb.test()
async def other_branch_swaps(dut):
    """Swaps of branches 2 and 3 starting in every clock of four slots change nothing the sequencer does."""
    bench = StateBench(dut)
    await bench.begin(first=True)
    await scenario(bench)
    bench.end()
    reference = slot_log(bench)
    expected = [(0, OK), (1, OK), (0, OK), (1, ERROR_GREW)]
    assert outcomes(bench) == expected, f"reference outcomes {outcomes(bench)}"
    load = bench.find("start", unit="solver", op="load")[0]
    solve = bench.find("start", unit="solver", op="solve", branch=1)[0]
    dut._log.info(f"reference run: {len(reference)} events, solve of slot 2 in clock {solve}, "
                  f"load of slot 3 in clock {load}, rollback in clock {bench.find('rollback')[0]}")
    assert bench.find("done", unit="accum", after=solve - COMMIT_CLOCKS)[0] < solve - 2, (
        "the solve of slot 2 did not wait for the commit")
    bench.check_clean()

    for phase in range(PHASES):
        bench = StateBench(dut)
        await bench.begin(first=False)

        # Keep each swapping branch busy for 65 clocks out of every 66
        for index, branch in enumerate(SWAPPING):
            for start in range(2 + phase + index * PHASES, SCENARIO_CLOCKS, SWAP_PERIOD):
                bench.at(start, ("busy_until", branch), start + SWAP_CLOCKS - 1)
        await scenario(bench)
        bench.end()
        log = slot_log(bench)
        commands = [(c, k, d) for c, k, d in log if k in ("swap", "rollback") and dict(d)["branch"] in SWAPPING]
        assert not commands, f"phase {phase}: bank commands to a swapping branch {commands[:3]}"
        difference = next((index for index, (seen, wanted) in enumerate(zip(log, reference)) if seen != wanted),
                          None if len(log) == len(reference) else min(len(log), len(reference)))
        assert difference is None, (
            f"phase {phase}: event {difference} differs: {log[difference:difference + 2]} against "
            f"{reference[difference:difference + 2]}")
        bench.check_clean()
        dut._log.info(f"phase {phase}: swaps of branches 2 and 3 from clock {2 + phase}, the slots unchanged")


# Unit that the stop of each state cancels
RUNNING_UNIT = {"capture": "capture", "alignment": "align", "accumulation": "accum", "solve": "solver",
                "build": "build"}


def windows(bench):
    """A clock inside each state of the reference run, with the slot and branch of that state."""
    first = lambda kind, **match: bench.find(kind, **match)[0]
    strobe0 = first("strobe", branch=0)
    own0 = first("own", value=1)
    targets = [
        ("wait for the bank", 1, 0, own0 + 1),
        ("settle", 1, 0, strobe0 + 6),
        ("capture", 1, 0, first("start", unit="capture", branch=0) + 20),
        ("alignment", 1, 0, first("start", unit="align", branch=0) + 15),
        ("accumulation", 1, 0, first("start", unit="accum", branch=0) + 30),
        ("solve", 1, 0, first("start", unit="solver", op="solve", branch=0) + 12),
        ("build", 1, 0, first("start", unit="build", branch=0) + 17),
    ]
    build_done = first("done", unit="build")
    slot_end = first("evt_outcome", branch=0)
    targets.append(("ready", 1, 0, (build_done + slot_end) // 2))

    # Slot 2 waits for the commit before its solve
    accum_done = bench.find("done", unit="accum", after=slot_end)[0]
    solve = first("start", unit="solver", op="solve", branch=1)
    targets.append(("solve wait", 2, 1, (accum_done + solve) // 2))

    # Slot 3 waits for the commit of slot 2 before its load
    second_end = first("evt_outcome", branch=1)
    load = first("start", unit="solver", op="load")
    load_done = bench.find("done", unit="solver", after=load)[0]
    targets.append(("load wait", 3, 0, (second_end + 1 + load) // 2))
    targets.append(("load", 3, 0, (load + load_done) // 2))
    return targets


@cocotb.test()
async def soft_reset_in_every_state(dut):
    """A soft reset of the slot's branch in each state ends an adaptation slot as tripped with no swap,
    leaves a build slot to swap, and the branch's next slot runs to its swap."""
    bench = StateBench(dut)
    await bench.begin(first=True)
    await scenario(bench, rollback=False)
    bench.end()
    assert outcomes(bench) == [(0, OK), (1, OK), (0, OK), (1, OK)], f"reference outcomes {outcomes(bench)}"
    targets = windows(bench)
    dut._log.info("soft reset clocks: " + ", ".join(f"{name} {clock}" for name, _, _, clock in targets))
    bench.check_clean()

    for name, slot, branch, clock in targets:
        bench = StateBench(dut)
        await bench.begin(first=False)
        bench.at(clock, ("soft_reset", branch), 1)
        bench.at(clock + 2, ("soft_reset", branch), 0)
        await scenario(bench, rollback=False)
        bench.end()
        seen = outcomes(bench)
        dut._log.info(f"soft reset of branch {branch} in the {name} of slot {slot}, clock {clock}: outcomes {seen}")

        # Find the record of the slot that met the reset
        records = [(c, d["outcome"]) for c, d in bench.find_all("evt_outcome", branch=branch)]
        after = [(c, code) for c, code in records if c >= clock]
        assert after, f"{name}: no outcome recorded after the soft reset"
        stop, code = after[0]
        swaps = [c for c, d in bench.find_all("swap", branch=branch) if clock <= c <= stop]
        assert not bench.find_all("rollback"), f"{name}: rollback without a pending comparison"
        if slot == 3:
            assert code == OK and swaps == [stop], f"{name}: build ended {code} with swaps {swaps}"
        else:
            assert code == TRIPPED, f"{name}: outcome {code}, expected {TRIPPED}"
            running = RUNNING_UNIT.get(name)
            cancels = [d["unit"] for c, d in bench.find_all("cancel") if clock < c <= stop]
            if running:
                assert running in cancels, f"{name}: {running} not cancelled, cancels {cancels}"
            assert not swaps, f"{name}: swap in clock {swaps} after the soft reset"
            assert stop < clock + SLOT_LEN, f"{name}: outcome in clock {stop}, reset in {clock}"
            assert bench.find("strobe", after=clock + 1, branch=branch) is None or \
                bench.find("strobe", after=clock + 1, branch=branch)[0] > stop, f"{name}: switch turned after the reset"

        # Every later slot of the branch swaps
        for later, code in after[1:]:
            assert code == OK, f"{name}: later slot of branch {branch} ended {code}"
            assert bench.find("swap", branch=branch, after=later) is not None
        assert len(records) == 2, f"{name}: {len(records)} outcomes on branch {branch}"
        bench.check_clean()
