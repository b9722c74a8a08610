"""DPD actuator, coefficient bank and power protection"""

import numpy as np

from .config import DPD_TERMS, LUT_ENTRIES
from .fixed import to_signed

ACTUATOR_LATENCY = 22
PROTECT_LATENCY = 9
TRIP_DELAY = 5
SWAP_CLOCKS = 65
SWAP_TO_ACTUATOR = 54
UNITY = 1 << 16
LUT_BITS = 18
WINDOW_BIT = 11

# Edges from a pair's input edge to the edge whose bank state and lags it uses
BANK_READ_DELAY = 11


def isqrt(values):
    """Exact floor square root of non-negative integers below 2**62."""
    values = np.asarray(values, dtype=np.int64)
    root = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    root = np.where(root * root > values, root - 1, root)
    root = np.where((root + 1) * (root + 1) <= values, root + 1, root)
    return root


def identity_lut():
    lut = np.zeros((DPD_TERMS, LUT_ENTRIES), dtype=np.complex128)
    lut[0, :] = UNITY
    return lut


def lut_gain(lut_i, lut_q, amplitude):
    """Interpolated gains of every term; amplitude holds one column per term."""
    clamped = np.minimum(amplitude, 32767)
    index = clamped >> 9
    fraction = clamped & 511
    upper = np.minimum(index + 1, LUT_ENTRIES - 1)
    terms = np.arange(DPD_TERMS)
    gain_i = (lut_i[terms, index] * 512 + 256 + (lut_i[terms, upper] - lut_i[terms, index]) * fraction) >> 9
    gain_q = (lut_q[terms, index] * 512 + 256 + (lut_q[terms, upper] - lut_q[terms, index]) * fraction) >> 9
    return gain_i, gain_q


def lut_parts(lut):
    """Integer I and Q parts of a complex LUT set."""
    lut = np.asarray(lut)
    if np.isnan(lut).any():
        raise ValueError("the actuator reads a LUT with unwritten entries")
    return lut.real.astype(np.int64), lut.imag.astype(np.int64)


def actuate_history(history_i, history_q, lut_i, lut_q, lags):
    """u and clamp flags of samples whose row k holds x(n - k) for k = 0 to 3."""
    memory = [m for m, _ in lags]
    envelope = [e for _, e in lags]
    amplitude = isqrt(history_i * history_i + history_q * history_q)
    gain_i, gain_q = lut_gain(lut_i, lut_q, amplitude[:, envelope])
    sample_i = history_i[:, memory]
    sample_q = history_q[:, memory]
    total_i = (sample_i * gain_i - sample_q * gain_q).sum(axis=1)
    total_q = (sample_i * gain_q + sample_q * gain_i).sum(axis=1)
    rounded_i = (total_i + 32768) >> 16
    rounded_q = (total_q + 32768) >> 16
    clamped = (rounded_i < -32768) | (rounded_i > 32767) | (rounded_q < -32768) | (rounded_q > 32767)
    return np.clip(rounded_i, -32768, 32767), np.clip(rounded_q, -32768, 32767), clamped


def actuate(x, lut, lags):
    """u for samples x (complex integers, history of zeros); returns u and per-sample clamp flags."""
    x = np.asarray(x).reshape(-1)
    count = len(x)
    if lut is None:
        return x.copy(), np.zeros(count, dtype=bool)
    x_i = np.concatenate([np.zeros(3, dtype=np.int64), x.real.astype(np.int64)])
    x_q = np.concatenate([np.zeros(3, dtype=np.int64), x.imag.astype(np.int64)])
    history_i = np.stack([x_i[3 - k:3 - k + count] for k in range(4)], axis=1)
    history_q = np.stack([x_q[3 - k:3 - k + count] for k in range(4)], axis=1)
    u_i, u_q, clamped = actuate_history(history_i, history_q, *lut_parts(lut), lags)
    return u_i + 1j * u_q, clamped


def lut_array(table):
    """(terms, entries) complex array of a bank table of (I, Q) entries; unwritten parts are NaN."""
    lut = np.full((DPD_TERMS, LUT_ENTRIES), np.nan + 0j)
    if table is None:
        return lut
    for term, row in enumerate(table):
        if row is None:
            continue
        for entry, value in enumerate(row):
            if value is None:
                continue
            part_i = np.nan if value[0] is None else value[0]
            part_q = np.nan if value[1] is None else value[1]
            lut[term, entry] = complex(part_i, part_q)
    return lut


_parts_cache = []


def table_parts(table):
    """lut_parts() of a bank table that is never changed in place, kept for the last few tables."""
    for known, parts in _parts_cache:
        if known is table:
            return parts
    parts = lut_parts(lut_array(table))
    _parts_cache.insert(0, (table, parts))
    del _parts_cache[4:]
    return parts


def actuator_sample(history, table, lags):
    """u(n) and its clamp flag, with history[k] = x(n - k) as (I, Q) for k = 0 to 3."""
    history_i = np.array([[i for i, _ in history[:4]]], dtype=np.int64)
    history_q = np.array([[q for _, q in history[:4]]], dtype=np.int64)
    u_i, u_q, clamped = actuate_history(history_i, history_q, *table_parts(table), lags)
    return (int(u_i[0]), int(u_q[0])), bool(clamped[0])


def decode_lags(term_cfg):
    return [((term_cfg >> (4 * j + 2)) & 3, (term_cfg >> (4 * j)) & 3) for j in range(DPD_TERMS)]


class ActuatorModel:
    """Clock-level actuator: u after edge E belongs to the pair taken at edge E - 21."""

    def __init__(self):
        self.pairs = {}
        self.dead = {}
        self.read_state = {}
        self.lags = {}
        self.results = {}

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
        bypass, _ = self.read_state[pair_edge + BANK_READ_DELAY]
        if bypass:
            return self.pairs[pair_edge], False
        if pair_edge not in self.results:
            self.compute(pair_edge, edge - BANK_READ_DELAY)
        return self.results[pair_edge]

    def compute(self, first, last):
        """Results of the pairs taken at edges first to last whose bank state is known.

        The pairs are run through the actuator in one call per run of equal bank
        state and lags, because a call per pair is slow.
        """
        runs = []
        for pair_edge in range(first, last + 1):
            if pair_edge not in self.pairs or pair_edge + BANK_READ_DELAY not in self.read_state:
                continue
            bypass, table = self.read_state[pair_edge + BANK_READ_DELAY]
            if bypass:
                continue
            lags = self.lags[pair_edge + BANK_READ_DELAY]
            if runs and runs[-1][0] is table and runs[-1][1] == lags:
                runs[-1][2].append(pair_edge)
            else:
                runs.append((table, lags, [pair_edge]))

        # Each pair's own history, zero where a clear came between
        for table, lags, edges in runs:
            rows = [[self.sample(pair_edge, slot, back) for back in range(4)]
                    for pair_edge in edges for slot in range(2)]
            history_i = np.array([[i for i, _ in row] for row in rows], dtype=np.int64)
            history_q = np.array([[q for _, q in row] for row in rows], dtype=np.int64)
            u_i, u_q, clamped = actuate_history(history_i, history_q, *table_parts(table), lags)
            for index, pair_edge in enumerate(edges):
                slots = range(2 * index, 2 * index + 2)
                self.results[pair_edge] = (tuple((int(u_i[k]), int(u_q[k])) for k in slots),
                                           bool(clamped[slots].any()))


def coef_address(term, entry, part, active=False):
    """Address of one LUT part in the coefficient window."""
    return (int(active) << WINDOW_BIT) | (term << 7) | (entry << 1) | part


class BankModel:
    """Clock-level coefficient bank with its host and engine ports."""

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
            "ok": (addr >> 12) == 0 and term < DPD_TERMS,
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
        # Copy on write, because tables are shared with the actuator history
        table = list(self.tables[bank]) if self.tables[bank] is not None else [None] * DPD_TERMS
        row = list(table[term]) if table[term] is not None else [None] * LUT_ENTRIES
        old = row[entry] if row[entry] is not None else (None, None)
        new = list(old)
        new[part] = value
        row[entry] = tuple(new)
        table[term] = row
        self.tables[bank] = table

    def load(self, bank, lut):
        """Fill a whole bank from a (terms, entries) complex array."""
        self.tables[bank] = [[(int(value.real), int(value.imag)) for value in row] for row in np.asarray(lut)]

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

        # Swap and rollback sequences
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
        elif self.count == SWAP_CLOCKS - 1:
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


IDLE_PORT = (0, 0, 0, 0)


class CoefBank:
    """Bank select, bypass and rollback copy of one branch, one command at a time.

    Each swap or rollback runs the clock-level sequence of BankModel to its end.
    """

    def __init__(self):
        self.model = BankModel()

    @property
    def active(self):
        return self.model.sel

    @property
    def shadow(self):
        return 1 - self.model.sel

    @property
    def bypass(self):
        return self.model.bypass

    @property
    def rollback_valid(self):
        return self.model.rollback_valid

    @property
    def rollback_bypass(self):
        return self.model.rollback_bypass

    def write(self, term, entry, value):
        self.model.write(self.shadow, term, entry, 0, int(value.real))
        self.model.write(self.shadow, term, entry, 1, int(value.imag))

    def load(self, lut):
        self.model.load(self.shadow, lut)

    def _command(self, swap, rollback):
        self.model.step(1, swap, rollback, 0, IDLE_PORT, IDLE_PORT)
        while self.model.sequence is not None:
            self.model.step(1, 0, 0, 0, IDLE_PORT, IDLE_PORT)

    def swap(self):
        self._command(1, 0)

    def rollback(self):
        self._command(0, 1)

    def lut(self):
        """The actuator's LUT set, None in bypass."""
        return None if self.bypass else lut_array(self.model.tables[self.active])

    def status(self):
        return {"ACTIVE_BANK": self.active, "BYPASS": int(self.bypass),
                "ROLLBACK_VALID": int(self.rollback_valid), "ROLLBACK_BYPASS": int(self.rollback_bypass)}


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
    """Clock-level monitor and protection.

    The pair taken at edge e is measured at edge e + 4, decided at e + 5 and
    leaves after e + 8.
    """

    def __init__(self):
        self.pairs = {}
        self.dead = {}
        self.gains = {}
        self.outputs_log = {}
        self.trip_pairs = []
        self.windows = []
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
                self.windows.append((decided, self.mean_power, self.peak_power))

            # A trip takes the ramp length, and a refused clear ends the ramp
            self.trip = (over and not self.tripped) or refuse
            if over and not self.tripped:
                self.tripped = True
                self.ramp_sample = 0
                self.ramp_len = c["ramp_len"]
                self.trip_pairs.append(decided)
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
                    self.window_log2 = min(max(c["window_log2"], 1), 24)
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
            return (UNITY, UNITY)
        ramp_len = self.ramp_len
        step = UNITY // ramp_len if ramp_len else 0
        gains = []
        for slot in range(2):
            k = self.ramp_sample + slot
            gains.append(0 if k + 1 >= ramp_len else UNITY - (k + 1) * step)
        return tuple(gains)

    def dac_pair(self, pair_edge):
        gains = self.gains[pair_edge]
        return tuple(tuple((value * gains[slot] + (1 << 15)) >> 16 for value in self.pairs[pair_edge][slot])
                     for slot in range(2))

    def outputs(self, edge):
        pair_edge = edge - (PROTECT_LATENCY - 1)
        if pair_edge not in self.pairs or any(self.dead.get(e, True) for e in range(pair_edge, edge + 1)):
            dac = ((0, 0), (0, 0))
        else:
            dac = self.dac_pair(pair_edge)
        return {
            "dac": dac,
            "trip": int(self.trip),
            "tripped": int(self.tripped),
            "mean_power": self.mean_power,
            "peak_power": self.peak_power,
        }


class ProtectResult:
    def __init__(self, dac, trip_pair, mean_power, peak_power):
        self.dac = dac
        self.trip_pair = trip_pair
        self.mean_power = mean_power
        self.peak_power = peak_power


def protect(u, window_log2=10, mean_limit=0, peak_limit=0, ramp_len=64, window_start=0):
    """DAC samples for actuator output u, no trip_clear, from ProtectModel run pair by pair.

    window_start is the pair of u that starts a window; a negative value means the
    first window began that many pairs before u, on zero samples.
    """
    u = np.asarray(u).reshape(-1)
    width = min(max(window_log2, 1), 24)
    pairs_per_window = 1 << (width - 1)
    if window_start > 0:
        raise ValueError("windows must start at or before the first pair")
    lead = (-window_start) % pairs_per_window if window_start < 0 else 0
    padded = np.concatenate([np.zeros(2 * lead), u]).reshape(-1, 2)
    parts_i = padded.real.astype(np.int64).tolist()
    parts_q = padded.imag.astype(np.int64).tolist()
    count = len(padded)

    # Run until the last pair has been decided
    model = ProtectModel()
    config = encode_protect(window_log2, mean_limit, peak_limit, ramp_len)
    for edge in range(count + TRIP_DELAY + 1):
        if edge < count:
            pair = ((parts_i[edge][0], parts_q[edge][0]), (parts_i[edge][1], parts_q[edge][1]))
        else:
            pair = ((0, 0), (0, 0))
        model.step(edge, pair, False, False, config)

    dac = np.array([complex(*sample) for pair_edge in range(lead, count) for sample in model.dac_pair(pair_edge)])
    trip_pair = model.trip_pairs[0] - lead if model.trip_pairs else None
    windows = [(mean, peak) for end, mean, peak in model.windows if end < count]
    mean_power = np.array([mean for mean, _ in windows], dtype=np.int64)
    peak_power = np.array([peak for _, peak in windows], dtype=np.int64)
    return ProtectResult(dac, trip_pair, mean_power, peak_power)
