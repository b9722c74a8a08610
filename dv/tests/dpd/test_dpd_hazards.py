"""Coefficient bank hazards: forwarding, a write cut off by reset, ownership changes while waiting."""

from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from dpd_harness import PathHarness, random_table
from model.config import DPD_TERMS as TERMS, LUT_ENTRIES as ENTRIES
from model.dpd import LUT_BITS, coef_address
from model.fixed import to_signed

ENTRY_BITS = 2 * LUT_BITS
ENTRY_MASK = (1 << ENTRY_BITS) - 1


def model_entry(h, bank, term, entry):
    table = h.bank.tables[bank]
    if table is None or table[term] is None or table[term][entry] is None:
        return None
    return table[term][entry]


def check_replicas(h, bank, entries):
    """Every replica holds the same entry, and it matches the model wherever the model knows it."""
    coef = h.dut.u_coef_bank
    for entry in entries:
        address = bank * ENTRIES + entry
        word = int(coef.u_write_replica.mem[address].value)
        assert int(coef.u_read_replica.mem[address].value) == word, f"bank {bank} entry {entry}: access replicas differ"
        for term in range(TERMS):
            lane = (word >> (ENTRY_BITS * term)) & ENTRY_MASK
            for slot in range(2):
                point = coef.g_slot[slot].g_term[term]
                assert int(point.u_lower.mem[address].value) == lane, \
                    f"bank {bank} entry {entry} term {term}: lower point RAM of sample {slot} differs"
                if entry:
                    assert int(point.u_upper.mem[address - 1].value) == lane, \
                        f"bank {bank} entry {entry} term {term}: upper point RAM of sample {slot} differs"
            expected = model_entry(h, bank, term, entry)
            if expected is not None and None not in expected:
                seen = (to_signed(lane, LUT_BITS), to_signed(lane >> LUT_BITS, LUT_BITS))
                assert seen == tuple(expected), f"bank {bank} entry {entry} term {term}: {seen} != {expected}"


async def start_write(h, port, term, entry, part, value):
    dut = h.dut
    getattr(dut, f"{port}_valid").value = 1
    getattr(dut, f"{port}_write").value = 1
    getattr(dut, f"{port}_addr").value = coef_address(term, entry, part)
    getattr(dut, f"{port}_wdata").value = value & 0xFFFFFFFF


async def write_pair(h, first, second, writes):
    """Two shadow writes accepted at consecutive edges, first on one port and then on the other."""
    dut = h.dut
    await FallingEdge(dut.clk)
    dut.engine_own.value = int(first == "engine")
    await start_write(h, first, *writes[0])
    await FallingEdge(dut.clk)
    accepted = h.edge
    assert int(getattr(dut, f"{first}_ready").value) and not int(getattr(dut, f"{first}_error").value), \
        f"{first} write not accepted at once"
    dut.engine_own.value = int(second == "engine")
    await start_write(h, second, *writes[1])
    await FallingEdge(dut.clk)
    getattr(dut, f"{first}_valid").value = 0
    assert h.edge == accepted + 1
    assert int(getattr(dut, f"{second}_ready").value) and not int(getattr(dut, f"{second}_error").value), \
        f"{second} write not accepted at the next edge"
    await FallingEdge(dut.clk)
    getattr(dut, f"{second}_valid").value = 0
    dut.engine_own.value = 0


@cocotb.test()
async def write_forwarding(dut):
    """A host write and an engine write to one entry at consecutive edges, in both orders."""
    h = PathHarness(dut, seed=31)
    await h.start()
    h.random_x(8000)
    await h.load_shadow(random_table(h.rng, scale=0.2, unity=True))

    cases = []
    for _ in range(6):
        term = h.rng.randint(0, TERMS - 1)
        other = (term + h.rng.randint(1, TERMS - 1)) % TERMS
        entry = h.rng.randint(0, ENTRIES - 1)
        part = h.rng.randint(0, 1)
        cases += [("same term, other part", (term, entry, part), (term, entry, 1 - part)),
                  ("other term", (term, entry, part), (other, entry, 1 - part)),
                  ("same part", (term, entry, part), (term, entry, part)),
                  ("other entry", (term, entry, part), (term, (entry + 1) % ENTRIES, part))]
    for order in (("host", "engine"), ("engine", "host")):
        for name, first, second in cases:
            dut._log.info(f"{order[0]} then {order[1]}, {name}: {first} then {second}")
            writes = [(*first, h.rng.randint(-(1 << 17), (1 << 17) - 1)),
                      (*second, h.rng.randint(-(1 << 17), (1 << 17) - 1))]
            await write_pair(h, order[0], order[1], writes)
            await FallingEdge(dut.clk)
            check_replicas(h, 1, sorted({first[1], second[1]}))
            for term, entry, part, _ in writes:
                error, rdata, _ = await h.access(False, coef_address(term, entry, part))
                expected = model_entry(h, 1, term, entry)[part] & 0xFFFFFFFF
                assert not error and rdata == expected, f"term {term} entry {entry} part {part}: {rdata:#x}"

    dut._log.info("swap the merged table in and run the actuator on it")
    await h.command("swap")
    await h.wait_idle()
    check_replicas(h, 1, range(ENTRIES))
    await h.settle(200)
    h.finish("write_forwarding")


@cocotb.test()
async def read_forwarding(dut):
    """A host read accepted at the same edge as an engine write to the same entry, or one edge later."""
    h = PathHarness(dut, seed=32)
    await h.start()
    h.random_x(8000)
    await h.load_shadow(random_table(h.rng, scale=0.2, unity=True))
    await FallingEdge(dut.clk)
    dut.engine_own.value = 1

    for index in range(24):
        term = h.rng.randint(0, TERMS - 1)
        entry = h.rng.randint(0, ENTRIES - 1)
        part = h.rng.randint(0, 1)
        kind = index % 4
        lead = (index // 4) % 2
        read = [(term, entry, part), (term, entry, 1 - part), ((term + 5) % TERMS, entry, part),
                (term, (entry + 1) % ENTRIES, part)][kind]
        value = h.rng.randint(-(1 << 17), (1 << 17) - 1)
        when = "one edge later" if lead else "at the same edge"
        dut._log.info(f"engine write {(term, entry, part)}, host read {read} {when}")
        await FallingEdge(dut.clk)
        await start_write(h, "engine", term, entry, part, value)

        # Present the read after the write is accepted when it follows it
        if lead:
            await FallingEdge(dut.clk)
            assert int(dut.engine_ready.value) and not int(dut.engine_error.value)
        dut.host_valid.value = 1
        dut.host_write.value = 0
        dut.host_addr.value = coef_address(*read)
        await FallingEdge(dut.clk)
        accepted = h.edge
        if lead:
            dut.engine_valid.value = 0
        else:
            assert int(dut.engine_ready.value) and not int(dut.engine_error.value)
        while not int(dut.host_ready.value):
            await FallingEdge(dut.clk)
            dut.engine_valid.value = 0
        assert h.edge == accepted + 2, "host read did not answer two edges after it was accepted"
        rdata = int(dut.host_rdata.value)
        await FallingEdge(dut.clk)
        dut.host_valid.value = 0
        dut.engine_valid.value = 0
        expected = model_entry(h, 1, *read[:2])[read[2]] & 0xFFFFFFFF
        if kind == 0:
            assert expected == value & 0xFFFFFFFF
        assert rdata == expected, f"read {read}: {rdata:#x} != {expected:#x}"

    await FallingEdge(dut.clk)
    dut.engine_own.value = 0
    check_replicas(h, 1, range(ENTRIES))
    await h.settle()
    h.finish("read_forwarding")


@cocotb.test()
async def write_before_reset(dut):
    """A write accepted one or two edges before rst_n falls is lost in every replica."""
    h = PathHarness(dut, seed=33)
    await h.start()
    h.random_x(8000)
    table = random_table(h.rng, scale=0.2, unity=True)
    await h.load_shadow(table)

    for active, gap in ((0, 0), (1, 1)):
        if active:
            dut._log.info("swap once, so that bank 0 is the shadow before the reset")
            await h.command("swap")
            await h.wait_idle()
            await h.load_shadow(table)
        assert int(dut.active_bank.value) == active
        shadow = 1 - active
        term = h.rng.randint(0, TERMS - 1)
        entry = h.rng.randint(1, ENTRIES - 1)
        part = h.rng.randint(0, 1)
        old = table[term][entry][part]
        dut._log.info(f"write to bank {shadow} term {term} entry {entry} accepted at edge a, "
                      f"then rst_n after edge a + {gap}, before it lands")
        await FallingEdge(dut.clk)
        await start_write(h, "host", term, entry, part, old ^ 0x15555)
        await FallingEdge(dut.clk)
        assert int(dut.host_ready.value), "write not accepted"

        # Assert the reset in the clock after the accepting edge or the one after that
        for _ in range(gap):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.host_valid.value = 0
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        # The model applies a write at its accepting edge, so put the old value back
        h.bank.write(shadow, term, entry, part, old)
        await FallingEdge(dut.clk)
        assert int(dut.active_bank.value) == 0 and int(dut.bypass.value) == 1
        check_replicas(h, shadow, [entry - 1, entry])
        address = coef_address(term, entry, part, active=shadow == 0)
        error, rdata, _ = await h.access(False, address)
        assert not error and rdata == old & 0xFFFFFFFF, f"lost write still visible: {rdata:#x}"

    await h.settle()
    h.finish("write_before_reset")


@cocotb.test()
async def ownership_while_waiting(dut):
    """engine_own rises while a host write and then an engine write wait on a swap."""
    h = PathHarness(dut, seed=34)
    await h.start()
    h.random_x(8000)
    await h.load_shadow(random_table(h.rng, scale=0.2, unity=True))
    await h.command("swap")
    await h.wait_idle()
    await h.load_shadow(random_table(h.rng, scale=0.2, unity=True))

    for rise in (1, 30, 64, 65):
        term = h.rng.randint(0, TERMS - 1)
        entry = h.rng.randint(0, ENTRIES - 1)
        dut._log.info(f"swap, host write waiting, engine_own rising at swap edge + {rise}")
        await h.command("swap")
        swap_edge = h.edge
        await start_write(h, "host", term, entry, 0, 0x1234)
        while h.edge < swap_edge + rise - 1:
            await FallingEdge(dut.clk)
        dut.engine_own.value = 1
        await start_write(h, "engine", term, entry, 0, 0x4321)
        await FallingEdge(dut.clk)
        assert int(dut.host_ready.value) and int(dut.host_error.value), "waiting host write not refused"
        assert h.edge == swap_edge + rise
        await FallingEdge(dut.clk)
        dut.host_valid.value = 0
        while not int(dut.engine_ready.value):
            await FallingEdge(dut.clk)
        assert not int(dut.engine_error.value), "waiting engine write refused"
        assert h.edge == swap_edge + 66, f"engine write accepted at swap edge + {h.edge - swap_edge}"
        await FallingEdge(dut.clk)
        dut.engine_valid.value = 0
        dut.engine_own.value = 0
        error, rdata, _ = await h.access(False, coef_address(term, entry, 0))
        assert not error and rdata == 0x4321, f"shadow holds {rdata:#x} after the waits"

    await h.settle()
    h.finish("ownership_while_waiting")


def test_dpd_hazards():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_dpd_path_tb", "test_dpd_hazards", here, filelists=("rtl/common.f", "rtl/dpd.f"),
        extra_sources=[here / "sdf_dpd_path_tb.sv"], build_name="dpd-hazards")
