"""Reset and soft reset at every clock of the swap and rollback sequences."""

from pathlib import Path

import cocotb
import pytest
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge

from dpd_harness import PathHarness, pack_lags, random_table
from model.config import DPD_TERMS as TERMS, LUT_ENTRIES as ENTRIES
from model.dpd import SWAP_CLOCKS, coef_address

# Seed whose random start leaves the bank's reset low, so that reset first acts at a clock edge
RANDOM_START_SEED = 3


def random_lags(h):
    return pack_lags([(h.rng.randint(0, 3), h.rng.randint(0, 3)) for _ in range(TERMS)])


async def reach(h, kind):
    """From reset, bring the bank to the state where the next command starts sequence kind."""
    if kind == "swap_bypass":
        return "swap"
    await h.command("swap")
    if kind == "rollback_bypass":
        return "rollback"
    await h.command("swap")
    return "swap" if kind == "swap_copy" else "rollback"


async def access_after(h, index):
    """Issue a host access so that it is sampled at the first edge after the reset or clear ends."""
    dut = h.dut
    if index % 2:
        dut.host_valid.value = 1
        dut.host_write.value = 0
        dut.host_addr.value = coef_address(index % TERMS, index % ENTRIES, index % 2, active=True)
    else:
        dut.host_valid.value = 1
        dut.host_write.value = 1
        dut.host_addr.value = coef_address(index % TERMS, (index * 5) % ENTRIES, 1)
        dut.host_wdata.value = h.last_table[index % TERMS][(index * 5) % ENTRIES][1]
    while True:
        await FallingEdge(dut.clk)
        if int(dut.host_ready.value):
            break
    await FallingEdge(dut.clk)
    dut.host_valid.value = 0


async def sweep(h, signal, kinds, offsets):
    dut = h.dut
    index = 0
    for kind in kinds:
        dut._log.info(f"{signal} at every clock of {kind}")
        for offset in offsets:
            command = await reach(h, kind)
            await h.wait_idle()
            getattr(dut, command).value = 1
            for _ in range(offset):
                await FallingEdge(dut.clk)
                getattr(dut, command).value = 0
            # The edge offset clocks after the request sees the reset or clear
            getattr(dut, signal).value = 0 if signal == "rst_n" else 1
            await FallingEdge(dut.clk)
            getattr(dut, command).value = 0
            await FallingEdge(dut.clk)
            getattr(dut, signal).value = 1 if signal == "rst_n" else 0
            await access_after(h, index)
            index += 1
            await h.wait_idle(4)
            if signal == "rst_n":
                continue
            # Clear leaves the bank alone, so start the next case from reset
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1


@cocotb.test()
async def reset_during_swap(dut):
    """Global reset at every clock of each swap and rollback kind, with an access right after it."""
    h = PathHarness(dut, seed=24)
    await h.start()
    h.random_x(20000)
    dut.term_cfg.value = random_lags(h)
    table = random_table(h.rng, scale=0.2, unity=True)
    h.last_table = table
    # Both banks and the rollback copy hold one table, so a cut-short restore changes nothing
    await h.load_shadow(table)
    await h.command("swap")
    await h.load_shadow(table)
    await h.command("swap")
    await h.command("swap")
    await h.wait_idle()
    await sweep(h, "rst_n", ["swap_copy", "rollback_copy", "swap_bypass", "rollback_bypass"],
                range(0, SWAP_CLOCKS + 2))
    await h.settle()
    h.finish("reset_during_swap")


@cocotb.test()
async def clear_during_swap(dut):
    """Soft reset of the actuator and monitor at every clock of each swap and rollback kind."""
    h = PathHarness(dut, seed=25)
    await h.start()
    h.random_x(20000)
    dut.term_cfg.value = random_lags(h)
    tables = [random_table(h.rng, scale=0.2, unity=True), random_table(h.rng, scale=0.2, unity=True)]
    h.last_table = tables[1]
    await h.load_shadow(tables[0])
    await h.command("swap")
    await h.load_shadow(tables[1])
    await h.command("swap")
    await h.command("swap")
    await h.wait_idle()
    await sweep(h, "clear", ["swap_copy", "rollback_copy", "swap_bypass", "rollback_bypass"],
                range(0, SWAP_CLOCKS + 2))
    await h.settle()
    h.finish("clear_during_swap")


def amplitudes(h, low, high):
    """x samples of random amplitude from low to high, on I or on -Q."""
    def source():
        pair = []
        for _ in range(2):
            amplitude = h.rng.randint(low, high)
            pair.append((amplitude, 0) if h.rng.random() < 0.5 else (0, -amplitude))
        return tuple(pair)
    h.x_source = source


def write_at_first_edge(dut, entry):
    """Give the bank start values that write term 0 of one bank 0 entry at the first clock edge.

    Every value is a possible random start. The replica write address names the entry, and
    the point RAMs of term 0 take another address, as independent registers can.
    """
    coef = dut.u_coef_bank
    controls = [int(coef.ram_write.value), int(coef.lower_we_q.value), int(coef.upper_we_q.value)]
    dut._log.info(f"write controls at the start {controls}")
    assert any(controls), "reset acted on the bank before the first clock edge"
    other = (entry + ENTRIES // 2) % ENTRIES
    coef.lower_we_q.value = Immediate(1)
    coef.upper_we_q.value = Immediate(0)
    coef.ram_waddr.value = Immediate(entry)
    coef.lower_waddr_q.value = Immediate(int(coef.lower_waddr_q.value) & ~(ENTRIES * 2 - 1) | other)


async def random_start(dut, entry):
    """Start with rst_n low and no falling edge, with a term 0 write of entry at the first edge."""
    h = PathHarness(dut, seed=27)
    await h.start(reset_edge=False, before_clock=lambda: write_at_first_edge(dut, entry))
    return h


@cocotb.test()
async def random_start_last_entry(dut):
    """From a random start, bypass traffic reads index 63 with no LUT write since reset."""
    h = await random_start(dut, ENTRIES - 1)
    amplitudes(h, (ENTRIES - 1) << 9, 32767)
    await ClockCycles(dut.clk, 40)
    assert int(dut.bypass.value) == 1, "bank left bypass without a swap"
    dut._log.info(f"bypass traffic at index 63 up to edge {h.edge}")
    await h.settle()
    h.finish("random_start_last_entry")


@cocotb.test()
async def random_start_after_swap(dut):
    """From a random start, a shadow write of entry 11 of bank 0, then traffic at index 10 of bank 0."""
    h = await random_start(dut, 10)

    # Swap to bank 1, whose contents the model does not know, and write entry 11 of bank 0
    h.follow_u = True
    await h.command("swap")
    await h.wait_idle()
    assert int(dut.active_bank.value) == 1 and int(dut.bypass.value) == 0
    error, _, _ = await h.access(True, coef_address(0, 11, 0), 0x1234)
    assert not error, "shadow write refused"

    # Swap back, so that index 10 reads entries 10 and 11 of bank 0
    await h.command("swap")
    await h.wait_idle()
    assert int(dut.active_bank.value) == 0
    amplitudes(h, 10 << 9, (11 << 9) - 1)
    await ClockCycles(dut.clk, 40)
    dut._log.info(f"index 10 read from bank 0 up to edge {h.edge}")
    await h.settle()
    h.finish("random_start_after_swap")


def test_dpd_reset():
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_dpd_path_tb", "test_dpd_reset", here, filelists=("rtl/common.f", "rtl/dpd.f"),
        extra_sources=[here / "sdf_dpd_path_tb.sv"], build_name="dpd-reset",
        testcase=["reset_during_swap", "clear_during_swap"])


@pytest.mark.parametrize("case", ["last_entry", "after_swap"])
def test_dpd_random_start(case):
    from common.sim import run
    here = Path(__file__).parent
    run("sdf_dpd_path_tb", "test_dpd_reset", here, filelists=("rtl/common.f", "rtl/dpd.f"),
        extra_sources=[here / "sdf_dpd_path_tb.sv"], build_name="dpd-reset", testcase=f"random_start_{case}",
        seed=RANDOM_START_SEED)
