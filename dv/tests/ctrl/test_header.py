"""Check the C register header, the memory windows and soft reset over APB at sdf_top."""

import itertools
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from apb import ApbMaster
from header import Header, register_instances

H = Header()
NB = 4
ALL_ONES = 0xFFFF_FFFF
async def start(dut):
    dut.rst_n.value = 0
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tdata.value = 0
    dut.obs_data.value = 0
    dut.obs_valid.value = 0
    apb = ApbMaster(dut)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    await ClockCycles(dut.clk, 4)
    return apb


@cocotb.test()
async def first_access_after_reset(dut):
    """pready stays low until the reset release has propagated, then the held transfer ends."""
    apb = await start(dut)
    await FallingEdge(dut.clk)
    await apb.setup(H.SDF_GLOBAL_BASE + H.SDF_ID, False)
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await ClockCycles(dut.clk, 3, rising=False)
    dut.rst_n.value = 1
    clocks = 1
    while not int(dut.pready.value):
        await FallingEdge(dut.clk)
        clocks += 1
        assert clocks < 20
    dut._log.info(f"pready in clock {clocks} counted from the clock of the release")
    assert clocks == 2 + 5, "two synchronizer clocks, then access clock 5"
    assert int(dut.prdata.value) == H.SDF_ID_RESET and not int(dut.pslverr.value)
    await FallingEdge(dut.clk)
    apb.idle()


@cocotb.test()
async def header_against_design(dut):
    """Reset values, writable bits and access types of every register in the header."""
    apb = await start(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 3)
    regs = [(reg.label, reg.address(H), reg.access, reg.reset, reg.writable)
            for reg in register_instances(H, NB)]
    dut._log.info(f"{len(regs)} register instances in the header")
    failures = []

    def check(condition, message):
        if not condition:
            failures.append(message)
            dut._log.error(message)

    dut._log.info("reset values")
    build = {"SDF_BUILD0": (NB << H.SDF_BUILD0_BRANCHES_SHIFT) | (4 << H.SDF_BUILD0_CARRIERS_SHIFT)
             | (2 << H.SDF_BUILD0_CFR_STAGES_SHIFT) | (2 << H.SDF_BUILD0_GROUPS_SHIFT),
             "SDF_BUILD1": (8 << H.SDF_BUILD1_CPG_SHIFT) | (12 << H.SDF_BUILD1_DPD_TERMS_SHIFT)
             | (4 << H.SDF_BUILD1_MEM_DEPTH_SHIFT) | (64 << H.SDF_BUILD1_LUT_ENTRIES_SHIFT),
             "SDF_BUILD2": (64 << H.SDF_BUILD2_PULSE_SPAN_SHIFT) | (24 << H.SDF_BUILD2_MAX_BASIS_SHIFT)
             | (32 << H.SDF_BUILD2_MAC_LANES_SHIFT) | (18 << H.SDF_BUILD2_APB_ADDR_W_SHIFT),
             "SDF_BUILD3": 8192 << H.SDF_BUILD3_MAX_CAPTURE_SHIFT}
    for label, addr, access, reset, _ in regs:
        result = await apb.read(addr)
        check(not result.error, f"{label} at {addr:#07x}: read PSLVERR")
        if label in build:
            reset = build[label]
        if access == "WO":
            reset = 0
        if reset is not None:
            check(result.data == reset,
                  f"{label} at {addr:#07x}: reset {result.data:#010x}, header {reset:#010x}")

    dut._log.info("writable bits")
    for label, addr, access, reset, writable in regs:
        if access == "RW":
            for value, expected in ((ALL_ONES, writable), (0, 0)):
                result = await apb.write(addr, value)
                check(not result.error, f"{label}: write PSLVERR")
                seen = (await apb.read(addr)).data
                check(seen == expected,
                      f"{label} at {addr:#07x}: wrote {value:#x}, read {seen:#010x}, "
                      f"header mask {expected:#010x}")
            await apb.write(addr, reset if reset is not None else 0)
        elif access in ("W1C", "WC"):
            result = await apb.write(addr, ALL_ONES)
            check(not result.error, f"{label}: write PSLVERR")
            seen = (await apb.read(addr)).data
            check(seen == 0, f"{label} at {addr:#07x}: {seen:#x} after clearing write")
        elif access == "WO":
            result = await apb.write(addr, 0)
            check(not result.error, f"{label}: write PSLVERR")
            check((await apb.read(addr)).data == 0, f"{label}: write-only register reads nonzero")
        elif access == "RO" and reset is not None and "PENDING" not in label:
            result = await apb.write(addr, ~reset & ALL_ONES)
            check(not result.error, f"{label}: write PSLVERR")
            seen = (await apb.read(addr)).data
            check(seen == reset, f"{label} at {addr:#07x}: read-only register changed to {seen:#x}")

    dut._log.info("unmapped addresses")
    unmapped = [0x00018, 0x00028, 0x00FFC, 0x0101C, 0x01070, 0x0109C, 0x010C0, 0x01118,
                0x01160, 0x01FFC, H.SDF_BRANCH_BASE(NB), 0x0D000, 0x20020, 0x2007C, 0x20400,
                H.SDF_OPER_BASE(0) + NB * H.SDF_OPER_BRANCH_STRIDE, H.SDF_OPER_BASE(1) + 0xFFFC,
                H.SDF_ENG_BASE + 0x02C, H.SDF_ENG_BASE + 0x05C, H.SDF_ENG_BASE + 0x064,
                H.SDF_ENG_BASE + H.SDF_ENG_BASIS(24), H.SDF_ENG_BASE + 0x200,
                H.SDF_ENG_BRANCH_BASE(0) + 0x038, H.SDF_ENG_BRANCH_BASE(NB), 0x09000, 0x0BFFC]
    for addr in unmapped:
        for write in (False, True):
            result = await apb.transfer(addr, write, ALL_ONES)
            check(result.error, f"unmapped {addr:#07x} write={write}: no PSLVERR")

    dut._log.info("cross-group carrier access")
    for branch, carrier in itertools.product(range(NB), range(4)):
        base1 = H.SDF_CARRIER_BASE(1, branch, carrier)
        for offset in (H.SDF_CAR_CTRL, H.SDF_CAR_GAIN, H.SDF_CAR_PULSE(0)):
            result = await apb.read(base1 + offset)
            check(result.error, f"group 1 read of group 0 carrier {branch}.{carrier}: no PSLVERR")
    await apb.write(H.SDF_BRANCH_BASE(3) + H.SDF_BR_GROUP, 1 << 2)
    result = await apb.write(H.SDF_CARRIER_BASE(0, 3, 2) + H.SDF_CAR_GAIN, 0x1000)
    check(result.error, "group 0 write to reassigned carrier: no PSLVERR")
    result = await apb.write(H.SDF_CARRIER_BASE(1, 3, 2) + H.SDF_CAR_GAIN, 0x1000)
    check(not result.error, "group 1 write to its own carrier: PSLVERR")
    check((await apb.read(H.SDF_CARRIER_BASE(1, 3, 2) + H.SDF_CAR_GAIN)).data == 0x1000,
          "group 1 write lost")
    check((await apb.read(H.SDF_CARRIER_BASE(0, 3, 1) + H.SDF_CAR_GAIN)).data
          == H.SDF_CAR_GAIN_RESET, "write reached another carrier")
    result = await apb.read(H.SDF_CARRIER_BASE(1, 3, 2) + H.SDF_CAR_PULSE(7))
    check(not result.error, "group 1 pulse table read of its own carrier: PSLVERR")
    result = await apb.read(H.SDF_CARRIER_BASE(0, 3, 2) + H.SDF_CAR_PULSE(7))
    check(result.error, "group 0 pulse table read of a group 1 carrier: no PSLVERR")

    assert not failures, f"{len(failures)} mismatches between header and design"


def signed_extend(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value & 0xFFFF_FFFF


async def start_running(dut):
    apb = await start(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 3)
    return apb


async def checked(dut, result, label, error=False):
    if result.error != error:
        dut._log.error(f"{label}: pslverr {result.error}, expected {error}")
    return result.error == error


@cocotb.test()
async def pulse_table_window(dut):
    """Pulse table entries read back sign-extended through the carrier's own window."""
    apb = await start_running(dut)
    ok = True
    await apb.write(H.SDF_BRANCH_BASE(1) + H.SDF_BR_GROUP, 0b0110)
    expected = {}
    for branch in range(NB):
        for carrier in range(4):
            group = 1 if branch == 1 and carrier in (1, 2) else 0
            for entry in (0, 13, 31):
                value = (0x1357 * (branch + 1) + 0x0F0F * carrier + 0x8111 * entry) & 0xFFFF
                addr = H.SDF_CARRIER_BASE(group, branch, carrier) + H.SDF_CAR_PULSE(entry)
                ok &= await checked(dut, await apb.write(addr, 0xABCD_0000 | value), f"write {addr:#x}")
                expected[addr] = signed_extend(value, 16)
    for addr, value in expected.items():
        result = await apb.read(addr)
        ok &= await checked(dut, result, f"read {addr:#x}")
        if result.data != value:
            dut._log.error(f"pulse entry {addr:#x}: read {result.data:#x}, expected {value:#x}")
            ok = False
    result = await apb.write(H.SDF_CARRIER_BASE(0, 1, 2) + H.SDF_CAR_PULSE(0), 1)
    ok &= await checked(dut, result, "cross-group pulse write", error=True)
    assert ok


@cocotb.test()
async def lut_window_and_swap(dut):
    """Shadow writes read back, the active view is read only, and a swap moves the shadow."""
    apb = await start_running(dut)
    ok = True
    branch = 2
    base = H.SDF_LUT_BASE(branch)
    entries = {(0, 0, 0): 0x1_FFFF, (0, 0, 1): 0x2_0000, (11, 63, 1): 0x0_1234, (5, 17, 0): 0x3_FFFF}
    for (term, entry, part), value in entries.items():
        ok &= await checked(dut, await apb.write(base + H.SDF_LUT_OFFSET(term, entry, part), value),
                            f"shadow write {term}/{entry}/{part}")
    for (term, entry, part), value in entries.items():
        result = await apb.read(base + H.SDF_LUT_OFFSET(term, entry, part))
        if result.data != signed_extend(value, 18):
            dut._log.error(f"shadow {term}/{entry}/{part}: read {result.data:#x}")
            ok = False
    result = await apb.write(base + H.SDF_LUT_ACTIVE + H.SDF_LUT_OFFSET(0, 0, 0), 1)
    ok &= await checked(dut, result, "active view write", error=True)
    for term in (12, 15):
        result = await apb.read(base + H.SDF_LUT_OFFSET(term, 0, 0))
        ok &= await checked(dut, result, f"term {term} read", error=True)

    dut._log.info("rollback before any swap")
    status = H.SDF_BRANCH_BASE(branch) + H.SDF_BR_STATUS
    command = H.SDF_BRANCH_BASE(branch) + H.SDF_BR_CMD
    flag = H.SDF_BRANCH_BASE(branch) + H.SDF_BR_EVT_FLAG
    result = await apb.write(command, H.SDF_BR_CMD_ROLLBACK_MASK)
    ok &= await checked(dut, result, "rollback without a rollback copy", error=True)
    await ClockCycles(dut.clk, 2)
    refused = (await apb.read(status)).data
    if refused & (H.SDF_BR_STATUS_SWAP_BUSY_MASK | H.SDF_BR_STATUS_ROLLBACK_VALID_MASK):
        dut._log.error(f"refused rollback left status {refused:#x}")
        ok = False

    dut._log.info("swap, and a second swap while the first is pending")
    before = (await apb.read(status)).data
    ok &= await checked(dut, await apb.write(H.SDF_BRANCH_BASE(branch) + H.SDF_BR_CMD,
                                             H.SDF_BR_CMD_SWAP_MASK), "swap")
    busy = (await apb.read(status)).data & H.SDF_BR_STATUS_SWAP_BUSY_MASK
    if busy:
        result = await apb.write(H.SDF_BRANCH_BASE(branch) + H.SDF_BR_CMD, H.SDF_BR_CMD_SWAP_MASK)
        ok &= await checked(dut, result, "swap while busy", error=True)
    else:
        dut._log.error("SWAP_BUSY not seen after a swap command")
        ok = False
    for _ in range(200):
        if not (await apb.read(status)).data & H.SDF_BR_STATUS_SWAP_BUSY_MASK:
            break
    after = (await apb.read(status)).data
    if (before ^ after) & H.SDF_BR_STATUS_ACTIVE_BANK_MASK == 0:
        dut._log.error(f"active bank did not change: status {before:#x} then {after:#x}")
        ok = False
    flags = (await apb.read(H.SDF_BRANCH_BASE(branch) + H.SDF_BR_EVT_FLAG)).data
    if not flags & H.SDF_EVT_SWAP_DONE_MASK:
        dut._log.error(f"SWAP_DONE not flagged: {flags:#x}")
        ok = False
    for (term, entry, part), value in entries.items():
        result = await apb.read(base + H.SDF_LUT_ACTIVE + H.SDF_LUT_OFFSET(term, entry, part))
        if result.data != signed_extend(value, 18):
            dut._log.error(f"active {term}/{entry}/{part}: read {result.data:#x}")
            ok = False

    dut._log.info("rollback once the swap has saved a copy")
    if not after & H.SDF_BR_STATUS_ROLLBACK_VALID_MASK:
        dut._log.error(f"ROLLBACK_VALID not set after the swap: status {after:#x}")
        ok = False
    await apb.write(flag, H.SDF_EVT_SWAP_DONE_MASK)
    ok &= await checked(dut, await apb.write(command, H.SDF_BR_CMD_ROLLBACK_MASK), "rollback")
    for _ in range(200):
        if not (await apb.read(status)).data & H.SDF_BR_STATUS_SWAP_BUSY_MASK:
            break
    restored = (await apb.read(status)).data
    if (restored ^ before) & H.SDF_BR_STATUS_ACTIVE_BANK_MASK:
        dut._log.error(f"rollback did not return the active bank: status {restored:#x}")
        ok = False
    if not (await apb.read(flag)).data & H.SDF_EVT_SWAP_DONE_MASK:
        dut._log.error("SWAP_DONE not flagged after the rollback")
        ok = False
    assert ok


@cocotb.test()
async def soft_reset_during_swap(dut):
    """Soft reset silences only its branch, keeps the registers and lets a swap complete."""
    apb = await start_running(dut)
    ok = True
    branch = 1
    ctrl = H.SDF_BRANCH_BASE(branch) + H.SDF_BR_CTRL
    status = H.SDF_BRANCH_BASE(branch) + H.SDF_BR_STATUS
    await apb.write(H.SDF_BRANCH_BASE(branch) + H.SDF_BR_PROT_RAMP, 0x55)
    await apb.write(H.SDF_CARRIER_BASE(0, branch, 2) + H.SDF_CAR_FREQ, 0x1234_5678)
    await apb.write(H.SDF_LUT_BASE(branch) + H.SDF_LUT_OFFSET(3, 4, 0), 0x0_4000)
    await ClockCycles(dut.clk, 5)
    if int(dut.dac_valid.value) != (1 << NB) - 1:
        dut._log.error(f"dac_valid {int(dut.dac_valid.value):#x} before soft reset")
        ok = False

    valid = {}

    def watch(clock):
        valid[clock] = int(dut.dac_valid.value)

    await apb.write(ctrl, H.SDF_BR_CTRL_SOFT_RESET_MASK, on_clock=watch)
    valid[6] = int(dut.dac_valid.value)
    dac = int(dut.dac_data.value) >> (64 * branch) & ((1 << 64) - 1)
    dut._log.info(f"dac_valid by access clock while setting soft reset: {valid}")
    others = ((1 << NB) - 1) & ~(1 << branch)
    if valid.get(5) != (1 << NB) - 1 or valid.get(6) != others:
        dut._log.error("dac_valid of the branch did not fall in access clock 6")
        ok = False
    if dac:
        dut._log.error(f"dac_data of the branch {dac:#x} in access clock 6")
        ok = False
    ok &= await checked(dut, await apb.write(H.SDF_BRANCH_BASE(branch) + H.SDF_BR_CMD,
                                             H.SDF_BR_CMD_SWAP_MASK), "swap in soft reset")
    for _ in range(200):
        if not (await apb.read(status)).data & H.SDF_BR_STATUS_SWAP_BUSY_MASK:
            break
    active = (await apb.read(H.SDF_LUT_BASE(branch) + H.SDF_LUT_ACTIVE
                             + H.SDF_LUT_OFFSET(3, 4, 0))).data
    if active != 0x4000:
        dut._log.error(f"swap in soft reset did not complete: active entry {active:#x}")
        ok = False
    dac = int(dut.dac_data.value) >> (64 * branch) & ((1 << 64) - 1)
    tready = int(dut.s_axis_tready.value) >> (4 * branch) & 0xF
    if dac or tready:
        dut._log.error(f"branch in soft reset: dac {dac:#x}, tready {tready:#x}")
        ok = False
    for addr, value in ((H.SDF_BRANCH_BASE(branch) + H.SDF_BR_PROT_RAMP, 0x55),
                        (H.SDF_CARRIER_BASE(0, branch, 2) + H.SDF_CAR_FREQ, 0x1234_5678)):
        seen = (await apb.read(addr)).data
        if seen != value:
            dut._log.error(f"{addr:#x} changed in soft reset: {seen:#x}")
            ok = False

    dut._log.info("release, then an access in the first clock after it")
    valid.clear()
    await FallingEdge(dut.clk)
    await apb.setup(ctrl, True, 0)
    await apb.access(on_clock=watch, chain=True)
    valid[6] = int(dut.dac_valid.value)
    await apb.setup(H.SDF_CARRIER_BASE(0, branch, 2) + H.SDF_CAR_FREQ, False)
    result = await apb.access()
    if valid.get(5) != others or valid.get(6) != (1 << NB) - 1:
        dut._log.error(f"dac_valid by access clock while clearing soft reset: {valid}")
        ok = False
    if result.error or result.data != 0x1234_5678:
        dut._log.error(f"first access after soft reset: {result}")
        ok = False
    assert ok


def test_header():
    header = Path(__file__).resolve().parents[3] / "sw" / "sdf_regs.h"
    assert re.search(r"#define SDF_REGS_H", header.read_text()), "header guard missing"
    from common.sim import run
    run("sdf_top", "test_header", Path(__file__).parent, build_name="ctrl-top")
