"""Reference model of the DPD actuator, coefficient bank and power monitor.

Written from the DPD user guide only. Each model steps once per rising clock edge
with the inputs sampled at that edge and returns the outputs seen after it.
"""

import math

TERMS = 12
ENTRIES = 64
LUT_BITS = 18
FRAC_BITS = 9
AMP_CLAMP = 32767
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768

ACTUATOR_LATENCY = 21
SWAP_FLIP = 65
PROTECT_LATENCY = 9
TRIP_DELAY = 5

WINDOW_BIT = 11
GAIN_ONE = 1 << 16


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value):
    if value > SAMPLE_MAX:
        return SAMPLE_MAX, True
    if value < SAMPLE_MIN:
        return SAMPLE_MIN, True
    return value, False


def coef_address(term, entry, part, active=False):
    return (int(active) << WINDOW_BIT) | (term << 7) | (entry << 1) | part


# Actuator


def interpolate(low, high, fraction):
    return (low * 512 + 256 + (high - low) * fraction) >> FRAC_BITS


def lut_gain(lut, amplitude):
    amplitude = min(amplitude, AMP_CLAMP)
    index = amplitude >> FRAC_BITS
    fraction = amplitude & ((1 << FRAC_BITS) - 1)
    low = lut[index]
    high = lut[min(index + 1, ENTRIES - 1)]
    return interpolate(low[0], high[0], fraction), interpolate(low[1], high[1], fraction)


def actuator_sample(history, table, lags):
    """history[k] is x(n - k) as (i, q); lags[j] is (mem_lag, env_lag)."""
    sum_i = 0
    sum_q = 0
    for term in range(TERMS):
        mem_lag, env_lag = lags[term]
        x_i, x_q = history[mem_lag]
        e_i, e_q = history[env_lag]
        g_i, g_q = lut_gain(table[term], math.isqrt(e_i * e_i + e_q * e_q))
        sum_i += x_i * g_i - x_q * g_q
        sum_q += x_i * g_q + x_q * g_i
    u_i, clip_i = saturate((sum_i + (1 << 15)) >> 16)
    u_q, clip_q = saturate((sum_q + (1 << 15)) >> 16)
    return (u_i, u_q), clip_i or clip_q


def decode_lags(term_cfg):
    return [((term_cfg >> (4 * j + 2)) & 3, (term_cfg >> (4 * j)) & 3) for j in range(TERMS)]


class ActuatorModel:
    """u after edge E belongs to the pair taken at edge E - 20."""

    def __init__(self):
        self.pairs = {}
        self.dead = {}
        self.read_state = {}
        self.lags = {}

    def record(self, edge, pair, dead, read_state, term_cfg):
        self.pairs[edge] = pair
        self.dead[edge] = dead
        self.read_state[edge] = read_state
        self.lags[edge] = decode_lags(term_cfg)

    def sample(self, pair_edge, slot, back):
        """x(n - back) for sample slot of the pair taken at pair_edge, zero if taken in clear."""
        edge, which = divmod(2 * pair_edge + slot - back, 2)
        if edge not in self.pairs or any(self.dead.get(e, True) for e in range(edge, pair_edge)):
            return (0, 0)
        return self.pairs[edge][which]

    def output(self, edge):
        """Expected (u pair, saturation) after this edge."""
        pair_edge = edge - (ACTUATOR_LATENCY - 1)
        span = range(pair_edge, edge + 1)
        if pair_edge not in self.pairs or any(self.dead.get(e, True) for e in span):
            return ((0, 0), (0, 0)), False
        bypass, table = self.read_state[pair_edge + 11]
        if bypass:
            return self.pairs[pair_edge], False
        lags = self.lags[pair_edge + 11]
        result = []
        clipped = False
        for slot in range(2):
            history = [self.sample(pair_edge, slot, back) for back in range(4)]
            value, clip = actuator_sample(history, table, lags)
            result.append(value)
            clipped = clipped or clip
        return tuple(result), clipped


# Coefficient bank


class BankModel:

    def __init__(self):
        self.tables = [None, None]
        self.copy = None
        self.reset()

    def reset(self):
        self.sel = 0
        self.bypass = True
        self.rollback_valid = False
        self.rollback_bypass = False
        self.swap_done = False
        self.sequence = None
        self.count = 0
        self.snapshot = None
        self.host_state = "idle"
        self.host_latch = None
        self.host_value = None
        self.host_error = False
        self.host_rdata = 0
        self.engine_state = "idle"
        self.engine_error = False

    @staticmethod
    def decode(addr):
        term = (addr >> 7) & 0xF
        return {
            "ok": (addr >> 12) == 0 and term < TERMS,
            "active": bool((addr >> WINDOW_BIT) & 1),
            "term": term,
            "entry": (addr >> 1) & 0x3F,
            "part": addr & 1,
        }

    def read(self, bank, term, entry, part):
        table = self.tables[bank]
        if table is None or table[term] is None or table[term][entry] is None:
            return None
        return table[term][entry][part]

    def write(self, bank, term, entry, part, value):
        table = list(self.tables[bank]) if self.tables[bank] is not None else [None] * TERMS
        row = list(table[term]) if table[term] is not None else [None] * ENTRIES
        old = row[entry] if row[entry] is not None else (None, None)
        new = list(old)
        new[part] = value
        row[entry] = tuple(new)
        table[term] = row
        self.tables[bank] = table

    def step(self, rst_n, swap, rollback, engine_own, host, engine):
        """host and engine are (valid, write, addr, wdata)."""
        if not rst_n:
            # A rollback cut short leaves the shadow partly restored
            if self.sequence == "rollback_copy" and self.tables[1 - self.sel] != self.copy:
                self.tables[1 - self.sel] = None
            self.reset()
            return
        busy = self.sequence is not None
        open_access = not busy and not swap and not rollback
        sel = self.sel

        # Host port
        host_valid, host_write, host_addr, host_wdata = host
        state = self.host_state
        if state == "idle":
            if host_valid:
                addr = self.decode(host_addr)
                error = not addr["ok"] or (host_write and (addr["active"] or engine_own))
                if error:
                    self.host_state, self.host_error, self.host_rdata = "respond", True, 0
                elif open_access and host_write:
                    self.write(1 - sel, addr["term"], addr["entry"], addr["part"],
                               to_signed(host_wdata, LUT_BITS))
                    self.host_state, self.host_error, self.host_rdata = "respond", False, 0
                elif open_access:
                    bank = sel if addr["active"] else 1 - sel
                    self.host_latch = (bank, addr["term"], addr["entry"], addr["part"])
                    self.host_state = "read"
        elif state == "read":
            self.host_value = self.read(*self.host_latch)
            self.host_state = "select"
        elif state == "select":
            value = self.host_value
            self.host_state, self.host_error = "respond", False
            self.host_rdata = None if value is None else value & 0xFFFFFFFF
        else:
            self.host_state = "idle"

        # Engine port
        engine_valid, engine_write, engine_addr, engine_wdata = engine
        if self.engine_state == "respond":
            self.engine_state = "idle"
        elif engine_valid:
            addr = self.decode(engine_addr)
            error = not addr["ok"] or addr["active"] or not engine_write or not engine_own
            if error:
                self.engine_state, self.engine_error = "respond", True
            elif open_access:
                self.write(1 - sel, addr["term"], addr["entry"], addr["part"],
                           to_signed(engine_wdata, LUT_BITS))
                self.engine_state, self.engine_error = "respond", False

        # Swap sequence
        self.swap_done = False
        if self.sequence is None:
            if rollback and self.rollback_valid:
                self.sequence = "rollback_bypass" if self.rollback_bypass else "rollback_copy"
                self.count = 0
            elif swap:
                self.count = 0
                if self.bypass:
                    self.sequence = "swap_bypass"
                else:
                    self.sequence = "swap_copy"
                    self.rollback_valid = False
                    self.snapshot = self.tables[sel]
        elif self.count == SWAP_FLIP - 1:
            kind = self.sequence
            if kind == "swap_copy":
                self.copy = self.snapshot
                self.rollback_valid, self.rollback_bypass, self.bypass = True, False, False
            elif kind == "swap_bypass":
                self.rollback_valid, self.rollback_bypass, self.bypass = True, True, False
            elif kind == "rollback_copy":
                self.tables[1 - sel] = self.copy
                self.bypass = False
            else:
                self.bypass = True
            self.sel = 1 - sel
            self.swap_done = True
            self.sequence = None
            self.count = 0
        else:
            self.count += 1

    def outputs(self):
        return {
            "busy": int(self.sequence is not None),
            "active_bank": self.sel,
            "bypass": int(self.bypass),
            "rollback_valid": int(self.rollback_valid),
            "rollback_bypass": int(self.rollback_bypass),
            "swap_done": int(self.swap_done),
            "host_ready": int(self.host_state == "respond"),
            "host_error": int(self.host_error) if self.host_state == "respond" else None,
            "host_rdata": self.host_rdata if self.host_state == "respond" else None,
            "engine_ready": int(self.engine_state == "respond"),
            "engine_error": int(self.engine_error) if self.engine_state == "respond" else None,
        }

    def read_state(self):
        return self.bypass, self.tables[self.sel]


# Power monitor and protection


def decode_protect(cfg):
    return {
        "ramp_len": cfg & 0xFFFF,
        "peak_limit": (cfg >> 16) & 0xFFFFFFFF,
        "mean_limit": (cfg >> 48) & 0xFFFFFFFF,
        "window_log2": (cfg >> 80) & 0x1F,
    }


def encode_protect(window_log2=1, mean_limit=0, peak_limit=0, ramp_len=0):
    return (window_log2 << 80) | (mean_limit << 48) | (peak_limit << 16) | ramp_len


class ProtectModel:
    """The pair taken at edge e is measured at edge e + 4, decided at e + 5 and leaves after e + 8."""

    def __init__(self):
        self.pairs = {}
        self.dead = {}
        self.gains = {}
        self.outputs_log = {}
        self.reset_state()

    def reset_state(self):
        self.count = 0
        self.window_log2 = 1
        self.mean_limit = 0
        self.window_sum = 0
        self.window_max = 0
        self.window_end_pair = None
        self.mean_power = 0
        self.peak_power = 0
        self.tripped = False
        self.trip = False
        self.ramp_sample = 0
        self.ramp_len = 0
        self.window_over = False
        self.last_dead = None

    def measured(self, pair_edge):
        return pair_edge in self.pairs and all(
            not self.dead.get(e, True) for e in range(pair_edge, pair_edge + 5))

    def step(self, edge, pair, dead, trip_clear, cfg):
        """pair is the u pair sampled at this edge; returns outputs after the edge."""
        self.pairs[edge] = pair
        self.dead[edge] = dead
        c = decode_protect(cfg)
        if dead:
            self.reset_state()
        else:
            # Decide the pair taken five edges ago on the sums that include it
            decided = edge - TRIP_DELAY
            over = False
            if self.measured(decided):
                powers = [i * i + q * q for i, q in self.pairs[decided]]
                if c["peak_limit"] and max(powers) > c["peak_limit"]:
                    over = True
                if self.mean_limit and self.window_sum > (self.mean_limit << self.window_log2):
                    over = True
            # The cause persists while the pair is over or the last finished window was
            refuse = trip_clear and self.tripped and (over or self.window_over)
            if self.measured(decided) and self.window_end_pair == decided:
                self.mean_power = self.window_sum >> self.window_log2
                self.peak_power = self.window_max
                self.window_over = bool(self.mean_limit) and self.window_sum > (self.mean_limit << self.window_log2)
            # A trip takes the ramp length, and a refused clear ends the ramp
            self.trip = (over and not self.tripped) or refuse
            if over and not self.tripped:
                self.tripped = True
                self.ramp_sample = 0
                self.ramp_len = c["ramp_len"]
            elif refuse:
                self.ramp_sample = 0
                self.ramp_len = 0
            elif trip_clear:
                self.tripped = False
            elif self.tripped and not self.ramp_sample + 1 >= self.ramp_len:
                self.ramp_sample += 2

            # Accumulate the pair taken four edges ago
            added = edge - 4
            if self.measured(added):
                powers = [i * i + q * q for i, q in self.pairs[added]]
                if self.count == 0:
                    log2 = min(max(c["window_log2"], 1), 24)
                    self.window_log2 = log2
                    self.mean_limit = c["mean_limit"]
                    self.window_sum = sum(powers)
                    self.window_max = max(powers)
                else:
                    self.window_sum += sum(powers)
                    self.window_max = max(self.window_max, max(powers))
                self.count += 1
                if self.count == 1 << (self.window_log2 - 1):
                    self.count = 0
                    self.window_end_pair = added
        self.gains[edge - TRIP_DELAY] = self.gain_pair()
        self.outputs_log[edge] = self.outputs(edge)
        return self.outputs_log[edge]

    def gain_pair(self):
        if not self.tripped:
            return (GAIN_ONE, GAIN_ONE)
        ramp_len = self.ramp_len
        step = GAIN_ONE // ramp_len if ramp_len else 0
        gains = []
        for slot in range(2):
            k = self.ramp_sample + slot
            gains.append(0 if k + 1 >= ramp_len else GAIN_ONE - (k + 1) * step)
        return tuple(gains)

    def outputs(self, edge):
        pair_edge = edge - (PROTECT_LATENCY - 1)
        if pair_edge not in self.pairs or any(self.dead.get(e, True) for e in range(pair_edge, edge + 1)):
            dac = ((0, 0), (0, 0))
        else:
            gains = self.gains[pair_edge]
            dac = tuple(
                tuple((value * gains[slot] + (1 << 15)) >> 16 for value in self.pairs[pair_edge][slot])
                for slot in range(2))
        return {
            "dac": dac,
            "trip": int(self.trip),
            "tripped": int(self.tripped),
            "mean_power": self.mean_power,
            "peak_power": self.peak_power,
        }
