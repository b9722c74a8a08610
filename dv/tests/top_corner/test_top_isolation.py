# Operator isolation and host protection

import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from corner_util import REGISTER_WAIT_STATES, reset, value
from isolation_map import (HOST_PROT, HOST_PROT_ALLOWED, HOST_PROT_REFUSED, LUT_READ_WAIT_STATES, LUT_TERM_SLOTS,
                           LUT_WRITE_WAIT_STATES, NUM_CARRIERS, NUM_TERMS, OPERATOR_PROTS, PULSE_WAIT_STATES,
                           REFUSED_STROBES, REFUSED_WAIT_STATES, WORD_MASK, OutputWatch, Port, branch_words,
                           carrier_words, compare, decodes_to_carrier, engine_window_words, engine_words,
                           global_words, lut_words, operator_alias, sign_extend, whole_map)
from tb.bench import CLOCK_PS, Bench

SYNC_STAGES = 2
SWAP_CLOCKS = 80
SERVED_LUT_ENTRY = 21
UNDERFLOW_CLOCKS = 40

COMMANDS = ("SWAP", "ROLLBACK", "TRIP_CLEAR", "GROUP_TRIP_CLEAR")


def branch_pattern(word, branch, groups):
    """Value programmed into a writable branch register, kept inside the ranges the units expect."""
    name = word.key.split(".", 1)[1]
    patterns = {
        "BR_CTRL": 0,
        "BR_GROUP": groups[branch],
        "BR_EVT_ENABLE": value("SDF_EVT_UNDERFLOW_MASK") & 0b0101 | value("SDF_EVT_SWAP_DONE_MASK"),
        "BR_CFR_THRESHOLD[0]": 0x2100 + 0x10 * branch,
        "BR_CFR_THRESHOLD[1]": 0x2300 + 0x10 * branch,
        "BR_CFR_PULSE[0]": 0x0C06,
        "BR_CFR_PULSE[1]": 0x0B0A,
        "BR_CFR_SHARE[0]": 0x6000 + branch,
        "BR_CFR_SHARE[1]": 0x7000 + branch,
        "BR_CFR_GUARANTEE[0]": 0x35,
        "BR_CFR_GUARANTEE[1]": 0x26,
        "BR_PROT_WINDOW": 0x0B,
        "BR_PROT_MEAN_LIMIT": 0x12345678 + branch,
        "BR_PROT_PEAK_LIMIT": 0x76543210 + branch,
        "BR_PROT_RAMP": 0x80 + branch,
        "BR_GLIM_WINDOW": 0x09,
        "BR_GLIM_LIMIT[0]": 0x00ABCDE0 + branch,
        "BR_GLIM_LIMIT[1]": 0x00FEDCB0 + branch,
    }
    if name.startswith("BR_DPD_LAG"):
        term = int(name[len("BR_DPD_LAG["):-1])
        return ((term + 1) % 4) | (((term + 2) % 4) << 4)
    if name.startswith("BR_CFR_SPILL"):
        pair = 4 * int(name[len("BR_CFR_SPILL[")]) + int(name[-2])
        return (0x0040 + 0x10 * pair + branch) * 0x0001_0001 & word.mask
    return patterns[name]


def engine_pattern(word):
    """Value programmed into a writable engine register. Adaptation stays disabled."""
    data = (0x5A3C_96E1 ^ (word.offset * 0x0101_0101)) & word.mask
    if word.key.endswith("ENG_BR_CTRL"):
        data &= ~value("SDF_ENG_BR_CTRL_ENABLE_MASK")
    return data


async def read_max_basis(port):
    build2 = await port.read(value("SDF_BUILD2"))
    return (build2 & value("SDF_BUILD2_MAX_BASIS_MASK")) >> value("SDF_BUILD2_MAX_BASIS_SHIFT")


def carrier_pattern(word):
    """Value programmed into a carrier register or pulse entry, distinct per carrier."""
    name = word.key.split(".", 2)[2]
    tag = 16 * word.branch + word.carrier
    if name.startswith("CAR_PULSE["):
        index = int(name[len("CAR_PULSE["):-1])
        entry = (tag << 8) | (index << 2) | 1
        return entry | 0x8000 if index % 2 else entry
    patterns = {
        "CAR_CTRL": 0,
        "CAR_GAIN": 0x3000 + tag,
        "CAR_FREQ": (0x01234567 * (word.carrier + 1) + (word.branch << 28)) & WORD_MASK,
        "CAR_EVM_BUDGET": 0x0500 + tag,
        "CAR_CFR_WEIGHT": 0x1800 + tag,
        "CAR_PULSE_ENERGY": 0x2345 + tag,
        "CAR_METER_WINDOW": 9 + word.carrier,
    }
    return patterns[name]


def refused_data(word, expected, index):
    """Write data that would show in the map if a refused write acted."""
    if word.access in ("W1C", "WC"):
        return WORD_MASK
    if word.access == "WO":
        return value(f"SDF_BR_CMD_{COMMANDS[index % len(COMMANDS)]}_MASK")
    if word.key.endswith("CAR_CTRL"):
        return 1
    return ~expected.get(word.key, 0x15555) & WORD_MASK


async def program(dut, port, groups):
    """Program every writable register and pulse entry through a permitted master and read it back."""
    num_branches = len(groups)
    for branch in range(num_branches):
        for index, word in enumerate(branch_words(branch)):
            if word.access != "RW":
                continue
            data = branch_pattern(word, branch, groups)
            prot = HOST_PROT_ALLOWED[index % 2]
            await port.write(word.address(), data, prot=prot, wait_states=REGISTER_WAIT_STATES)
            seen = await port.read(word.address(), prot=prot, wait_states=REGISTER_WAIT_STATES)
            assert seen == word.readback(data), f"{word.key}: wrote 0x{data:x}, read 0x{seen:x}"
    await port.write(value("SDF_SCRATCH"), 0xA5C3_0F96)
    dut._log.info("branch registers of %d branch(es) programmed through the host window", num_branches)

    # Program the engine registers with adaptation left disabled
    for index, word in enumerate(engine_words(num_branches, await read_max_basis(port))):
        if word.access != "RW":
            continue
        data = engine_pattern(word)
        prot = HOST_PROT_ALLOWED[index % 2]
        await port.write(word.address(), data, prot=prot, wait_states=REGISTER_WAIT_STATES)
        seen = await port.read(word.address(), prot=prot, wait_states=REGISTER_WAIT_STATES)
        assert seen == word.readback(data), f"{word.key}: wrote 0x{data:x}, read 0x{seen:x}"
    dut._log.info("engine registers programmed through the host window")

    # Program the carriers through their own windows with every pprot value
    for branch in range(num_branches):
        for carrier in range(NUM_CARRIERS):
            for index, word in enumerate(carrier_words(branch, carrier)):
                if word.access == "RO":
                    continue
                data = carrier_pattern(word)
                prot = OPERATOR_PROTS[index % len(OPERATOR_PROTS)]
                waits = PULSE_WAIT_STATES if word.access == "MEM" else REGISTER_WAIT_STATES
                await port.write(word.address(groups), data, prot=prot, wait_states=waits)
                seen = await port.read(word.address(groups), prot=prot, wait_states=waits)
                assert seen == word.readback(data), f"{word.key}: wrote 0x{data:x}, read 0x{seen:x}"
    dut._log.info("carrier registers and pulse tables programmed through the operator windows")


async def raise_events(dut, port, groups):
    """Leave underflow flags and counts behind, swap every branch out of bypass and clear SWAP_DONE."""
    num_branches = len(groups)
    for branch in range(num_branches):
        for carrier in range(NUM_CARRIERS):
            word = carrier_words(branch, carrier)[0]
            await port.write(word.address(groups), 1, prot=0b010)
    await ClockCycles(dut.clk, UNDERFLOW_CLOCKS)
    for branch in range(num_branches):
        for carrier in range(NUM_CARRIERS):
            word = carrier_words(branch, carrier)[0]
            await port.write(word.address(groups), 0, prot=0b010)

    # Swap in bypass so that ROLLBACK_VALID is set and a stray swap or rollback would show
    for branch in range(num_branches):
        await port.write(value("SDF_BRANCH_BASE", branch) + value("SDF_BR_CMD"), value("SDF_BR_CMD_SWAP_MASK"))
    await ClockCycles(dut.clk, SWAP_CLOCKS)
    for branch in range(num_branches):
        base = value("SDF_BRANCH_BASE", branch)
        await port.write(base + value("SDF_BR_EVT_FLAG"), value("SDF_EVT_SWAP_DONE_MASK"))
        status = await port.read(base + value("SDF_BR_STATUS"))
        flags = await port.read(base + value("SDF_BR_EVT_FLAG"))
        count = await port.read(base + value("SDF_BR_CNT_UNDERFLOW", 0))
        dut._log.info("branch %d: BR_STATUS 0x%02x, BR_EVT_FLAG 0x%x, underflow count %d", branch, status, flags,
                      count)
        assert status & value("SDF_BR_STATUS_ROLLBACK_VALID_MASK"), f"branch {branch}: no rollback copy after swap"
        assert flags & 0xF == 0xF and count > 0, f"branch {branch}: underflows not recorded"


async def start(dut, groups):
    await reset(dut, first=True)
    await ClockCycles(dut.clk, 4)
    port = Port(dut)
    for branch, bits in enumerate(groups):
        await port.write(value("SDF_BRANCH_BASE", branch) + value("SDF_BR_GROUP"), bits)
    return port


async def check_map(dut, port, groups, words, expected, where):
    seen = await port.read_words(words, groups)
    differences = compare(expected, seen)
    for line in differences[:20]:
        dut._log.error("%s: %s", where, line)
    assert not differences, f"{len(differences)} word(s) changed {where}, first {differences[0]}"
    dut._log.info("%d words of the map unchanged %s", len(words), where)


class Prepared:
    """A programmed block with events raised, its map copy and an output watch."""

    def __init__(self, dut, port, groups, words, expected):
        self.dut = dut
        self.port = port
        self.groups = groups
        self.words = words
        self.expected = expected
        self.watch = OutputWatch(dut)
        self.watcher = cocotb.start_soon(self.watch.run())

    async def serve(self):
        """Serve a few writes from every kind of master as a positive control and track them."""
        port = self.port
        expected = self.expected
        base = value("SDF_BRANCH_BASE", 0)
        self.watch.check("before the served writes")
        self.watcher.cancel()
        await port.write(value("SDF_SCRATCH"), 0x0BAD_F00D, prot=0b101)
        expected["SCRATCH"] = 0x0BAD_F00D
        await port.write(base + value("SDF_BR_CFR_THRESHOLD", 1), 0x2468, prot=0b101)
        expected["b0.BR_CFR_THRESHOLD[1]"] = 0x2468
        await port.write(base + value("SDF_BR_EVT_FLAG"), 0b0001, prot=0b001)
        expected["b0.BR_EVT_FLAG"] &= ~1
        expected["b0.BR_EVT_PENDING"] &= ~1
        await port.write(base + value("SDF_BR_CNT_UNDERFLOW", 1), 0, prot=0b101)
        expected["b0.BR_CNT_UNDERFLOW[1]"] = 0
        lut = value("SDF_LUT_BASE", 0) + value("SDF_LUT_OFFSET", 3, SERVED_LUT_ENTRY, 1)
        await port.write(lut, 0x2_0001, prot=0b101, wait_states=LUT_WRITE_WAIT_STATES)
        assert await port.read(lut, wait_states=LUT_READ_WAIT_STATES) == sign_extend(0x2_0001, 18)
        expected[f"b0.lut.shadow.t3.e{SERVED_LUT_ENTRY}.Q"] = sign_extend(0x2_0001, 18)
        for carrier in range(NUM_CARRIERS):
            word = carrier_words(0, carrier)[1]
            pulse = carrier_words(0, carrier)[8 + carrier]
            await port.write(word.address(self.groups), 0x1111 * (carrier + 1), prot=OPERATOR_PROTS[carrier + 4])
            expected[word.key] = 0x1111 * (carrier + 1)
            await port.write(pulse.address(self.groups), 0x7FF0 + carrier, prot=OPERATOR_PROTS[carrier],
                             wait_states=PULSE_WAIT_STATES)
            expected[pulse.key] = 0x7FF0 + carrier

    async def check(self):
        await check_map(self.dut, self.port, self.groups, self.words, self.expected, "by refused accesses")
        self.dut._log.info("%d accesses refused, %d served", self.port.refused, self.port.served)


async def define_served_entry(port):
    """Write every term of the shadow entry that the served LUT write reaches.

    A LUT write rewrites the whole entry in every replica of the bank, so the
    other terms of a never-written entry read back differently afterwards, as
    the DPD specification allows. Writing them first keeps the map comparison
    to words whose contents are defined.
    """
    base = value("SDF_LUT_BASE", 0)
    for term in range(NUM_TERMS):
        for part in (0, 1):
            await port.write(base + value("SDF_LUT_OFFSET", term, SERVED_LUT_ENTRY, part),
                             (0x1357 * (term + 1) + part) & 0x3FFFF, wait_states=LUT_WRITE_WAIT_STATES)


async def prepare(dut):
    """Program the block, raise events and take the whole map through permitted masters."""
    num_branches = len(dut.dac_valid)
    groups = [(0b1010 + branch) & 0xF for branch in range(num_branches)]
    port = await start(dut, groups)
    await program(dut, port, groups)
    await raise_events(dut, port, groups)
    await define_served_entry(port)
    words = whole_map(num_branches, await read_max_basis(port))
    expected = await port.read_words(words, groups)
    dut._log.info("map copy taken: %d words", len(words))
    return Prepared(dut, port, groups, words, expected)


@cocotb.test()
async def operator_refusals(dut):
    """Cross-group accesses and operator aliases of host words end in PSLVERR and change nothing."""
    block = await prepare(dut)
    port, groups, expected = block.port, block.groups, block.expected
    num_branches = len(groups)

    # Reach every carrier word through the other group's window, with every pprot
    count = 0
    for branch in range(num_branches):
        for carrier in range(NUM_CARRIERS):
            own = (groups[branch] >> carrier) & 1
            for word in carrier_words(branch, carrier):
                address = word.address(group=1 - own)
                await port.refuse(address, False, prot=OPERATOR_PROTS[count % 8], what=word.key)
                await port.refuse(address, True, refused_data(word, expected, count),
                                  prot=OPERATOR_PROTS[(count + 3) % 8], what=word.key,
                                  strobe=REFUSED_STROBES[count % 4])
                seen = await port.read(word.address(group=own), prot=OPERATOR_PROTS[(count + 5) % 8])
                assert seen == expected[word.key], f"{word.key} reads 0x{seen:x} after a refused write"
                count += 1
    dut._log.info("%d carrier words refused through the other group's window", count)
    block.watch.check("after the cross-group accesses")

    # Reach host words through their aliases in both operator windows
    basis = await read_max_basis(port)
    aliases = global_words() + engine_words(num_branches, basis) + engine_window_words(num_branches, basis)
    for branch in range(num_branches):
        aliases += branch_words(branch)
        aliases += lut_words(branch, terms=range(LUT_TERM_SLOTS), entries=(0, 63))
    count = 0
    skipped = 0
    for word in aliases:
        for group in (0, 1):
            address = operator_alias(word.address(), group)
            if decodes_to_carrier(address, groups, num_branches):
                skipped += 1
                continue
            await port.refuse(address, False, prot=OPERATOR_PROTS[count % 8], what=f"alias of {word.key}")
            await port.refuse(address, True, refused_data(word, expected, count),
                              prot=OPERATOR_PROTS[(count + 1) % 8], what=f"alias of {word.key}",
                              strobe=REFUSED_STROBES[count % 4])
            count += 1
    dut._log.info("%d host word aliases refused in the operator windows, %d that are carrier words skipped",
                  count, skipped)

    # Reach carrier words at their host-window aliases, where only unmapped space lies
    mapped = {word.address() for word in aliases}
    count = 0
    for branch in range(num_branches):
        for carrier in range(NUM_CARRIERS):
            for word in carrier_words(branch, carrier):
                address = word.address(group=0) & 0xFFFF
                if address in mapped:
                    continue
                await port.refuse(address, True, refused_data(word, expected, count), what=f"host alias of {word.key}")
                await port.refuse(address, False, prot=HOST_PROT_ALLOWED[count % 2], what=f"host alias of {word.key}")
                count += 1
    dut._log.info("%d carrier words refused at their host-window aliases to a privileged and secure master", count)
    block.watch.check("after the aliases")

    await block.serve()
    await block.check()


@cocotb.test()
async def host_refusals(dut):
    """Host-window accesses that are not privileged and secure end in PSLVERR and change nothing."""
    block = await prepare(dut)
    port, expected = block.port, block.expected
    num_branches = len(block.groups)

    # Reach every host register and a LUT, coefficient and capture sample with the refused pprot values in turn
    basis = await read_max_basis(port)
    host = global_words() + engine_words(num_branches, basis) + engine_window_words(num_branches, basis)
    for branch in range(num_branches):
        host += branch_words(branch)
        host += lut_words(branch, terms=range(LUT_TERM_SLOTS), entries=(0, 21, 42, 63))
    for index, word in enumerate(host):
        await port.refuse(word.address(), False, prot=HOST_PROT_REFUSED[index % 6], what=word.key)
        await port.refuse(word.address(), True, refused_data(word, expected, index),
                          prot=HOST_PROT_REFUSED[(index + 1) % 6], what=word.key, strobe=REFUSED_STROBES[index % 4])
    dut._log.info("%d host words refused to masters that are not privileged and secure", len(host))

    # Run every refused pprot against the registers with side effects
    keyed = {word.key: word for word in host}
    sensitive = ["SCRATCH", "ENG_SLOT_LEN", "ENG_CAP_CMD", "ENG_CAP_PAGE"]
    for branch in range(num_branches):
        sensitive += [f"b{branch}.{name}" for name in ("BR_CTRL", "BR_CMD", "BR_GROUP", "BR_EVT_FLAG",
                                                      "BR_CNT_UNDERFLOW[0]", "lut.shadow.t3.e21.Q",
                                                      "ENG_BR_CMD", "ENG_BR_CTRL")]
    for key in sensitive:
        word = keyed[key]
        for index, prot in enumerate(HOST_PROT_REFUSED):
            await port.refuse(word.address(), False, prot=prot, what=key)
            await port.refuse(word.address(), True, refused_data(word, expected, index), prot=prot, what=key,
                              strobe=0xF if index % 3 else 0x0)
    for address in (0x00028, 0x00FFC, value("SDF_BRANCH_BASE", 0) + 0x01C, value("SDF_BRANCH_BASE", 3) + 0x20,
                    value("SDF_LUT_BASE", 0) + 0x3FFC, 0x1FFFC):
        for prot in HOST_PROT_REFUSED[::2]:
            await port.refuse(address, True, WORD_MASK, prot=prot, what="unmapped")
    dut._log.info("every refused pprot tried on %d registers with side effects", len(sensitive))

    # Check that the host still reaches them with pprot[2] either way
    for key in sensitive:
        for prot in HOST_PROT_ALLOWED:
            seen = await port.read(keyed[key].address(), prot=prot)
            assert seen == expected[key], f"{key} reads 0x{seen:x} with pprot {prot:03b} after refused writes"

    await block.serve()
    await block.check()


async def back_to_back(port, address, write, data=0, prot=HOST_PROT):
    """Start a transfer in the clock after the previous one completed."""
    return await port.apb.transfer(address, write, data, 0xF, prot, drive_now=True)


@cocotb.test()
async def carrier_move(dut):
    """A carrier moved between groups right after its old operator's pulse table access."""
    num_branches = len(dut.dac_valid)
    port = await start(dut, [0] * num_branches)
    branch = num_branches - 1
    moved = 1
    group_address = value("SDF_BRANCH_BASE", branch) + value("SDF_BR_GROUP")

    def carrier_address(group, carrier, name, *args):
        return value("SDF_CARRIER_BASE", group, branch, carrier) + value(name, *args)

    await port.write(carrier_address(0, moved, "SDF_CAR_GAIN"), 0x2222, prot=0b000)

    # Move the carrier to group 1 right after group 0 writes its pulse table
    pulse = carrier_address(0, moved, "SDF_CAR_PULSE", 5)
    _, error, waits = await port.apb.transfer(pulse, True, 0x0ACE, prot=0b010)
    assert not error and waits == PULSE_WAIT_STATES, f"old group's pulse write: {error}, {waits} wait states"
    _, error, waits = await back_to_back(port, group_address, True, 1 << moved)
    assert not error and waits == REGISTER_WAIT_STATES, f"BR_GROUP write: {error}, {waits} wait states"
    data, error, waits = await back_to_back(port, pulse, True, 0x0BAD, prot=0b010)
    assert error and data == 0 and waits == REFUSED_WAIT_STATES, \
        f"old group's pulse write after the move: pslverr {error}, {waits} wait states"
    data, error, waits = await back_to_back(port, carrier_address(0, moved, "SDF_CAR_GAIN"), False, prot=0b011)
    assert error and data == 0 and waits == REFUSED_WAIT_STATES, "old group's register read after the move served"
    data, error, waits = await back_to_back(port, carrier_address(1, moved, "SDF_CAR_PULSE", 5), False, prot=0b110)
    assert not error and data == 0x0ACE and waits == PULSE_WAIT_STATES, \
        f"new group reads 0x{data:x} (pslverr {error}, {waits} wait states), expected the old group's 0xace"
    assert await port.read(carrier_address(1, moved, "SDF_CAR_GAIN"), prot=0b100) == 0x2222
    assert await port.read(carrier_address(0, 0, "SDF_CAR_GAIN"), prot=0b000) == 0x4000
    dut._log.info("carrier %d.%d moved to group 1 between two back-to-back pulse writes of group 0", branch, moved)

    # Move it back right after group 1 reads and writes its pulse table
    pulse = carrier_address(1, moved, "SDF_CAR_PULSE", 6)
    await port.write(pulse, 0x1234, prot=0b111, wait_states=PULSE_WAIT_STATES)
    data, error, waits = await port.apb.transfer(pulse, False, prot=0b111)
    assert not error and data == 0x1234 and waits == PULSE_WAIT_STATES
    _, error, _ = await back_to_back(port, group_address, True, 0)
    assert not error
    data, error, waits = await back_to_back(port, pulse, False, prot=0b111)
    assert error and data == 0 and waits == REFUSED_WAIT_STATES, "old group's pulse read after the move served"
    data, error, waits = await back_to_back(port, carrier_address(0, moved, "SDF_CAR_PULSE", 6), False, prot=0b001)
    assert not error and data == 0x1234 and waits == PULSE_WAIT_STATES, f"new group reads 0x{data:x}"
    assert await port.read(carrier_address(0, moved, "SDF_CAR_PULSE", 5)) == 0x0ACE
    dut._log.info("carrier moved back to group 0 right after group 1 read its pulse table")

    # Interleave both groups' pulse writes with moves and track which group owns the carrier
    rng = random.Random(5)
    entries = range(8, 16)
    owner = 0
    table = {entry: await port.read(carrier_address(owner, moved, "SDF_CAR_PULSE", entry)) for entry in entries}
    moves = 0
    for step in range(48):
        if rng.random() < 0.3:
            owner ^= 1
            _, error, _ = await back_to_back(port, group_address, True, owner << moved)
            assert not error
            moves += 1
            continue
        group = rng.randrange(2)
        entry = rng.choice(entries)
        data = rng.getrandbits(16)
        _, error, waits = await back_to_back(port, carrier_address(group, moved, "SDF_CAR_PULSE", entry), True,
                                             data, prot=rng.randrange(8))
        if group == owner:
            assert not error and waits == PULSE_WAIT_STATES, f"step {step}: owner's pulse write refused"
            table[entry] = sign_extend(data, 16)
        else:
            assert error and waits == REFUSED_WAIT_STATES, f"step {step}: pulse write of group {group} served"
    for entry in entries:
        seen = await port.read(carrier_address(owner, moved, "SDF_CAR_PULSE", entry), prot=0b010)
        assert seen == table[entry], f"pulse entry {entry} reads 0x{seen:x}, expected 0x{table[entry]:x}"
    dut._log.info("48 back-to-back steps with %d moves, pulse table as the owner at each step left it", moves)


@cocotb.test()
async def refused_move(dut):
    """A BR_GROUP write that is not privileged and secure moves no carrier."""
    num_branches = len(dut.dac_valid)
    port = await start(dut, [0] * num_branches)
    branch = num_branches - 1
    moved = 1
    group_address = value("SDF_BRANCH_BASE", branch) + value("SDF_BR_GROUP")
    old = value("SDF_CARRIER_BASE", 0, branch, moved) + value("SDF_CAR_PULSE", 5)
    new = value("SDF_CARRIER_BASE", 1, branch, moved) + value("SDF_CAR_PULSE", 5)
    await port.write(old, 0x0ACE, prot=0b010)

    # Try each refused pprot, then the old group at once
    for prot in HOST_PROT_REFUSED:
        await port.refuse(group_address, True, 1 << moved, prot=prot, what="BR_GROUP")
        data, error, _ = await back_to_back(port, old, False, prot=prot)
        assert not error and data == 0x0ACE, f"carrier left group 0 after a BR_GROUP write with pprot {prot:03b}"
        _, error, _ = await back_to_back(port, new, False, prot=prot)
        assert error, f"carrier joined group 1 after a BR_GROUP write with pprot {prot:03b}"
    assert await port.read(group_address) == 0
    dut._log.info("BR_GROUP writes refused with every pprot that is not privileged and secure")

    # Check that a privileged and secure write with pprot[2] set still moves it
    await port.write(group_address, 1 << moved, prot=0b101)
    data, error, _ = await back_to_back(port, new, False, prot=0b011)
    assert not error and data == 0x0ACE, "carrier not in group 1 after a served BR_GROUP write"
    dut._log.info("served BR_GROUP write with pprot 101 moved the carrier")


@cocotb.test()
async def refused_during_swap(dut):
    """A refused LUT access ends in access clock 5 while a served one waits for the pending swap."""
    num_branches = len(dut.dac_valid)
    port = await start(dut, [0] * num_branches)
    lut = value("SDF_LUT_BASE", 0)
    target = lut + value("SDF_LUT_OFFSET", 2, 17, 0)
    served = lut + value("SDF_LUT_OFFSET", 2, 18, 1)
    old_active = await port.read(lut + value("SDF_LUT_ACTIVE") + value("SDF_LUT_OFFSET", 2, 17, 0))
    await port.write(value("SDF_BRANCH_BASE", 0) + value("SDF_BR_CMD"), value("SDF_BR_CMD_SWAP_MASK"))

    # Refuse shadow accesses while the swap is pending, which lasts 65 clocks
    for index, prot in enumerate(HOST_PROT_REFUSED):
        await port.refuse(target, index % 2 == 0, ~old_active, prot=prot, what="shadow LUT during a swap")
    busy = await port.read(value("SDF_BRANCH_BASE", 0) + value("SDF_BR_STATUS"))
    assert busy & value("SDF_BR_STATUS_SWAP_BUSY_MASK"), "swap finished before the refused accesses ended"
    dut._log.info("%d refused LUT accesses ended in access clock 5 with the swap pending", len(HOST_PROT_REFUSED))

    # Serve a shadow write, which waits for the swap
    _, error, waits = await port.apb.transfer(served, True, 0x1_2345, prot=0b101)
    assert not error and waits > LUT_WRITE_WAIT_STATES, f"served shadow write: pslverr {error}, {waits} wait states"
    assert await port.read(served) == sign_extend(0x1_2345, 18)
    seen = await port.read(target)
    assert seen == old_active, f"shadow word 0x{seen:x} after the swap, expected the old active 0x{old_active:x}"
    dut._log.info("served shadow write took %d wait states behind the swap, refused writes left no trace", waits)


async def hold_through_reset(port, address, write, data, prot, clocks=12):
    """Hold psel and penable through a reset and return (access clock of pready, pslverr, prdata)."""
    dut = port.dut
    await FallingEdge(dut.clk)
    await port.apb.setup(address, write, data, prot=prot)
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await RisingEdge(dut.clk)
    await Timer(CLOCK_PS // 3, unit="ps")
    dut.rst_n.value = 0
    await quiet_reset(dut, clocks)

    # Count access clocks from the first clock after the release has propagated
    for clock in range(1, 4 * REGISTER_WAIT_STATES):
        await ReadOnly()
        if dut.pready.value.is_resolvable and int(dut.pready.value):
            result = clock, bool(int(dut.pslverr.value)), int(dut.prdata.value)
            await FallingEdge(dut.clk)
            port.apb.idle()
            return result
        await FallingEdge(dut.clk)
    raise AssertionError(f"no pready for the transfer held through reset at 0x{address:05x}")


async def reset_and_release(port, clocks=12):
    """Reset in the middle of a clock and return at the first clock after the release has propagated."""
    dut = port.dut
    await RisingEdge(dut.clk)
    await Timer(CLOCK_PS // 3, unit="ps")
    dut.rst_n.value = 0
    port.apb.idle()
    await quiet_reset(dut, clocks)


async def quiet_reset(dut, clocks):
    """Hold reset, release it and wait until the release has propagated, with pready low throughout."""
    for _ in range(clocks):
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 0, "pready high in reset"
    dut.rst_n.value = 1
    for _ in range(SYNC_STAGES):
        await ReadOnly()
        assert int(dut.pready.value) == 0, "pready high before the release has propagated"
        await FallingEdge(dut.clk)


async def reset_sequence(dut, refused, prot, checked, checked_prot, label):
    """Resets in traffic with a refused master at `refused` and a served host master.

    A refused write to `refused` would show at `checked`, read through a permitted master, which
    must keep its reset value of zero.
    """
    num_branches = len(dut.dac_valid)
    port = await start(dut, [0b1100] * num_branches)
    scratch = value("SDF_SCRATCH")
    group_address = value("SDF_BRANCH_BASE", 0) + value("SDF_BR_GROUP")
    await port.write(scratch, 0x600D_0001)
    for carrier in range(NUM_CARRIERS):
        group = (0b1100 >> carrier) & 1
        await port.write(value("SDF_CARRIER_BASE", group, 0, carrier) + value("SDF_CAR_CTRL"), 1, prot=0b010)

    # Stream a ramp into every carrier so that the reset meets running traffic
    bench = Bench(dut, num_branches)
    ramp = (np.arange(4000) % 512 - 256) * 32
    for branch in range(num_branches):
        for carrier in range(NUM_CARRIERS):
            bench.lane(branch, carrier).load(ramp, -ramp)
    bench.start()
    await ClockCycles(dut.clk, 100)

    # Reset during a refused write, then a refused read in the first clock
    await FallingEdge(dut.clk)
    await port.apb.setup(refused, True, 1, prot=prot)
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await reset_and_release(port)
    data, error, waits = await port.apb.transfer(refused, False, prot=prot, drive_now=True)
    assert error and data == 0 and waits == REFUSED_WAIT_STATES, \
        f"{label} read in the first clock after reset: pslverr {error}, 0x{data:x}, {waits} wait states"
    dut._log.info("%s read in the first clock after reset: PSLVERR after %d wait states", label, waits)
    data, error, waits = await back_to_back(port, scratch, False)
    assert not error and data == 0, f"SCRATCH 0x{data:x} after reset"
    data, error, _ = await back_to_back(port, group_address, False)
    assert not error and data == 0, f"BR_GROUP 0x{data:x} after reset"
    assert await port.read(checked, prot=checked_prot) == 0, f"{label} write abandoned by reset took effect"

    # Reset during a served write, then a served read in the first clock
    await port.write(scratch, 0x600D_0002)
    await FallingEdge(dut.clk)
    await port.apb.setup(scratch, True, 0x600D_0003, prot=HOST_PROT)
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await reset_and_release(port)
    data, error, waits = await port.apb.transfer(value("SDF_ID"), False, prot=0b101, drive_now=True)
    assert not error and data == value("SDF_ID_RESET") and waits == REGISTER_WAIT_STATES, \
        f"served read in the first clock after reset: pslverr {error}, 0x{data:x}, {waits} wait states"
    assert await port.read(scratch) == 0, "a served write abandoned by reset took effect"
    dut._log.info("served read in the first clock after reset answered after %d wait states", waits)

    # Hold transfers through reset, which the port takes as new from the first clock
    clock, error, data = await hold_through_reset(port, refused, True, 1, prot=prot)
    assert (clock, error, data) == (5, True, 0), \
        f"{label} write held through reset: pready in access clock {clock}, pslverr {error}"
    assert await port.read(checked, prot=checked_prot) == 0, f"{label} write held through reset took effect"
    clock, error, data = await hold_through_reset(port, scratch, True, 0x600D_0005, prot=0b101)
    assert (clock, error, data) == (5, False, 0), \
        f"served write held through reset: pready in access clock {clock}, pslverr {error}"
    assert await port.read(scratch) == 0x600D_0005, "a served write held through reset did not take effect"
    dut._log.info("transfers held through reset answered in access clock 5 of the first clocks after it")
    bench.stop()


@cocotb.test()
async def reset_operator(dut):
    """Reset in traffic with a master in the window of the group that does not own the carrier."""
    control = value("SDF_CAR_CTRL")
    await reset_sequence(dut, value("SDF_CARRIER_BASE", 1, 0, 0) + control, 0b010,
                         value("SDF_CARRIER_BASE", 0, 0, 0) + control, 0b010, "group 1")


@cocotb.test()
async def reset_host(dut):
    """Reset in traffic with a host-window master that is not privileged and secure."""
    scratch = value("SDF_SCRATCH")
    await reset_sequence(dut, scratch, 0b000, scratch, HOST_PROT, "non-privileged host")


async def branch_setup(dut):
    """Give each branch its own groups, program a few words of every carrier and take a copy."""
    num_branches = len(dut.dac_valid)
    groups = [(0b0011, 0b0101, 0b1010, 0b1100)[branch % 4] for branch in range(num_branches)]
    port = await start(dut, groups)
    selected = ("CAR_CTRL", "CAR_GAIN", "CAR_PULSE[0]", "CAR_PULSE[31]")
    carriers = [word for branch in range(num_branches) for carrier in range(NUM_CARRIERS)
                for word in carrier_words(branch, carrier) if word.key.endswith(selected)]
    for index, word in enumerate(carriers):
        if word.access != "RO":
            await port.write(word.address(groups), carrier_pattern(word), prot=OPERATOR_PROTS[index % 8])
    words = global_words() + carriers
    for branch in range(num_branches):
        words += branch_words(branch) + lut_words(branch, terms=(4,), entries=(7,), views=("shadow",))
    expected = await port.read_words(words, groups)
    dut._log.info("copy of %d words taken over %d branches", len(words), num_branches)
    return port, groups, words, expected


async def branch_serve(dut, port, groups, words, expected):
    """Serve a write in every branch as a positive control and compare the copy."""
    for branch in range(len(groups)):
        address = value("SDF_BRANCH_BASE", branch) + value("SDF_BR_CFR_THRESHOLD", 0)
        await port.write(address, 0x3000 + branch, prot=HOST_PROT_ALLOWED[branch % 2])
        expected[f"b{branch}.BR_CFR_THRESHOLD[0]"] = 0x3000 + branch
        word = carrier_words(branch, branch % NUM_CARRIERS)[1]
        await port.write(word.address(groups), 0x0F00 + branch, prot=OPERATOR_PROTS[branch])
        expected[word.key] = 0x0F00 + branch
    await check_map(dut, port, groups, words, expected, "in any branch")


@cocotb.test()
async def branch_windows(dut):
    """Each branch's BR_GROUP governs only its own carriers."""
    port, groups, words, expected = await branch_setup(dut)

    # Reach each branch's carriers through the other window
    count = 0
    for index, word in enumerate(words):
        if word.host:
            continue
        own = (groups[word.branch] >> word.carrier) & 1
        await port.refuse(word.address(group=1 - own), index % 2 == 0, refused_data(word, expected, index),
                          prot=OPERATOR_PROTS[index % 8], what=word.key)
        count += 1
    dut._log.info("%d carrier words refused through the other group's window", count)
    await branch_serve(dut, port, groups, words, expected)


@cocotb.test()
async def branch_protection(dut):
    """Every branch refuses its control registers and LUT to masters that are not privileged and secure."""
    port, groups, words, expected = await branch_setup(dut)

    # Refuse a read and a write of each
    keys = ("BR_CTRL", "BR_CMD", "BR_GROUP", "BR_EVT_ENABLE", "BR_CFR_THRESHOLD[0]", "lut.shadow.t4.e7.I")
    count = 0
    for index, word in enumerate(words):
        if word.host and word.key.split(".", 1)[-1] in keys:
            await port.refuse(word.address(), True, refused_data(word, expected, index),
                              prot=HOST_PROT_REFUSED[index % 6], what=word.key)
            await port.refuse(word.address(), False, prot=HOST_PROT_REFUSED[(index + 3) % 6], what=word.key)
            count += 1
    dut._log.info("%d branch words refused to masters that are not privileged and secure", count)
    await branch_serve(dut, port, groups, words, expected)


def run_isolation(testcase, branches):
    from common.sim import run_top
    run_top("test_top_isolation", Path(__file__).parent, branches, build_name=f"system-corner{branches}",
            testcase=testcase)


def test_isolation_operators():
    run_isolation(["operator_refusals", "carrier_move", "reset_operator"], 1)


def test_isolation_host():
    run_isolation(["host_refusals", "refused_move", "refused_during_swap", "reset_host"], 1)


def test_isolation_branches():
    run_isolation(["branch_windows"], 4)


def test_isolation_branch_protection():
    run_isolation(["branch_protection"], 4)
