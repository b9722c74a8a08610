# Register map walk of the isolation tests

from dataclasses import dataclass

from cocotb.triggers import FallingEdge

from corner_util import REGISTER_WAIT_STATES, TimedApb, value

WORD_MASK = 0xFFFFFFFF

HOST_PROT = 0b001
HOST_PROT_ALLOWED = (0b001, 0b101)
HOST_PROT_REFUSED = (0b000, 0b010, 0b011, 0b100, 0b110, 0b111)
OPERATOR_PROTS = tuple(range(8))
REFUSED_STROBES = (0xF, 0x0, 0x3, 0x8)

REFUSED_WAIT_STATES = REGISTER_WAIT_STATES
PULSE_WAIT_STATES = REGISTER_WAIT_STATES + 1
LUT_WRITE_WAIT_STATES = REGISTER_WAIT_STATES + 2
LUT_READ_WAIT_STATES = REGISTER_WAIT_STATES + 4

NUM_CARRIERS = 4
NUM_TERMS = 12
LUT_TERM_SLOTS = 16
LUT_ENTRIES = 64
PULSE_ENTRIES = 32
HOST_WINDOW_END = 0x20000

GLOBAL_REGISTERS = [
    ("ID", "RO", 0), ("VERSION", "RO", 0), ("BUILD0", "RO", 0), ("BUILD1", "RO", 0),
    ("BUILD2", "RO", 0), ("BUILD3", "RO", 0), ("IRQ_STATUS", "RO", 0),
    ("SCRATCH", "RW", WORD_MASK),
]

# Engine settings with their fields; ENG_BASIS[t] is added for each basis term of the build
ENGINE_REGISTERS = [
    ("ENG_BASIS_COUNT", "RW", ("COUNT",)), ("ENG_LAG", "RW", ("FIRST", "BLOCKS")),
    ("ENG_QUALITY", "RW", ("VALUE",)), ("ENG_DIAG_FLOOR", "RW", ("LOG2",)), ("ENG_LAMBDA", "RW", ("VALUE",)),
    ("ENG_MU", "RW", ("VALUE",)), ("ENG_PIVOT", "RW", ("VALUE",)), ("ENG_STEP_LIMIT", "RW", ("VALUE",)),
    ("ENG_ERR_RATIO", "RW", ("VALUE",)), ("ENG_GAIN_RE", "RW", ("VALUE",)), ("ENG_GAIN_IM", "RW", ("VALUE",)),
    ("ENG_SLOT_LEN", "RW", ("LEN",)), ("ENG_SETTLE", "RW", ("LEN",)), ("ENG_BOUND", "RW", ("BOUND",)),
    ("ENG_CAP_LEN", "RW", ("LENGTH",)), ("ENG_CLIP", "RW", ("LEVEL", "LIMIT")),
    ("ENG_REF_FLOOR", "RW", ("VALUE",)), ("ENG_OBS_FLOOR", "RW", ("VALUE",)), ("ENG_CAP_HOLD", "RW", ("HOLD",)),
    ("ENG_CAP_PAGE", "RW", ("BUFFER", "STREAM", "PAGE")), ("ENG_CAP_CMD", "WO", ()),
    ("ENG_CAP_STATUS", "RO", ()), ("ENG_SLOT_STATUS", "RO", ()),
]

ENGINE_BRANCH_REGISTERS = [
    ("ENG_BR_CMD", "WO", ()), ("ENG_BR_STATUS", "RO", ()), ("ENG_BR_OUTCOME", "RO", ()),
    ("ENG_BR_DELAY", "RO", ()), ("ENG_BR_INV_GAIN_RE", "RO", ()), ("ENG_BR_INV_GAIN_IM", "RO", ()),
    ("ENG_BR_X_ENERGY_LO", "RO", ()), ("ENG_BR_X_ENERGY_HI", "RO", ()), ("ENG_BR_E_ENERGY_LO", "RO", ()),
    ("ENG_BR_E_ENERGY_HI", "RO", ()), ("ENG_BR_NERR", "RO", ()), ("ENG_BR_NERR_REF", "RO", ()),
    ("ENG_BR_CTRL", "RW", ("ENABLE", "WEIGHT")), ("ENG_BR_LAG", "RW", ("EIGHTHS", "VALID")),
]

CARRIER_REGISTERS = [
    ("CAR_CTRL", "RW", "SDF_CAR_CTRL_ENABLE_MASK"),
    ("CAR_GAIN", "RW", "SDF_CAR_GAIN_VALUE_MASK"),
    ("CAR_FREQ", "RW", "SDF_CAR_FREQ_VALUE_MASK"),
    ("CAR_EVM_BUDGET", "RW", "SDF_CAR_EVM_BUDGET_VALUE_MASK"),
    ("CAR_CFR_WEIGHT", "RW", "SDF_CAR_CFR_WEIGHT_VALUE_MASK"),
    ("CAR_PULSE_ENERGY", "RW", "SDF_CAR_PULSE_ENERGY_VALUE_MASK"),
    ("CAR_METER_WINDOW", "RW", "SDF_CAR_METER_WINDOW_VALUE_MASK"),
    ("CAR_POWER", "RO", None),
]


@dataclass(frozen=True)
class Word:
    """One word of the map. Carrier words take their address from the group at access time."""
    key: str
    access: str
    mask: int = WORD_MASK
    offset: int = 0
    branch: int = 0
    carrier: int = -1
    extend: int = 0

    @property
    def host(self):
        return self.carrier < 0

    def address(self, groups=None, group=None):
        if self.host:
            return self.offset
        if group is None:
            group = (groups[self.branch] >> self.carrier) & 1
        return value("SDF_CARRIER_BASE", group, self.branch, self.carrier) + self.offset

    def readback(self, data):
        """What a read returns after a served write of data."""
        if self.extend:
            field = data & ((1 << self.extend) - 1)
            sign = 1 << (self.extend - 1)
            return ((field ^ sign) - sign) & WORD_MASK
        return data & self.mask


def sign_extend(data, bits):
    return Word("", "MEM", extend=bits).readback(data)


def global_words():
    return [Word(name, access, mask, offset=value(f"SDF_{name}")) for name, access, mask in GLOBAL_REGISTERS]


def branch_words(branch):
    """Every mapped register of one branch block."""
    def field_mask(*names):
        mask = 0
        for name in names:
            mask |= value(f"SDF_{name}_MASK")
        return mask

    base = value("SDF_BRANCH_BASE", branch)
    entries = [
        ("BR_CTRL", (), "RW", field_mask("BR_CTRL_SOFT_RESET")),
        ("BR_CMD", (), "WO", 0),
        ("BR_STATUS", (), "RO", 0),
        ("BR_GROUP", (), "RW", field_mask("BR_GROUP_CARRIER")),
        ("BR_EVT_FLAG", (), "W1C", 0),
        ("BR_EVT_ENABLE", (), "RW", value("SDF_EVT_ALL_MASK")),
        ("BR_EVT_PENDING", (), "RO", 0),
    ]
    for stage in range(2):
        entries += [
            ("BR_CFR_THRESHOLD", (stage,), "RW", field_mask("BR_CFR_THRESHOLD_VALUE")),
            ("BR_CFR_PULSE", (stage,), "RW", field_mask("BR_CFR_PULSE_LEN", "BR_CFR_PULSE_LEAK_SHIFT")),
            ("BR_CFR_SHARE", (stage,), "RW", field_mask("BR_CFR_SHARE_VALUE")),
            ("BR_CFR_GUARANTEE", (stage,), "RW",
             field_mask("BR_CFR_GUARANTEE_GROUP0", "BR_CFR_GUARANTEE_GROUP1")),
        ]
    entries += [("BR_CFR_SPILL", (source, target), "RW", value("SDF_BR_CFR_SPILL_WRITABLE", source, target))
                for source in range(NUM_CARRIERS) for target in range(NUM_CARRIERS)]
    entries += [("BR_CFR_STALE", (), "W1C", 0)]
    entries += [("BR_DPD_LAG", (term,), "RW", field_mask("BR_DPD_LAG_MEM", "BR_DPD_LAG_ENV"))
                for term in range(NUM_TERMS)]
    entries += [
        ("BR_PROT_WINDOW", (), "RW", field_mask("BR_PROT_WINDOW_LOG2")),
        ("BR_PROT_MEAN_LIMIT", (), "RW", WORD_MASK),
        ("BR_PROT_PEAK_LIMIT", (), "RW", WORD_MASK),
        ("BR_PROT_RAMP", (), "RW", field_mask("BR_PROT_RAMP_LEN")),
        ("BR_GLIM_WINDOW", (), "RW", field_mask("BR_GLIM_WINDOW_LOG2")),
        ("BR_GLIM_LIMIT", (0,), "RW", WORD_MASK),
        ("BR_GLIM_LIMIT", (1,), "RW", WORD_MASK),
        ("BR_MEAN_POWER", (), "RO", 0),
        ("BR_PEAK_POWER", (), "RO", 0),
        ("BR_GROUP_POWER", (0,), "RO", 0),
        ("BR_GROUP_POWER", (1,), "RO", 0),
    ]
    entries += [("BR_CARRIER_POWER", (carrier,), "RO", 0) for carrier in range(NUM_CARRIERS)]
    entries += [("BR_CNT_UNDERFLOW", (carrier,), "WC", 0) for carrier in range(NUM_CARRIERS)]
    entries += [("BR_CNT_SUM_SAT", (), "WC", 0), ("BR_CNT_DPD_SAT", (), "WC", 0)]
    entries += [("BR_CNT_PEAK_DROP", (stage, group), "WC", 0) for stage in range(2) for group in range(2)]
    entries += [("BR_CNT_BUDGET_REFUSAL", (stage, carrier), "WC", 0)
                for stage in range(2) for carrier in range(NUM_CARRIERS)]

    words = []
    for name, args, access, mask in entries:
        label = name + "".join(f"[{arg}]" for arg in args)
        words.append(Word(f"b{branch}.{label}", access, mask, offset=base + value(f"SDF_{name}", *args),
                          branch=branch))
    return words


def carrier_words(branch, carrier):
    """The eight registers and 32 pulse entries of one carrier."""
    words = []
    for name, access, mask_name in CARRIER_REGISTERS:
        mask = value(mask_name) if mask_name else 0
        words.append(Word(f"b{branch}.c{carrier}.{name}", access, mask, offset=value(f"SDF_{name}"),
                          branch=branch, carrier=carrier))
    for index in range(PULSE_ENTRIES):
        words.append(Word(f"b{branch}.c{carrier}.CAR_PULSE[{index}]", "MEM", offset=value("SDF_CAR_PULSE", index),
                          branch=branch, carrier=carrier, extend=16))
    return words


def lut_words(branch, terms=range(NUM_TERMS), entries=range(LUT_ENTRIES), views=("shadow", "active")):
    """LUT window words of one branch. Terms 12 to 15 are the refused slots."""
    words = []
    for view in views:
        base = value("SDF_LUT_BASE", branch) + value("SDF_LUT_ACTIVE" if view == "active" else "SDF_LUT_SHADOW")
        for term in terms:
            for entry in entries:
                for part in (0, 1):
                    words.append(Word(f"b{branch}.lut.{view}.t{term}.e{entry}.{'IQ'[part]}", "MEM",
                                      offset=base + value("SDF_LUT_OFFSET", term, entry, part),
                                      branch=branch, extend=18))
    return words


def engine_words(num_branches, max_basis):
    """Engine settings, basis table and engine branch registers, the windows left out."""
    def field_mask(name, fields):
        mask = 0
        for field in fields:
            mask |= value(f"SDF_{name}_{field}_MASK")
        return mask

    base = value("SDF_ENG_BASE")
    words = [Word(name, access, field_mask(name, fields), offset=base + value(f"SDF_{name}"))
             for name, access, fields in ENGINE_REGISTERS]
    words += [Word(f"ENG_BASIS[{term}]", "RW", field_mask("ENG_BASIS", ("TERM", "POWER")),
                   offset=base + value("SDF_ENG_BASIS", term)) for term in range(max_basis)]
    for branch in range(num_branches):
        branch_base = value("SDF_ENG_BRANCH_BASE", branch)
        words += [Word(f"b{branch}.{name}", access, field_mask(name, fields), offset=branch_base + value(f"SDF_{name}"),
                       branch=branch) for name, access, fields in ENGINE_BRANCH_REGISTERS]
    return words


def engine_window_words(num_branches, max_basis):
    """Samples of the coefficient and capture windows for the refusal sweeps."""
    words = []
    for branch in range(num_branches):
        for view in ("CURRENT", "PREVIOUS"):
            for term in (0, max_basis - 1):
                for part in (0, 1):
                    offset = (value("SDF_COEF_BASE", branch) + value(f"SDF_COEF_{view}")
                              + value("SDF_COEF_OFFSET", term, part))
                    words.append(Word(f"b{branch}.coef.{view.lower()}.t{term}.{'RI'[part]}", "MEM",
                                      offset=offset, branch=branch))
    for word in (0, 1023, 2047):
        words.append(Word(f"capture.w{word}", "MEM",
                          offset=value("SDF_CAP_WINDOW_BASE") + value("SDF_CAP_WINDOW_OFFSET", word)))
    return words


def whole_map(num_branches, max_basis):
    words = global_words()
    for branch in range(num_branches):
        words += branch_words(branch)
        for carrier in range(NUM_CARRIERS):
            words += carrier_words(branch, carrier)
        words += lut_words(branch)
    words += engine_words(num_branches, max_basis)
    return words


def operator_alias(address, group):
    """The operator-window address of group g that carries the low 16 bits of a host address."""
    return value("SDF_OPER_BASE", group) + (address & 0xFFFF)


def decodes_to_carrier(address, groups, num_branches):
    """True if an operator-window address is a mapped word of a carrier of that window's group."""
    group = (address - HOST_WINDOW_END) >> 16
    offset = address & 0xFFFF
    branch = offset >> 12
    carrier = (offset >> 8) & 0xF
    within = offset & 0xFF
    if branch >= num_branches or carrier >= NUM_CARRIERS:
        return False
    if 0x20 <= within < 0x80:
        return False
    return (groups[branch] >> carrier) & 1 == group


class Port:
    """APB master with a protection type per access and the timing checks of refused accesses."""

    def __init__(self, dut):
        self.dut = dut
        self.apb = TimedApb(dut)
        self.refused = 0
        self.served = 0

    async def read(self, address, prot=HOST_PROT, wait_states=None):
        data, error, waits = await self.apb.transfer(address, False, prot=prot)
        assert not error, f"read 0x{address:05x} with pprot {prot:03b}: PSLVERR"
        if wait_states is not None:
            assert waits == wait_states, f"read 0x{address:05x}: {waits} wait states, expected {wait_states}"
        self.served += 1
        return data

    async def write(self, address, data, prot=HOST_PROT, strobe=0xF, wait_states=None):
        _, error, waits = await self.apb.transfer(address, True, data & WORD_MASK, strobe, prot)
        assert not error, f"write 0x{address:05x} with pprot {prot:03b}: PSLVERR"
        if wait_states is not None:
            assert waits == wait_states, f"write 0x{address:05x}: {waits} wait states, expected {wait_states}"
        self.served += 1

    async def refuse(self, address, write, data=0, prot=HOST_PROT, what="", strobe=0xF):
        """Run an access that must be refused, with zero data in access clock 5."""
        kind = "write" if write else "read"
        rdata, error, waits = await self.apb.transfer(address, write, data & WORD_MASK, strobe, prot)
        where = f"{kind} 0x{address:05x} {what} with pprot {prot:03b}"
        if write:
            where += f" and pstrb {strobe:04b}"
        assert error, f"{where}: served, expected PSLVERR"
        assert rdata == 0, f"{where}: prdata 0x{rdata:x} on PSLVERR"
        assert waits == REFUSED_WAIT_STATES, f"{where}: PSLVERR after {waits} wait states, expected 4"
        self.refused += 1

    async def read_words(self, words, groups):
        """Read words through permitted masters, carriers through the window of their group."""
        values = {}
        for word in words:
            values[word.key] = await self.read(word.address(groups))
        return values


def compare(expected, seen):
    """Labels whose value differs, as readable lines."""
    lines = []
    for key, data in expected.items():
        if seen.get(key) != data:
            lines.append(f"{key}: expected 0x{data:08x}, read 0x{seen.get(key, 0):08x}")
    return lines


class OutputWatch:
    """Samples dac_valid, irq and s_axis_tready at each falling edge and keeps the first change."""

    def __init__(self, dut):
        self.dut = dut
        self.reference = None
        self.change = None
        self.clocks = 0

    def sample(self):
        dut = self.dut
        return tuple(int(signal.value) if signal.value.is_resolvable else -1
                     for signal in (dut.dac_valid, dut.irq, dut.s_axis_tready))

    async def run(self):
        self.reference = self.sample()
        while True:
            await FallingEdge(self.dut.clk)
            self.clocks += 1
            current = self.sample()
            if current != self.reference and self.change is None:
                self.change = (self.clocks, self.reference, current)

    def check(self, where):
        assert self.change is None, (f"outputs changed {where} after {self.change[0]} clocks: "
                                     f"(dac_valid, irq, tready) {self.change[1]} -> {self.change[2]}")
