"""Coefficient bank tests: host map, engine port, swap atomicity and writes after a swap."""

from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from dpd_harness import PathHarness, pack_lags, random_table
from model.config import DPD_TERMS as TERMS, LUT_ENTRIES as ENTRIES
from model.dpd import ACTUATOR_LATENCY, SWAP_CLOCKS, actuator_sample, coef_address
from model.fixed import to_signed


def random_lags(h):
    return pack_lags([(h.rng.randint(0, 3), h.rng.randint(0, 3)) for _ in range(TERMS)])


@cocotb.test()
async def host_map(dut):
    """Reads, writes, sign extension, refused addresses and the engine port."""
    h = PathHarness(dut, seed=21)
    await h.start()
    h.random_x(8000)

    dut._log.info("shadow writes and read-back with sign extension")
    values = {(3, 5, 0): -1, (3, 5, 1): 0x1FFFF, (11, 63, 0): -(1 << 17), (0, 0, 1): 12345}
    for (term, entry, part), value in values.items():
        error, _, _ = await h.access(True, coef_address(term, entry, part), value | 0xABC00000 if value >= 0 else value)
        assert not error
    for (term, entry, part), value in values.items():
        error, rdata, _ = await h.access(False, coef_address(term, entry, part))
        assert not error and rdata == value & 0xFFFFFFFF, f"read {rdata:#x}, wrote {value}"

    dut._log.info("refused accesses")
    for addr, write in ((coef_address(12, 0, 0), False), (coef_address(15, 63, 1), True), (0x1000, False),
                        (0x8000, True), (coef_address(0, 0, 0, active=True), True)):
        error, rdata, _ = await h.access(write, addr, 0x155)
        assert error and rdata == 0, f"access to {addr:#x} not refused"
    error, _, _ = await h.access(False, coef_address(3, 5, 0, active=True))
    assert not error

    dut._log.info("engine ownership")
    await FallingEdge(dut.clk)
    dut.engine_own.value = 1
    error, _, _ = await h.access(True, coef_address(3, 5, 0), 77)
    assert error, "host shadow write accepted while the engine owns the bank"
    error, rdata, _ = await h.access(False, coef_address(3, 5, 0))
    assert not error and rdata == 0xFFFFFFFF, "refused host write changed the shadow"
    error, _, _ = await h.access(True, coef_address(3, 5, 0), 77, port="engine")
    assert not error
    for addr, write in ((coef_address(3, 5, 0), False), (coef_address(3, 5, 0, active=True), True),
                        (coef_address(13, 0, 0), True)):
        error, _, _ = await h.access(write, addr, 1, port="engine")
        assert error
    await FallingEdge(dut.clk)
    dut.engine_own.value = 0
    error, _, _ = await h.access(True, coef_address(3, 5, 0), 5, port="engine")
    assert error, "engine write accepted without ownership"
    error, rdata, _ = await h.access(False, coef_address(3, 5, 0))
    assert rdata == 77

    dut._log.info("rollback without a rollback copy is ignored")
    await h.pulse("rollback")
    await ClockCycles(dut.clk, 3)
    assert int(dut.busy.value) == 0 and int(dut.bypass.value) == 1
    await h.settle()
    h.finish("host_map")


@cocotb.test()
async def swap_atomicity(dut):
    """Back-to-back swaps and rollbacks between distinguishable banks, checked sample by sample."""
    h = PathHarness(dut, seed=22)
    await h.start()
    h.random_x(20000)
    dut.term_cfg.value = random_lags(h)
    tables = [random_table(h.rng, scale=0.2, unity=True), random_table(h.rng, scale=0.2, unity=True)]
    for table in tables:
        await h.load_shadow(table)
        await h.command("swap")
    await h.wait_idle()
    first = h.edge
    dut._log.info("swapping as soon as each swap completes")
    for index in range(16):
        await h.command("rollback" if index % 5 == 4 else "swap")
        await ClockCycles(dut.clk, h.rng.randint(0, 3))
    await h.settle()

    # Every output must equal the result of exactly one bank, and both banks must appear
    lags = [((int(dut.term_cfg.value) >> (4 * j + 2)) & 3, (int(dut.term_cfg.value) >> (4 * j)) & 3)
            for j in range(TERMS)]
    seen = [0, 0]
    for edge in range(first + ACTUATOR_LATENCY, h.edge - 1):
        pair_edge = edge - (ACTUATOR_LATENCY - 1)
        u = h.actuator.output(edge)[0]
        matches = []
        for which, table in enumerate(tables):
            result = tuple(actuator_sample([h.actuator.sample(pair_edge, slot, back) for back in range(4)],
                                           table, lags)[0] for slot in range(2))
            if result == u:
                matches.append(which)
        assert len(matches) == 1, f"edge {edge}: output matches banks {matches}"
        seen[matches[0]] += 1
    dut._log.info(f"outputs from the first table {seen[0]}, from the second {seen[1]}")
    assert min(seen) > 100
    h.finish("swap_atomicity")


@cocotb.test()
async def write_after_swap_request(dut):
    """A shadow write in the first clock after a swap request waits, and the rollback copy keeps the old bank."""
    h = PathHarness(dut, seed=23)
    await h.start()
    h.random_x(20000)
    dut.term_cfg.value = random_lags(h)
    old = random_table(h.rng, scale=0.2, unity=True)
    new = random_table(h.rng, scale=0.2, unity=True)
    await h.load_shadow(old)
    await h.command("swap")
    await h.wait_idle()
    await h.load_shadow(new)

    dut._log.info("swap, then a shadow write in the next clock")
    await FallingEdge(dut.clk)
    dut.swap.value = 1
    await FallingEdge(dut.clk)
    dut.swap.value = 0
    request = h.edge + 1
    dut.host_valid.value = 1
    dut.host_write.value = 1
    dut.host_addr.value = coef_address(11, 63, 1)
    dut.host_wdata.value = 0x2AAAA
    waited = 0
    while True:
        await FallingEdge(dut.clk)
        if int(dut.host_ready.value):
            break
        waited += 1
    done = h.edge
    await FallingEdge(dut.clk)
    dut.host_valid.value = 0
    dut._log.info(f"write waited {waited} clocks, completed after edge {done}")
    assert done == request + SWAP_CLOCKS, "write did not complete in the clock after the swap"

    dut._log.info("checking the rollback copy against the bank that was active")
    for macro in range(2):
        ram = dut.u_coef_bank.g_copy[macro].u_ram.mem
        for entry in range(ENTRIES):
            word = int(ram[entry].value)
            for slot in range(6):
                term = 6 * macro + slot
                part_i = to_signed(word >> (36 * slot), 18)
                part_q = to_signed(word >> (36 * slot + 18), 18)
                assert (part_i, part_q) == old[term][entry], f"rollback copy term {term} entry {entry}"

    dut._log.info("rollback, then read the active bank back")
    await h.command("rollback")
    await h.wait_idle(30)
    for term in range(TERMS):
        for entry in range(0, ENTRIES, 7):
            for part in range(2):
                error, rdata, _ = await h.access(False, coef_address(term, entry, part, active=True))
                expected = old[term][entry][part] & 0xFFFFFFFF
                assert not error and rdata == expected, f"term {term} entry {entry}: {rdata:#x} != {expected:#x}"
    await h.settle()
    h.finish("write_after_swap_request")


async def host_traffic(h, count, port="host"):
    """Random reads, writes and refused accesses with random gaps."""
    dut = h.dut
    for _ in range(count):
        choice = h.rng.random()
        term = h.rng.randint(0, TERMS - 1)
        entry = h.rng.randint(0, ENTRIES - 1)
        part = h.rng.randint(0, 1)
        value = h.rng.randint(-(1 << 17), (1 << 17) - 1)
        if choice < 0.45:
            await h.access(True, coef_address(term, entry, part), value, port=port)
        elif choice < 0.8:
            await h.access(False, coef_address(term, entry, part, active=h.rng.random() < 0.5), port=port)
        else:
            addr = h.rng.choice([coef_address(h.rng.randint(12, 15), entry, part),
                                 h.rng.randint(1, 15) << 12 | h.rng.randint(0, 0xFFF),
                                 coef_address(term, entry, part, active=True)])
            await h.access(h.rng.random() < 0.5, addr, value, port=port)
        await ClockCycles(dut.clk, h.rng.choice([0, 0, 1, 3]))


async def command_traffic(h, count):
    """Swaps and rollbacks at random times while the bank is idle, some of them together.

    As through the one APB port, no command starts while an access is already waiting.
    """
    dut = h.dut
    for _ in range(count):
        await ClockCycles(dut.clk, h.rng.randint(0, 40))
        await h.wait_idle()
        while int(dut.host_valid.value) or int(dut.engine_valid.value):
            await FallingEdge(dut.clk)
            await h.wait_idle()
        roll = h.rng.random()
        dut.swap.value = int(roll < 0.75)
        dut.rollback.value = int(roll >= 0.6)
        await FallingEdge(dut.clk)
        dut.swap.value = 0
        dut.rollback.value = 0


async def engine_traffic(h, count):
    """Hand the shadow to the engine for a while, write through both ports, then take it back."""
    dut = h.dut
    for _ in range(count):
        await ClockCycles(dut.clk, h.rng.randint(50, 150))
        await FallingEdge(dut.clk)
        dut.engine_own.value = 1
        await host_traffic(h, h.rng.randint(5, 20), port="engine")
        await FallingEdge(dut.clk)
        dut.engine_own.value = 0


@cocotb.test()
async def random_traffic(dut):
    """Random host and engine accesses against random swaps and rollbacks, all checked every clock."""
    h = PathHarness(dut, seed=26)
    await h.start()
    h.random_x(20000)
    dut.term_cfg.value = random_lags(h)
    for _ in range(2):
        await h.load_shadow(random_table(h.rng, scale=0.2, unity=True))
        await h.command("swap")
    await h.wait_idle()
    dut._log.info("random traffic")
    commands = cocotb.start_soon(command_traffic(h, 40))
    engine = cocotb.start_soon(engine_traffic(h, 6))
    await host_traffic(h, 600)
    await commands
    await engine
    await h.settle()
    h.finish("random_traffic")


def test_dpd_bank():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_dpd_path_tb", "test_dpd_bank", here, filelists=("rtl/common.f", "rtl/dpd.f"),
        extra_sources=[here / "sdf_dpd_path_tb.sv"], build_name="dpd-bank")
