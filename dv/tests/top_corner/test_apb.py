# APB wait states, strobes and error responses

import cocotb
from cocotb.triggers import ClockCycles

from corner_util import (REGISTER_WAIT_STATES, branch_address, carrier_address, reset,
                         run_corner, TimedApb, value)

BRANCH = 0


def watched(num_branches=1):
    """Registers whose values must survive every refused access."""
    addresses = [value("SDF_SCRATCH"), branch_address(BRANCH, "SDF_BR_GROUP"),
                 branch_address(BRANCH, "SDF_BR_CFR_THRESHOLD", 0),
                 branch_address(BRANCH, "SDF_BR_CFR_THRESHOLD", 1),
                 branch_address(BRANCH, "SDF_BR_EVT_ENABLE"),
                 branch_address(BRANCH, "SDF_BR_PROT_RAMP")]
    return addresses


async def snapshot(apb, addresses):
    return [await apb.read(address) for address in addresses]


async def carrier_snapshot(apb, groups):
    """Gain, frequency and two pulse entries of every carrier through its own window."""
    values = []
    for carrier, group in enumerate(groups):
        for name, args in (("SDF_CAR_GAIN", ()), ("SDF_CAR_FREQ", ()), ("SDF_CAR_PULSE", (0,)),
                           ("SDF_CAR_PULSE", (31,))):
            values.append(await apb.read(carrier_address(group, BRANCH, carrier, name, *args)))
    return values


async def start(dut):
    await reset(dut, first=True)
    await ClockCycles(dut.clk, 4)
    return TimedApb(dut)


@cocotb.test()
async def wait_states(dut):
    """Register transfers take exactly four wait states and memory transfers at least four."""
    apb = await start(dut)
    base = value("SDF_CARRIER_BASE", 0, BRANCH, 0)
    registers = [(value("SDF_ID"), False), (value("SDF_SCRATCH"), True), (value("SDF_SCRATCH"), False),
                 (branch_address(BRANCH, "SDF_BR_CTRL"), False),
                 (branch_address(BRANCH, "SDF_BR_CFR_THRESHOLD", 1), True),
                 (base + value("SDF_CAR_GAIN"), True), (base + value("SDF_CAR_GAIN"), False)]
    for address, write in registers:
        current = 0 if not write else await apb.read(address)
        _, error, waits = await apb.transfer(address, write, current)
        dut._log.info("register 0x%05x %s: %d wait states", address, "write" if write else "read", waits)
        assert not error
        assert waits == REGISTER_WAIT_STATES, f"0x{address:x}: {waits} wait states"

    memories = [base + value("SDF_CAR_PULSE", 3),
                value("SDF_LUT_BASE", BRANCH) + value("SDF_LUT_OFFSET", 0, 5, 1)]
    for address in memories:
        for write in (True, False):
            _, error, waits = await apb.transfer(address, write, 0x123)
            dut._log.info("memory 0x%05x %s: %d wait states", address, "write" if write else "read", waits)
            assert not error
            assert waits >= REGISTER_WAIT_STATES, f"0x{address:x}: {waits} wait states"

    # Check the identification and build registers
    assert await apb.read(value("SDF_ID")) == value("SDF_ID_RESET")
    assert await apb.read(value("SDF_VERSION")) == value("SDF_VERSION_RESET")
    build0 = await apb.read(value("SDF_BUILD0"))
    assert build0 == 0x02020401, f"BUILD0 0x{build0:08x} in a one-branch build"


@cocotb.test()
async def unmapped_addresses(dut):
    """Unmapped addresses answer PSLVERR with zero data and change nothing."""
    apb = await start(dut)
    addresses = watched()
    await apb.write(value("SDF_SCRATCH"), 0x5A5AA5A5)
    await apb.write(branch_address(BRANCH, "SDF_BR_EVT_ENABLE"), 0x30)
    await apb.write(branch_address(BRANCH, "SDF_BR_CFR_THRESHOLD", 1), 0x1234)
    before = await snapshot(apb, addresses)
    carriers_before = await carrier_snapshot(apb, [0, 0, 0, 0])

    branch = value("SDF_BRANCH_BASE", BRANCH)
    lut = value("SDF_LUT_BASE", BRANCH)
    carrier = value("SDF_CARRIER_BASE", 0, BRANCH, 0)
    unmapped = [
        0x00028, 0x00FFC, 0x00800,
        branch + 0x01C, branch + 0x070, branch + 0x09C, branch + 0x0C0,
        branch + 0x118, branch + 0x130, branch + 0x160, branch + 0xFFC,
        value("SDF_BRANCH_BASE", 1), value("SDF_BRANCH_BASE", 3) + 0x20, 0x05000, 0x0D000,
        lut + value("SDF_LUT_OFFSET", 12, 0, 0), lut + value("SDF_LUT_OFFSET", 15, 63, 1),
        value("SDF_LUT_BASE", 1), value("SDF_LUT_BASE", 3) + 0x100,
        carrier + 0x20, carrier + 0x7C, carrier + 0x400, carrier + 0xFFC,
        value("SDF_CARRIER_BASE", 0, 1, 0), value("SDF_CARRIER_BASE", 1, 2, 3) + 0x80,
    ]
    for address in unmapped:
        data = await apb.read(address, expect_error=True)
        assert data == 0
        await apb.write(address, 0xFFFFFFFF, expect_error=True)
        dut._log.info("0x%05x: PSLVERR on read and write", address)

    # Check the active-bank view and partial memory strobes
    await apb.write(lut + value("SDF_LUT_ACTIVE") + value("SDF_LUT_OFFSET", 0, 0, 0), 7,
                    expect_error=True)
    shadow = lut + value("SDF_LUT_OFFSET", 2, 9, 0)
    await apb.write(shadow, 0x1111)
    await apb.write(shadow, 0x2222, strobe=0x3, expect_error=True)
    assert await apb.read(shadow) == 0x1111
    pulse = carrier + value("SDF_CAR_PULSE", 7)
    await apb.write(pulse, 0x0777)
    await apb.write(pulse, 0x0555, strobe=0x1, expect_error=True)
    assert await apb.read(pulse) == 0x0777

    after = await snapshot(apb, addresses)
    carriers_after = await carrier_snapshot(apb, [0, 0, 0, 0])
    assert after == before, f"registers changed by refused accesses: {before} -> {after}"
    assert carriers_after == carriers_before, "carrier registers changed by refused accesses"


@cocotb.test()
async def cross_group(dut):
    """A carrier is reachable only through the window of its assigned group."""
    apb = await start(dut)
    groups = [0, 1, 0, 1]
    await apb.write(branch_address(BRANCH, "SDF_BR_GROUP"), 0b1010)
    for carrier, group in enumerate(groups):
        await apb.write(carrier_address(group, BRANCH, carrier, "SDF_CAR_GAIN"), 0x1000 + carrier)
        await apb.write(carrier_address(group, BRANCH, carrier, "SDF_CAR_PULSE", 0), 0x0100 + carrier)
    before = await carrier_snapshot(apb, groups)

    for carrier, group in enumerate(groups):
        other = 1 - group
        for name, args in (("SDF_CAR_GAIN", ()), ("SDF_CAR_CTRL", ()), ("SDF_CAR_FREQ", ()),
                           ("SDF_CAR_PULSE", (0,)), ("SDF_CAR_PULSE", (31,))):
            address = carrier_address(other, BRANCH, carrier, name, *args)
            assert await apb.read(address, expect_error=True) == 0
            await apb.write(address, 0x7FFF, expect_error=True)
        dut._log.info("carrier %d refused through the window of group %d", carrier, other)
    assert await carrier_snapshot(apb, groups) == before, "a cross-group access changed a carrier"
    for carrier, group in enumerate(groups):
        control = await apb.read(carrier_address(group, BRANCH, carrier, "SDF_CAR_CTRL"))
        assert control == 0, f"carrier {carrier} enabled by a cross-group write"

    # Move carrier 1 to group 0 and check that the windows follow
    await apb.write(branch_address(BRANCH, "SDF_BR_GROUP"), 0b1000)
    assert await apb.read(carrier_address(0, BRANCH, 1, "SDF_CAR_GAIN")) == 0x1001
    await apb.read(carrier_address(1, BRANCH, 1, "SDF_CAR_GAIN"), expect_error=True)


@cocotb.test()
async def strobes_and_access_types(dut):
    """Byte strobes, write-only and read-only registers and clear-on-write counters."""
    apb = await start(dut)
    scratch = value("SDF_SCRATCH")
    await apb.write(scratch, 0x11223344)
    await apb.write(scratch, 0xAABBCCDD, strobe=0b0101)
    assert await apb.read(scratch) == 0x11BB33DD
    await apb.write(scratch, 0xFFFFFFFF, strobe=0)
    assert await apb.read(scratch) == 0x11BB33DD

    await apb.write(value("SDF_ID"), 0)
    assert await apb.read(value("SDF_ID")) == value("SDF_ID_RESET")
    assert await apb.read(branch_address(BRANCH, "SDF_BR_CMD")) == 0

    threshold = branch_address(BRANCH, "SDF_BR_CFR_THRESHOLD", 0)
    assert await apb.read(threshold) == value("SDF_BR_CFR_THRESHOLD_RESET")
    await apb.write(threshold, 0xFFFF1234)
    assert await apb.read(threshold) == 0x1234, "reserved bits of a register read back"

    # Check the reset values of the branch registers
    resets = [("SDF_BR_CTRL", (), "SDF_BR_CTRL_RESET"), ("SDF_BR_GROUP", (), "SDF_BR_GROUP_RESET"),
              ("SDF_BR_CFR_PULSE", (1,), "SDF_BR_CFR_PULSE_RESET"),
              ("SDF_BR_CFR_SHARE", (1,), "SDF_BR_CFR_SHARE_RESET"),
              ("SDF_BR_CFR_GUARANTEE", (0,), "SDF_BR_CFR_GUARANTEE_RESET"),
              ("SDF_BR_PROT_WINDOW", (), "SDF_BR_PROT_WINDOW_RESET"),
              ("SDF_BR_PROT_RAMP", (), "SDF_BR_PROT_RAMP_RESET"),
              ("SDF_BR_EVT_FLAG", (), "SDF_BR_EVT_FLAG_RESET")]
    for name, args, reset in resets:
        data = await apb.read(branch_address(BRANCH, name, *args))
        assert data == value(reset), f"{name} reads 0x{data:x} after reset"
    for term in range(12):
        data = await apb.read(branch_address(BRANCH, "SDF_BR_DPD_LAG", term))
        assert data == value("SDF_BR_DPD_LAG_RESET", term), f"DPD lag {term} reads 0x{data:x}"
    carrier = value("SDF_CARRIER_BASE", 0, BRANCH, 2)
    for name in ("SDF_CAR_CTRL", "SDF_CAR_GAIN", "SDF_CAR_FREQ", "SDF_CAR_EVM_BUDGET",
                 "SDF_CAR_CFR_WEIGHT", "SDF_CAR_PULSE_ENERGY", "SDF_CAR_METER_WINDOW"):
        data = await apb.read(carrier + value(name))
        assert data == value(f"{name}_RESET"), f"{name} reads 0x{data:x} after reset"


def test_apb():
    run_corner("test_apb", 1, "system-corner1")
