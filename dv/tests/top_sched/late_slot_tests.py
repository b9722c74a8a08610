# Slot that starts late after a rollback

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from tb.bench import resolved
from tests.top_corner.corner_util import branch_address, value
from tests.top_sched.engine_top import SWAP_CLOCKS, TRIPPED, TopRun, carrier_plan, now_clock, outcome_text

BASIS = 8
SLOT_ACCEPT = 13312
ERR_RATIO = 0x40000000
ERROR_GREW = 5

# A rollback stops the slot two clocks after the solver's outcome or cancel
ROLLBACK_AFTER_CHECK = 2

# The trip falls this many clocks before the solver's error check, while the comparison is pending
TRIP_BEFORE_CHECK = 3
TRIES = 3

CARRIERS = carrier_plan(16 * SLOT_ACCEPT)

# A full-scale sample of carrier 0 in a quiet stretch of every carrier trips the peak limit with
# exactly its two largest pairs, whatever the table in service
SPIKE = 30000
QUIET = 30
PEAK_LIMIT = 718_000_000

# irq follows its event by three clocks, and a swap's done event comes in the flip clock
IRQ_AFTER_EVENT = 3
SWAP_DONE_AFTER_SWAP = SWAP_CLOCKS + 1
SWAP_DONE_EVENT = value("SDF_EVT_SWAP_DONE_MASK")
TRIP_EVENT = value("SDF_EVT_TRIP_MASK")
ROLLBACK_EVENT = value("SDF_EVT_ENG_ROLLBACK_MASK")
TRIPPED_STATUS = value("SDF_BR_STATUS_TRIPPED_MASK")
TRIP_CLEAR = value("SDF_BR_CMD_TRIP_CLEAR_MASK")
BUILD = value("SDF_ENG_BR_CMD_BUILD_MASK")
BUSY = value("SDF_ENG_SLOT_STATUS_BUSY_MASK")
BRANCH_SHIFT = value("SDF_ENG_SLOT_STATUS_BRANCH_SHIFT")
BRANCH_MASK = value("SDF_ENG_SLOT_STATUS_BRANCH_MASK")

# Register reads sample in access clock 3, and a command reaches the branch in access clock 4
SAMPLE_CLOCK = 3
COMMAND_CLOCK = 4

# The build that waits at the boundary after the short slot
BUILD_BRANCH = 1


class IrqWatch:
    """Falling-edge clock of every rise of irq[0]."""

    def __init__(self, dut):
        self.dut = dut
        self.rises = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        last = 0
        while True:
            await FallingEdge(self.dut.clk)
            level = (resolved(self.dut.irq.value) or 0) & 1
            if level and not last:
                self.rises.append(now_clock())
            last = level

    async def wait(self, count, limit):
        while len(self.rises) <= count:
            assert now_clock() < limit, f"no irq of branch 0 by clock {limit}"
            await ClockCycles(self.dut.clk, 8)
        return self.rises[count]

    def stop(self):
        self.task.cancel()


class LateSlot:
    """Branch 0 adapting alone, with a short slot tripped in clock E - 1 while its solver runs.

    ENG_ERR_RATIO 0 makes a solve on a pending comparison end with OUTCOME_ERROR_GREW at its
    check of the error, which gives the clock of that check after the switch strobe. A later slot
    is then cut so that its clock E falls just before the check, and a spike on the carrier input
    trips the branch in E - 1. The comparison is still pending and the solver is cancelled, so X
    is E + 1. The scheduler answers in E + 4, so only a build that waits at the boundary E + 1
    can start late.
    """

    def __init__(self, run):
        self.run = run
        self.dut = run.dut
        self.engine = run.engine
        self.irq = IrqWatch(run.dut)
        self.delay = None
        self.offset = None
        self.end = None
        self.strobe = None
        self.slots_between = 0
        self.count = None

    async def events(self, mask):
        await self.engine.write(branch_address(0, "SDF_BR_EVT_FLAG"), 0xFFFFFFFF)
        await self.engine.write(branch_address(0, "SDF_BR_EVT_ENABLE"), mask)

    async def falling(self, clock):
        """Return at the falling edge of the given clock."""
        assert now_clock() < clock, f"clock {clock} has passed, now {now_clock()}"
        if clock - now_clock() > 4:
            await ClockCycles(self.dut.clk, clock - now_clock() - 3)
        while True:
            await FallingEdge(self.dut.clk)
            if now_clock() >= clock:
                assert now_clock() == clock, f"missed clock {clock}"
                return

    async def bench_offset(self):
        await FallingEdge(self.dut.clk)
        await ReadOnly()
        self.offset = now_clock() - self.run.bench.clock
        await FallingEdge(self.dut.clk)

    def handshakes(self):
        """Clock of the last handshake of carrier 0, which repeats every three clocks."""
        return self.run.bench.lane(0, 0).accepted[-1] + self.offset

    def spike_at(self, handshake):
        """Put the spike on carrier 0 at the handshake of the given clock, with quiet carriers around it."""
        bench = self.run.bench
        first = bench.lane(0, 0)
        last = first.accepted[-1]
        ahead, phase = divmod(handshake - self.offset - last, 3)
        assert phase == 0, f"clock {handshake} is not a handshake clock"
        assert ahead > QUIET + 40, "the spike is too close to place"
        position = first.position + ahead - 1
        for carrier in range(4):
            lane = bench.lane(0, carrier)
            assert lane.position == first.position and lane.accepted[-1] == last, "carriers out of step"
            lane.i[position - QUIET:position + QUIET] = 0
            lane.q[position - QUIET:position + QUIET] = 0
        first.i[position] = SPIKE

    async def calibrate_trip(self):
        """Clocks from the spike's handshake to the trip, with adaptation off."""
        await self.bench_offset()
        await self.events(TRIP_EVENT)
        count = len(self.irq.rises)
        target = now_clock() + 300
        handshake = target + (self.handshakes() - target) % 3
        self.spike_at(handshake)
        rise = await self.irq.wait(count, handshake + 2000)
        self.delay = rise - IRQ_AFTER_EVENT - handshake
        self.run.log.info(f"spike taken in clock {handshake} tripped branch 0 in clock "
                          f"{rise - IRQ_AFTER_EVENT}, {self.delay} clocks later")
        await self.clear_trip()

    async def clear_trip(self):
        await ClockCycles(self.dut.clk, 200)
        await self.engine.write(branch_address(0, "SDF_BR_CMD"), TRIP_CLEAR)
        status = await self.engine.bank_status(0)
        assert not status & TRIPPED_STATUS, f"BR_STATUS 0x{status:x}: TRIPPED still high after the clear"

    async def first_end(self):
        """Start the grid and return the clock E of the first slot, which must swap."""
        await self.events(SWAP_DONE_EVENT)
        count = len(self.irq.rises)
        await self.engine.control(0, True)
        rise = await self.irq.wait(count, now_clock() + 3 * SLOT_ACCEPT)
        code, _ = await self.engine.outcome(0)
        assert code == 0, f"first slot of branch 0 ended {outcome_text(code)}"
        self.end = rise - IRQ_AFTER_EVENT - SWAP_DONE_AFTER_SWAP
        self.run.log.info(f"first slot of branch 0 swapped at its end in clock {self.end}")

    async def strobe_after(self, clock):
        while True:
            strobes = [c for c, _ in self.run.monitor.since(clock)]
            if strobes:
                return strobes[0]
            await ClockCycles(self.dut.clk, 16)

    async def rolled_back(self, length=SLOT_ACCEPT, ratio=0, action=None):
        """Accepted slot, then a slot of the given length with the given error ratio.

        self.end is the clock E of the slot before the accepted one, and action(end) runs the
        access of the case. Returns (X or None, end of the second slot, its outcome, the outcome
        count before it). The slot after it becomes the accepted slot of the next call.
        """
        engine = self.engine
        accepted_end = self.end + SLOT_ACCEPT
        end = accepted_end + length

        # Let the accepted slot compare with the normal ratio and the next one with the given one
        await self.strobe_after(self.end)
        await engine.set("ENG_ERR_RATIO", ratio)
        await engine.set("ENG_SLOT_LEN", length)
        await self.run.wait_until(accepted_end + 8)
        await engine.set("ENG_SLOT_LEN", SLOT_ACCEPT)
        code, count = await engine.outcome(0)
        assert code == 0, f"the slot before the second one ended {outcome_text(code)}"
        await self.events(ROLLBACK_EVENT)
        irq_count = len(self.irq.rises)

        # The slot has taken its ratio by its strobe, so restore it for the slot after
        self.strobe = await self.strobe_after(accepted_end)
        await engine.set("ENG_ERR_RATIO", ERR_RATIO)
        if action is not None:
            await action(end)

        # Take the stop clock from the rollback event
        await self.run.wait_until(end + 300)
        stop = self.irq.rises[irq_count] - IRQ_AFTER_EVENT if len(self.irq.rises) > irq_count else None
        # A late slot that finds the branch still tripped can have ended by now as well
        code, seen = await engine.outcome(0)
        assert seen in (count + 1, count + 2), f"{seen - count} outcomes recorded since the slot began"
        code = code if seen == count + 1 else None
        place = "none" if stop is None else f"{stop - end:+d} from its end, {stop - self.strobe} from its strobe"
        ended = "not read" if code is None else outcome_text(code)
        self.run.log.info(f"slot of {length} clocks strobed in clock {self.strobe} and ended in clock {end}: "
                          f"{ended}, rollback event {place}")
        self.end = end
        return stop, end, code, count

    async def late_start(self, action):
        """Trip a short slot in clock E - 1 before its error check, and run the case around it.

        Returns (X, E). action(end) sets slots_between to the slots that it places before the next
        slot of branch 0.
        """
        stop, end, code, _ = await self.rolled_back()
        assert code == ERROR_GREW and stop is not None, f"full slot ended {outcome_text(code)}"
        check = stop - ROLLBACK_AFTER_CHECK - self.strobe
        strobe_offset = self.strobe - (end - SLOT_ACCEPT)
        longest = strobe_offset + check - TRIP_BEFORE_CHECK + 1
        self.run.log.info(f"error check {check} clocks after the strobe, strobe {strobe_offset} clocks after "
                          f"the slot before")

        # Move the spike a clock at a time until the trip stops the slot in E - 1
        for _ in range(TRIES):
            self.slots_between = 0

            # Shorten the slot so that a handshake falls the trip delay before its last clock
            length = longest
            while (self.end + SLOT_ACCEPT + length - 1 - self.delay - self.handshakes()) % 3:
                length -= 1

            async def trip_and_act(end):
                self.spike_at(end - 1 - self.delay)
                await action(end)

            stop, end, code, count = await self.rolled_back(length, ERR_RATIO, trip_and_act)
            if stop == end + 1:
                break
            early = stop is not None and stop <= end
            self.run.log.info(f"the trip stopped the slot {'early' if early else 'late or not at all'}, "
                              f"moving it a clock {'later' if early else 'earlier'}")
            self.delay += -1 if early else 1
            await self.run.wait_until(end + 400)
            await self.engine.write(branch_address(0, "SDF_BR_CMD"), TRIP_CLEAR)
            self.end = end + (1 + self.slots_between) * SLOT_ACCEPT
            await self.run.wait_until(self.end + 100)
        else:
            raise AssertionError(f"the trip did not stop the short slot in clock E - 1 in {TRIES} tries")
        assert code in (TRIPPED, None), f"the short slot ended {outcome_text(code)}, not tripped"
        self.count = count
        return stop, end

    async def next_outcome(self, end):
        """Outcome of the next slot of branch 0 after the short one."""
        await self.run.wait_until(end + SLOT_ACCEPT + 100)
        after, later = await self.engine.outcome(0)
        assert later == self.count + 2, f"{later - self.count - 1} outcomes for the slot after the rollback"
        self.run.log.info(f"the slot after the short one ended {outcome_text(after)}")
        return after


async def start(dut):
    run = TopRun(dut)
    await run.start(carriers=CARRIERS, carrier_branches=(0,))
    await run.program(SLOT_ACCEPT, basis=BASIS)
    late = LateSlot(run)
    await run.engine.write(branch_address(0, "SDF_BR_PROT_PEAK_LIMIT"), PEAK_LIMIT)
    await late.calibrate_trip()
    await late.first_end()
    return run, late


@cocotb.test()
async def busy_through_late_start(dut):
    """A build that waits at the boundary E + 1 starts late, and ENG_SLOT_STATUS shows it in X + 1."""
    run, late = await start(dut)
    seen = {}

    # Request a build on another branch, then read ENG_SLOT_STATUS so that it samples X + 1 = E + 2
    async def build_and_read(end):
        late.slots_between = 1
        await run.engine.set_branch(BUILD_BRANCH, "ENG_BR_CMD", BUILD)
        await late.falling(end + 2 - SAMPLE_CLOCK)
        address = value("SDF_ENG_BASE") + value("SDF_ENG_SLOT_STATUS")
        data, error, _ = await run.apb.transfer(address, False, drive_now=True)
        assert not error, "PSLVERR on ENG_SLOT_STATUS"
        seen["status"] = data

        # Clear the trip, so the slot after the build is not stopped by it
        await ClockCycles(dut.clk, 40)
        await run.engine.write(branch_address(0, "SDF_BR_CMD"), TRIP_CLEAR)

    stop, end = await late.late_start(build_and_read)
    status = seen["status"]
    run.log.info(f"rollback stop in clock {stop}, ENG_SLOT_STATUS 0x{status:08x} in clock X + 1 = {stop + 1}")

    # Check the build's own outcome
    await run.wait_until(end + SLOT_ACCEPT + 100)
    code, _ = await run.engine.outcome(BUILD_BRANCH)
    late.irq.stop()
    run.stop()
    assert status & BUSY, f"BUSY low in clock X + 1 = {stop + 1} while the build slot waits"
    branch = (status & BRANCH_MASK) >> BRANCH_SHIFT
    assert branch == BUILD_BRANCH, f"BRANCH {branch} in clock X + 1, not the build's branch {BUILD_BRANCH}"
    assert code == 0, f"the build that started late ended {outcome_text(code)}"


@cocotb.test()
async def slot_after_stop_not_charged(dut):
    """TRIPPED is high in X and X + 1, the first two clocks of the next slot, and that slot is not charged."""
    run, late = await start(dut)

    # Clear the trip with a strobe in E + 2, so TRIPPED is high in X and X + 1 and low from X + 2
    async def trip_and_clear(end):
        await late.falling(end + 2 - COMMAND_CLOCK)
        address = branch_address(0, "SDF_BR_CMD")
        _, error, _ = await run.apb.transfer(address, True, TRIP_CLEAR, drive_now=True)
        assert not error, "PSLVERR on BR_CMD.TRIP_CLEAR"

    _, end = await late.late_start(trip_and_clear)
    code = await late.next_outcome(end)
    status = await run.engine.bank_status(0)
    late.irq.stop()
    run.stop()
    assert not status & TRIPPED_STATUS, "the trip clear in clock X + 1 was refused, so the case was not set up"
    assert code != TRIPPED, "the slot after the stop was charged with a trip cleared before its grant"
