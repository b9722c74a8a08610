# Status and coefficient windows around the slot end

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from tb.bench import CLOCK_PS, resolved
from tests.top_corner.corner_util import branch_address, value
from tests.top_sched.engine_top import SLOT_FULL, SWAP_CLOCKS, TopRun, carrier_plan, now_clock

CARRIERS = carrier_plan(8 * SLOT_FULL)

SWAP_DONE_EVENT = value("SDF_EVT_SWAP_DONE_MASK")
ACTIVE_BANK = value("SDF_BR_STATUS_ACTIVE_BANK_MASK")
CUR = value("SDF_ENG_BR_STATUS_CUR_MASK")

# irq follows the swap's done event by two clocks
IRQ_AFTER_DONE = 2

# Reads from just before the slot end to well past the bank flip
READ_FROM = -8
READ_UNTIL = SWAP_CLOCKS + 40

# Register reads sample in access clock 3, two clocks before pready
SAMPLE_BEFORE_PREADY = 2

# Clocks of slack in the ordering check for the counting of access clocks
ORDER_SLACK = 2


class SwapWatch:
    """Clock of every rise of irq[0], with SWAP_DONE its only enabled event."""

    def __init__(self, run):
        self.run = run
        self.rises = []
        self.task = None

    async def start(self):
        engine = self.run.engine
        await engine.write(branch_address(0, "SDF_BR_EVT_FLAG"), 0xFFFFFFFF)
        await engine.write(branch_address(0, "SDF_BR_EVT_ENABLE"), SWAP_DONE_EVENT)
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.run.dut
        last = 0
        while True:
            await FallingEdge(dut.clk)
            level = (resolved(dut.irq.value) or 0) & 1
            if level and not last:
                self.rises.append(now_clock())
            last = level

    async def next_slot_end(self, timeout):
        """Clock E of the slot whose swap completes next."""
        count = len(self.rises)
        limit = now_clock() + timeout
        while len(self.rises) == count:
            assert now_clock() < limit, f"no swap of branch 0 by clock {limit}"
            await ClockCycles(self.run.dut.clk, 16)
        await self.run.engine.write(branch_address(0, "SDF_BR_EVT_FLAG"), SWAP_DONE_EVENT)
        return self.rises[count] - IRQ_AFTER_DONE - SWAP_CLOCKS

    def stop(self):
        if self.task is not None:
            self.task.cancel()


def pready_clock(apb):
    """Clock of the pready of the last transfer, which ended at the rising edge after it."""
    return int(apb.completed) // CLOCK_PS - 1


async def timed_read(run, address, label, drive_now=True):
    data, error, _ = await run.apb.transfer(address, False, drive_now=drive_now)
    assert not error, f"PSLVERR on {label}"
    return data, pready_clock(run.apb)


def order_faults(reads):
    """Pairs of reads where a later read shows the old state after an earlier one showed the new state.

    reads holds (clock, new, label), the clock being the one that the read reflects.
    """
    faults = []
    for clock, new, label in reads:
        if not new:
            continue
        for other_clock, other_new, other_label in reads:
            if not other_new and other_clock >= clock + ORDER_SLACK:
                faults.append(f"{label} in clock {clock} showed the new state, {other_label} in clock "
                              f"{other_clock} the old one")
    return faults


@cocotb.test()
async def store_and_bank_change_together(dut):
    """Around a slot-end swap, coefficient reads, ENG_BR_STATUS and BR_STATUS never mix two tables."""
    run = TopRun(dut)
    await run.start(carriers=CARRIERS, carrier_branches=(0,))
    await run.program(SLOT_FULL)
    engine = run.engine
    watch = SwapWatch(run)
    await watch.start()
    await engine.control(0, True)
    end = await watch.next_slot_end(3 * SLOT_FULL)
    run.log.info(f"first slot of branch 0 ended in clock {end}")

    # Read the state of the first table in the middle of the next slot
    next_end = end + SLOT_FULL
    await run.wait_until(next_end - 400)
    coefficient = engine.coef_address(0, 0, 0)
    bank = branch_address(0, "SDF_BR_STATUS")
    status = engine.branch_reg(0, "ENG_BR_STATUS")
    old_coefficient, _ = await timed_read(run, coefficient, "coefficient 0.0", drive_now=False)
    old_bank = (await timed_read(run, bank, "BR_STATUS", drive_now=False))[0] & ACTIVE_BANK
    old_cur = (await timed_read(run, status, "ENG_BR_STATUS", drive_now=False))[0] & CUR

    # Read all three back to back across the slot end and the bank flip
    await run.wait_until(next_end + READ_FROM)
    await FallingEdge(dut.clk)
    samples = []
    while now_clock() < next_end + READ_UNTIL:
        for address, label in ((bank, "BR_STATUS"), (coefficient, "coefficient 0.0"),
                               (bank, "BR_STATUS"), (status, "ENG_BR_STATUS")):
            data, clock = await timed_read(run, address, label)
            samples.append((address, label, data, clock))
    await run.wait_until(next_end + 2 * SWAP_CLOCKS + 100)
    new_coefficient, _ = await timed_read(run, coefficient, "coefficient 0.0", drive_now=False)
    run.log.info(f"coefficient 0.0 0x{old_coefficient:08x} before the slot end in clock {next_end}, "
                 f"0x{new_coefficient:08x} after it, {len(samples)} reads in between")
    assert new_coefficient != old_coefficient, "the slot committed an equal coefficient, so nothing is compared"

    # Classify every read as before or after the change
    reads = []
    for address, label, data, clock in samples:
        if address == coefficient:
            assert data in (old_coefficient, new_coefficient), f"coefficient 0x{data:08x} in clock {clock}"
            reads.append((clock, data == new_coefficient, label))
        elif address == bank:
            reads.append((clock - SAMPLE_BEFORE_PREADY, (data & ACTIVE_BANK) != old_bank, label))
        else:
            reads.append((clock - SAMPLE_BEFORE_PREADY, (data & CUR) != old_cur, label))
    for clock, new, label in reads:
        run.log.info(f"clock {clock} ({clock - next_end:+d} from the slot end): {label} shows the "
                     f"{'new' if new else 'old'} state")
    faults = order_faults(reads)
    watch.stop()
    run.stop()
    assert not faults, f"{len(faults)} mixed pairs, first: {faults[0]}"
