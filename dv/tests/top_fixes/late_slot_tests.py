# Slot that starts late after a rollback

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from tb.bench import resolved
from tests.top_corner.corner_util import branch_address, value
from tests.top_sched.engine_top import (CAPTURE, SETTLE, SWAP_CLOCKS, TRIPPED, TopRun, carrier_plan, now_clock,
                                        outcome_text)

# A 24-term slot with room for the build, and the middle of its solve counted from the strobe
BASIS = 24
SLOT_ACCEPT = 24576
MID_SOLVE = SETTLE + CAPTURE // 2 + 3 * (937 + 32) + 200 + 11 * (937 + 16) + 74 + 2700

# The strobe of a slot that follows a swap on its branch waits for the bank
STROBE_AFTER_END = SWAP_CLOCKS + 2

# A short slot that ends in the middle of its solve, so a trip in its last clock cancels the solver
SLOT_SHORT = STROBE_AFTER_END + MID_SOLVE

CARRIERS = carrier_plan(16 * SLOT_ACCEPT)

# A full-scale sample of carrier 0 in a quiet stretch of every carrier trips the peak limit with
# exactly its two largest pairs, whatever the table in service
SPIKE = 30000
QUIET = 30
PEAK_LIMIT = 718_000_000

# irq follows its event by two clocks, and a swap's done event follows its request by 65
IRQ_AFTER_EVENT = 2
SWAP_DONE_EVENT = value("SDF_EVT_SWAP_DONE_MASK")
TRIP_EVENT = value("SDF_EVT_TRIP_MASK")
ROLLBACK_EVENT = value("SDF_EVT_ENG_ROLLBACK_MASK")
TRIPPED_STATUS = value("SDF_BR_STATUS_TRIPPED_MASK")
TRIP_CLEAR = value("SDF_BR_CMD_TRIP_CLEAR_MASK")
BUSY = value("SDF_ENG_SLOT_STATUS_BUSY_MASK")
BRANCH_SHIFT = value("SDF_ENG_SLOT_STATUS_BRANCH_SHIFT")
BRANCH_MASK = value("SDF_ENG_SLOT_STATUS_BRANCH_MASK")

# Register reads sample in access clock 3, and a command reaches the branch in access clock 4
SAMPLE_CLOCK = 3
COMMAND_CLOCK = 4
ATTEMPTS = 3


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
    """Branch 0 adapting alone, with a trip placed in the last clock of a short slot."""

    def __init__(self, run):
        self.run = run
        self.dut = run.dut
        self.engine = run.engine
        self.irq = IrqWatch(run.dut)
        self.delay = None
        self.offset = None
        self.end = None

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

    def spike_at(self, handshake):
        """Put the spike on carrier 0 at the handshake of the given clock, with quiet carriers around it."""
        bench = self.run.bench
        target = handshake - self.offset
        first = bench.lane(0, 0)
        last = first.accepted[-1]
        ahead, phase = divmod(target - last, 3)
        assert phase == 0, f"clock {handshake} is not a handshake clock"
        position = first.position + ahead - 1
        assert ahead > QUIET + 40, "the spike is too close to place"
        for carrier in range(4):
            lane = bench.lane(0, carrier)
            assert lane.position == first.position and lane.accepted[-1] == last, "carriers out of step"
            lane.i[position - QUIET:position + QUIET] = 0
            lane.q[position - QUIET:position + QUIET] = 0
        first.i[position] = SPIKE

    def next_handshake(self, clock):
        """First handshake clock at or after the given clock."""
        last = self.run.bench.lane(0, 0).accepted[-1] + self.offset
        return clock + (last - clock) % 3

    async def calibrate(self):
        """Clocks from the spike's handshake to the trip, with adaptation off."""
        await self.bench_offset()
        await self.events(TRIP_EVENT)
        count = len(self.irq.rises)
        handshake = self.next_handshake(now_clock() + 300)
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
        self.end = rise - IRQ_AFTER_EVENT - SWAP_CLOCKS
        self.run.log.info(f"first slot of branch 0 swapped at its end in clock {self.end}")

    async def attempt(self, action):
        """Accepted slot, short slot tripped in its last clock, and the late slot after its rollback.

        self.end is the clock E of the slot before the accepted one. action(short_end) runs the
        access of the case. Returns (X, outcome of the short slot, outcome of the late slot).
        """
        engine = self.engine
        accepted_end = self.end + SLOT_ACCEPT

        # Give the short slot a length that puts its last clock one trip delay after a handshake
        short_end = accepted_end + SLOT_SHORT
        while (short_end - 1 - self.delay - self.next_handshake(short_end - 1 - self.delay)) != 0:
            short_end += 1
        await self.run.wait_until(self.end + 200)
        await engine.set("ENG_SLOT_LEN", short_end - accepted_end)
        await self.run.wait_until(accepted_end + 200)
        await engine.set("ENG_SLOT_LEN", SLOT_ACCEPT)
        code, count = await engine.outcome(0)
        assert code == 0, f"the slot before the short one ended {outcome_text(code)}"
        await self.events(ROLLBACK_EVENT)
        irq_count = len(self.irq.rises)
        self.spike_at(short_end - 1 - self.delay)
        self.run.log.info(f"accepted slot ended in clock {accepted_end}, short slot ends in clock {short_end}, "
                          f"spike placed to trip in clock {short_end - 1}")

        await action(short_end)

        # Find the stop clock from the rollback event
        strobes = [clock for clock, _ in self.run.monitor.since(accepted_end)]
        if strobes:
            self.run.log.info(f"short slot strobed in clock {strobes[0]}, so its last clock is "
                              f"{short_end - strobes[0]} clocks after the strobe, {MID_SOLVE} being mid-solve")
        rise = await self.irq.wait(irq_count, short_end + 2000)
        stop = rise - IRQ_AFTER_EVENT
        short = await engine.outcome(0)
        late_end = short_end + SLOT_ACCEPT
        await self.run.wait_until(late_end + 100)
        late = await engine.outcome(0)
        self.run.log.info(f"short slot: {outcome_text(short[0])}, rolled back in clock X = {stop} "
                          f"({stop - short_end:+d} from its end); late slot: {outcome_text(late[0])}")
        assert short == (TRIPPED, count + 1), f"short slot recorded {short}, expected a trip after {count}"
        assert late[1] == count + 2, f"{late[1] - count - 1} outcomes for the late slot"
        self.end = late_end
        return stop, short_end, late[0]


async def start(dut):
    run = TopRun(dut)
    await run.start(carriers=CARRIERS, carrier_branches=(0,))
    await run.program(SLOT_ACCEPT, basis=BASIS)
    await run.engine.write(branch_address(0, "SDF_BR_PROT_PEAK_LIMIT"), PEAK_LIMIT)
    late = LateSlot(run)
    await late.calibrate()
    await late.first_end()
    return run, late


@cocotb.test()
async def busy_through_late_start(dut):
    """ENG_SLOT_STATUS shows BUSY and branch 0 in clock X + 1 before a slot that starts late."""
    run, late = await start(dut)
    for attempt in range(ATTEMPTS):
        seen = {}

        # Read ENG_SLOT_STATUS so that it samples clock E + 2, which is X + 1 when X is E + 1
        async def read_status(short_end):
            await late.falling(short_end + 2 - SAMPLE_CLOCK)
            address = value("SDF_ENG_BASE") + value("SDF_ENG_SLOT_STATUS")
            data, error, _ = await run.apb.transfer(address, False, drive_now=True)
            assert not error, "PSLVERR on ENG_SLOT_STATUS"
            seen["status"] = data

            # Clear the trip while the late slot runs, so the next accepted slot can start a trial
            await ClockCycles(dut.clk, 200)
            await run.engine.write(branch_address(0, "SDF_BR_CMD"), TRIP_CLEAR)

        stop, short_end, _ = await late.attempt(read_status)
        if stop != short_end + 1:
            late.delay -= stop - short_end - 1
            run.log.info(f"attempt {attempt + 1}: X is {stop - short_end:+d} from E, not +1, so the slot did not "
                         f"start late; trip delay now {late.delay}")
            continue
        status = seen["status"]
        run.log.info(f"attempt {attempt + 1}: ENG_SLOT_STATUS 0x{status:08x} in clock X + 1 = {stop + 1}")
        assert status & BUSY, f"BUSY low in clock X + 1 = {stop + 1} before the late slot"
        assert (status & BRANCH_MASK) >> BRANCH_SHIFT == 0, "BRANCH does not name the late slot's branch"
        late.irq.stop()
        run.stop()
        return
    raise AssertionError(f"the trip did not land in the last clock of the short slot in {ATTEMPTS} attempts")


@cocotb.test()
async def late_slot_not_charged(dut):
    """A slot that starts in X + 2 after a rollback for a trip is not charged once TRIPPED has cleared."""
    run, late = await start(dut)
    for attempt in range(ATTEMPTS):

        # Clear the trip with a strobe in clock E + 1, so TRIPPED is low from X + 1 when X is E + 1
        async def clear_soon(short_end):
            await late.falling(short_end + 1 - COMMAND_CLOCK)
            address = branch_address(0, "SDF_BR_CMD")
            _, error, _ = await run.apb.transfer(address, True, TRIP_CLEAR, drive_now=True)
            assert not error, "PSLVERR on BR_CMD.TRIP_CLEAR"

        stop, short_end, code = await late.attempt(clear_soon)
        status = await run.engine.bank_status(0)
        if stop != short_end + 1:
            await late.clear_trip()
            late.delay -= stop - short_end - 1
            run.log.info(f"attempt {attempt + 1}: X is {stop - short_end:+d} from E, not +1, so the slot did not "
                         f"start late; trip delay now {late.delay}")
            continue
        assert not status & TRIPPED_STATUS, "the trip clear in clock X was refused, so the case was not set up"
        assert code != TRIPPED, "the late slot was charged with the trip of the table rolled back before it"
        late.irq.stop()
        run.stop()
        return
    raise AssertionError(f"the trip did not land in the last clock of the short slot in {ATTEMPTS} attempts")
