"""Bit layout of the sdf_pkg structs at the register file ports, written from the package."""

NUM_CARRIERS = 4
NUM_GROUPS = 2
NUM_CFR_STAGES = 2
DPD_TERMS = 12


class Layout:
    """Packed struct: fields listed from the most significant, as in the package."""

    def __init__(self, fields):
        self.offsets = {}
        self.widths = {}
        position = sum(width for _, width in fields)
        self.width = position
        for name, width in fields:
            position -= width
            self.offsets[name] = position
            self.widths[name] = width

    def get(self, value, name):
        return (value >> self.offsets[name]) & ((1 << self.widths[name]) - 1)

    def put(self, value, name, field):
        mask = ((1 << self.widths[name]) - 1) << self.offsets[name]
        return (value & ~mask) | ((field << self.offsets[name]) & mask)


def _array(name, count, width):
    """Packed array [count-1:0]: element count-1 is the most significant."""
    return [(f"{name}[{index}]", width) for index in reversed(range(count))]


def _array2(name, outer, inner, width):
    return [(f"{name}[{first}][{second}]", width)
            for first in reversed(range(outer)) for second in reversed(range(inner))]


CARRIER_CFG = Layout([("enable", 1), ("group", 1), ("gain", 16), ("freq", 32),
                      ("evm_budget", 16), ("cfr_weight", 16), ("pulse_energy", 16),
                      ("meter_window", 4)])
CFR_STAGE_CFG = Layout([("threshold", 16), ("pulse_len", 5), ("budget_share", 16),
                        ("leak_shift", 5)] + _array("guaranteed", NUM_GROUPS, 4))
DPD_TERM_CFG = Layout([("mem_lag", 2), ("env_lag", 2)])
PROTECT_CFG = Layout([("window_log2", 5), ("mean_limit", 32), ("peak_limit", 32),
                      ("ramp_len", 16)])
GROUP_LIMIT_CFG = Layout([("window_log2", 5)] + _array("limit", NUM_GROUPS, 32))

BRANCH_CFG = Layout([("soft_reset", 1)]
                    + _array("carrier", NUM_CARRIERS, CARRIER_CFG.width)
                    + _array("cfr", NUM_CFR_STAGES, CFR_STAGE_CFG.width)
                    + _array("dpd_term", DPD_TERMS, DPD_TERM_CFG.width)
                    + [("protect", PROTECT_CFG.width), ("group_limit", GROUP_LIMIT_CFG.width)]
                    + _array("nco_phase", NUM_CARRIERS, 32)
                    + _array2("cfr_spill", NUM_CARRIERS, NUM_CARRIERS, 32)
                    + [("cfr_spill_stale", NUM_CARRIERS)])

BRANCH_CMD = Layout([("swap", 1), ("rollback", 1), ("trip_clear", 1),
                     ("group_trip_clear", NUM_GROUPS)] + _array("nco_sync", NUM_CARRIERS, 1))

BRANCH_EVT = Layout(_array("underflow", NUM_CARRIERS, 1) + [("sum_saturation", 1)]
                    + _array("group_trip", NUM_GROUPS, 1)
                    + _array2("peak_drop", NUM_CFR_STAGES, NUM_GROUPS, 1)
                    + _array2("budget_refusal", NUM_CFR_STAGES, NUM_CARRIERS, 1)
                    + [("dpd_saturation", 1), ("swap_done", 1), ("trip", 1)])

BRANCH_STAT = Layout(_array("carrier_power", NUM_CARRIERS, 32)
                     + _array("group_power", NUM_GROUPS, 32)
                     + _array("group_tripped", NUM_GROUPS, 1)
                     + [("mean_power", 32), ("peak_power", 32), ("tripped", 1),
                        ("swap_busy", 1), ("active_bank", 1), ("bypass", 1),
                        ("rollback_valid", 1), ("rollback_bypass", 1),
                        ("gain_unity", 1)])

MEM_REQ = Layout([("valid", 1), ("write", 1), ("addr", 16), ("wdata", 32)])
MEM_RSP = Layout([("ready", 1), ("error", 1), ("rdata", 32)])


def element(vector, index, layout):
    """Element `index` of a packed array of structs."""
    return (vector >> (index * layout.width)) & ((1 << layout.width) - 1)


def with_element(vector, index, layout, value):
    mask = ((1 << layout.width) - 1) << (index * layout.width)
    return (vector & ~mask) | (value << (index * layout.width))


NESTED = {"carrier": CARRIER_CFG, "cfr": CFR_STAGE_CFG, "dpd_term": DPD_TERM_CFG,
          "protect": PROTECT_CFG, "group_limit": GROUP_LIMIT_CFG}


def cfg_field(cfg, path):
    """Field of a branch_cfg_t value by path, such as "carrier[2].gain"."""
    outer, _, inner = path.partition(".")
    value = BRANCH_CFG.get(cfg, outer)
    if inner:
        value = NESTED[outer.split("[")[0]].get(value, inner)
    return value


# Adaptation engine structs
MAX_BRANCHES = 4
MAX_BASIS_LIMIT = 40

BASIS_TERM = Layout([("term", 4), ("power", 3)])
CFP32 = Layout([("im", 32), ("re", 32)])
HELD_LAG = Layout([("valid", 1), ("eighths", 12)])
ENG_CFG = Layout(_array("held_probe", MAX_BRANCHES, 1) + _array("held_lag", MAX_BRANCHES, HELD_LAG.width)
                 + _array("basis", MAX_BASIS_LIMIT, BASIS_TERM.width)
                 + [("basis_count", 6), ("lag_first", 8), ("lag_blocks", 4), ("quality", 16),
                    ("diag_floor_log2", 6), ("lambda", 32), ("mu", 32), ("pivot_fraction", 32),
                    ("step_limit", 32), ("error_ratio", 32), ("gain_target", CFP32.width)])
SCHED_CFG = Layout(_array("enable", MAX_BRANCHES, 1) + _array("weight", MAX_BRANCHES, 4)
                   + [("bound", 4), ("slot_len", 20), ("settle", 16)])
CAP_CFG = Layout([("capture_words", 13), ("clip_level", 16), ("clip_limit", 16), ("ref_floor", 32),
                  ("obs_floor", 32), ("hold", 1)])

ALIGN_RESULT = Layout([("ambiguous", 1), ("held", 1), ("envelope_lag", 9), ("delay_eighths", 12), ("inv_gain_i", 18), ("inv_gain_q", 18),
                       ("inv_gain_shift", 6), ("inv_gain_re", 32), ("inv_gain_im", 32)])
COEF_STATE = Layout([("coef_valid", 1), ("previous_valid", 1), ("compare_pending", 1),
                     ("current_half", 1), ("error_ref", 32)])
ENG_BRANCH_STAT = Layout([("outcome", 4), ("outcome_count", 16), ("clamped", 10), ("align", ALIGN_RESULT.width),
                          ("x_energy", 50), ("e_energy", 50), ("normalized_error", 32),
                          ("build_busy", 1), ("coef", COEF_STATE.width)])
ENG_BRANCH_EVT = Layout([("outcome", 1), ("swap", 1), ("rollback", 1)])
SLOT_OK = Layout([("ok", 1)])
SLOT_COPY = Layout([("copy", 1)])
SLOT_END = Layout([("probe", 1), ("solver_diverging", 1)])
ENG_SLOT_STAT = Layout([("busy", 1), ("branch", 2), ("slot_count", 16)])
CAP_STAT = Layout(_array("state", 2, 3) + _array("branch", 2, 2))

ENG_START = Layout([("start", 1), ("op", 2), ("cancel", 1), ("branch", 2), ("buffer", 1),
                    ("capture_words", 13)])
SCHED_REQ = Layout([("decide", 1)] + _array("request", MAX_BRANCHES, 1))
CAP_CTRL = Layout([("consume", 1), ("retire", 1), ("buffer", 1)])
ENG_CMD = Layout([("sched", SCHED_REQ.width), ("capture", ENG_START.width), ("cap_ctrl", CAP_CTRL.width),
                  ("align", ENG_START.width), ("accum", ENG_START.width), ("solver", ENG_START.width),
                  ("build", ENG_START.width)])
