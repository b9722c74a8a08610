"""Reference model of the carrier combiner, written from the combiner specification."""

import numpy as np

FULL_TURN = 1 << 16


def sincos_table():
    """Coarse sine and cosine tables of the first quadrant."""
    index = np.arange(256)
    angle = 2 * np.pi * (64 * index + 32) / FULL_TURN
    sin_table = np.floor(131068 * np.sin(angle) + 0.5).astype(np.int64)
    cos_table = np.floor(131068 * np.cos(angle) + 0.5).astype(np.int64)
    return sin_table, cos_table


SIN_TABLE, COS_TABLE = sincos_table()


def sincos(phase):
    """Cosine and sine of 16-bit phase words (arrays of int), as int64 arrays."""
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFF
    quadrant = phase >> 14
    index = (phase >> 6) & 0xFF
    offset = (phase & 0x3F) - 32
    slope = 201 * offset
    sin_coarse = SIN_TABLE[index]
    cos_coarse = COS_TABLE[index]
    sin_fine = sin_coarse + ((slope * cos_coarse + (1 << 20)) >> 21)
    cos_fine = cos_coarse - ((slope * sin_coarse + (1 << 20)) >> 21)
    sin_round = np.minimum((sin_fine + 2) >> 2, 32767)
    cos_round = np.minimum((cos_fine + 2) >> 2, 32767)
    cos_out = np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                        [cos_round, -sin_round, -cos_round], sin_round)
    sin_out = np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                        [sin_round, cos_round, -sin_round], -cos_round)
    return cos_out, sin_out


# Interpolation filters, integers over 2**17
HB_COEF = [87, -243, 556, -1099, 1979, -3340, 5413, -8652, 14197, -26252, 82911]
P3_COEF = [134, 932, 2258, 1805, -3697, -12613, -13766, 7359, 52457, 100892, 121956,
           100892, 52457, 7359, -13766, -12613, -3697, 1805, 2258, 932, 134]

CARRIERS = 4
GROUPS = 2
LATENCY = 19
FLUSH_CLOCKS = 22
NCO_FREQ_DELAY = 11
GATE_LEAD = 3
CARRIER_POWER_DELAY = 7
GROUP_POWER_DELAY = 4
MASK32 = (1 << 32) - 1


def sat16(value):
    return max(-32768, min(32767, value))


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def apply_gain(sample, gain):
    return sat16((sample * gain + (1 << 13)) >> 14)


class CarrierFilter:
    """Half-band 2x and polyphase 3x interpolation of one carrier, one component."""

    def __init__(self):
        self.a = []
        self.zero_below = 0
        self.memo = {}

    def push(self, value):
        self.a.append(value)

    def reset(self):
        self.zero_below = len(self.a)
        self.memo = {}

    def sample(self, m):
        return self.a[m] if m >= self.zero_below and m >= 0 else 0

    def u(self, p):
        if p not in self.memo:
            self.memo[p] = self.u_direct(p)
            self.memo.pop(p - 64, None)
        return self.memo[p]

    def u_direct(self, p):
        m, odd = divmod(p, 2)
        if odd:
            return self.sample(m - 10)
        total = sum(HB_COEF[i] * (self.sample(m - i) + self.sample(m - 21 + i)) for i in range(11))
        return (total + (1 << 16)) >> 17

    def y(self, n):
        p, phase = divmod(n, 3)
        total = sum(P3_COEF[3 * i + phase] * self.u(p - i) for i in range(7))
        return (total + (1 << 16)) >> 17


class CombinerModel:
    """Clock-by-clock model of the combiner ports."""

    def __init__(self):
        self.clock = 0
        self.flush_count = FLUSH_CLOCKS
        self.flush_hist = {}
        self.freq_hist = {}
        self.tripped_hist = {}
        self.period = -1
        self.period_clock = {}
        self.meta = [dict() for _ in range(CARRIERS)]
        self.filters = [(CarrierFilter(), CarrierFilter()) for _ in range(CARRIERS)]
        self.phase0 = [0] * CARRIERS
        self.underflow = [0] * CARRIERS
        self.out = None
        self.out_live = False
        self.out_hist = {}
        self.sum_saturation = 0
        # carrier meters
        self.cm = [dict(acc=0, count=0, shift=0, pending=[]) for _ in range(CARRIERS)]
        self.carrier_power = [0] * CARRIERS
        # group meter
        self.gm = dict(acc=[0, 0], count=0, shift=1, total=[0, 0], total_shift=1,
                       publish=False, compare=False)
        self.group_power = [0, 0]
        self.group_trip = [0, 0]
        self.group_tripped = [0, 0]
        self.zero_out()

    def zero_out(self):
        self.out = dict(x=[(0, 0), (0, 0)], x0=[(0, 0), (0, 0)],
                        phase=[[0, 0] for _ in range(CARRIERS)], energy=[0] * CARRIERS,
                        enable=[0] * CARRIERS, group=[0] * CARRIERS)

    def flush(self):
        return self.clear or self.flush_count != 0

    def tready(self, cadence, cfg, clear):
        flush = clear or self.flush_count != 0
        return [int(cadence == 0 and cfg["enable"][c] and not flush) for c in range(CARRIERS)]

    @staticmethod
    def window(value):
        return max(1, min(20, value))

    def step(self, inputs):
        """Apply the port values of this clock; the outputs afterwards are those of the next clock."""
        t = self.clock
        cfg = inputs["cfg"]
        self.clear = inputs["clear"]
        flush = self.flush()
        self.flush_hist[t] = flush
        self.freq_hist[t] = list(cfg["freq"])
        self.tripped_hist[t] = list(self.group_tripped)
        cadence = inputs["cadence"]
        ready = [int(cadence == 0 and cfg["enable"][c] and not flush) for c in range(CARRIERS)]

        # Acceptance
        underflow = [0] * CARRIERS
        if cadence == 0:
            self.period += 1
            self.period_clock[t] = self.period
            for c in range(CARRIERS):
                take = ready[c] and inputs["tvalid"][c]
                data = inputs["tdata"][c] if take else 0
                i_part = to_signed(data, 16)
                q_part = to_signed(data >> 16, 16)
                gain = cfg["gain"][c]
                self.filters[c][0].push(apply_gain(i_part, gain))
                self.filters[c][1].push(apply_gain(q_part, gain))
                self.meta[c][self.period] = dict(enable=ready[c], group=cfg["group"][c],
                                                 live=not flush,
                                                 power=apply_gain(i_part, gain) ** 2
                                                 + apply_gain(q_part, gain) ** 2)
                underflow[c] = int(ready[c] and not inputs["tvalid"][c])
                self.carrier_meter(c, t, flush, cfg)
        if flush:
            for pair in self.filters:
                pair[0].reset()
                pair[1].reset()
        self.underflow = underflow
        self.carrier_meter_publish(t)

        # Output of clock t + 1
        self.group_meter(t, flush, inputs)
        next_out = self.compute_out(t + 1, flush)
        self.out_hist[t + 1] = (next_out, not flush)
        self.out = next_out
        self.flush_count = FLUSH_CLOCKS if self.clear else max(0, self.flush_count - 1)
        self.clock += 1

    def carrier_meter(self, c, t, flush, cfg):
        """Window of 2**meter_window live samples; result on carrier_power 7 clocks after the last."""
        meter = self.cm[c]
        if flush:
            meter.update(acc=0, count=0, shift=cfg["meter_window"][c], pending=[])
            meter["flushed_at"] = t
            return
        info = self.meta[c][self.period]
        if not info["live"]:
            return
        meter["acc"] += info["power"]
        meter["count"] += 1
        if meter["count"] == 1 << meter["shift"]:
            meter["pending"].append((t + CARRIER_POWER_DELAY, meter["acc"] >> meter["shift"]))
            meter.update(acc=0, count=0, shift=cfg["meter_window"][c])

    def carrier_meter_publish(self, t):
        for c in range(CARRIERS):
            meter = self.cm[c]
            if self.flush():
                self.carrier_power[c] = 0
                meter["pending"] = []
                continue
            while meter["pending"] and meter["pending"][0][0] == t + 1:
                self.carrier_power[c] = meter["pending"].pop(0)[1]

    def group_meter(self, t, flush, inputs):
        """Group windows over live out clocks; mean shown 4 clocks after the last, trip at 5."""
        meter = self.gm
        cfg = inputs["group_cfg"]
        if flush:
            meter.update(acc=[0, 0], count=0, shift=self.window(cfg["window_log2"]),
                         total=[0, 0], total_shift=1, publish=False, compare=False)
            self.group_power = [0, 0]
            self.group_trip = [0, 0]
            self.group_tripped = [0, 0]
            return
        trip = [0, 0]
        tripped = list(self.group_tripped)
        for g in range(GROUPS):
            limit = cfg["limit"][g]
            if meter["compare"] and limit and not tripped[g] and self.group_power[g] > limit:
                trip[g] = 1
                tripped[g] = 1
            elif inputs["group_trip_clear"][g]:
                tripped[g] = 0
        power = list(self.group_power)
        if meter["publish"]:
            power = [min(MASK32, meter["total"][g] >> meter["total_shift"]) for g in range(GROUPS)]
        meter["compare"] = meter["publish"]
        meter["publish"] = False
        out, live = self.out_hist.get(t - 2, (None, False))
        if live and not self.flush_hist.get(t - 1, True) and not self.flush_hist.get(t - 2, True):
            clock_power = [0, 0]
            for s in range(2):
                xi, xq = out["x"][s]
                x0i, x0q = out["x0"][s]
                clock_power[0] += x0i * x0i + x0q * x0q
                clock_power[1] += (xi - x0i) ** 2 + (xq - x0q) ** 2
            if meter["count"] == (1 << (meter["shift"] - 1)) - 1:
                meter["total"] = [meter["acc"][g] + clock_power[g] for g in range(GROUPS)]
                meter["total_shift"] = meter["shift"]
                meter["acc"] = [0, 0]
                meter["count"] = 0
                meter["shift"] = self.window(cfg["window_log2"])
                meter["publish"] = True
            else:
                meter["acc"] = [meter["acc"][g] + clock_power[g] for g in range(GROUPS)]
                meter["count"] += 1
        self.group_power = power
        self.group_trip = trip
        self.group_tripped = tripped

    def compute_out(self, T, flush_now):
        """Out of clock T, registered at the end of clock T - 1."""
        if flush_now:
            for c in range(CARRIERS):
                self.phase0[c] = 0
            self.sum_saturation = 0
            return dict(x=[(0, 0), (0, 0)], x0=[(0, 0), (0, 0)],
                        phase=[[0, 0] for _ in range(CARRIERS)], energy=[0] * CARRIERS,
                        enable=[0] * CARRIERS, group=[0] * CARRIERS)
        prev_live = self.out_hist.get(T - 1, (None, False))[1]
        base = T - LATENCY
        accept = next(tt for tt in (base, base - 1, base - 2) if tt in self.period_clock)
        pair = base - accept
        period = self.period_clock[accept]
        freq = self.freq_hist.get(T - NCO_FREQ_DELAY, [0] * CARRIERS)
        tripped = self.tripped_hist.get(T - GATE_LEAD, [0, 0])
        sum_i = [0, 0]
        sum_q = [0, 0]
        sum0_i = [0, 0]
        sum0_q = [0, 0]
        result = dict(phase=[], energy=[], enable=[], group=[])
        for c in range(CARRIERS):
            if not prev_live:
                self.phase0[c] = 0
            phases = [self.phase0[c], (self.phase0[c] + freq[c]) & MASK32]
            self.phase0[c] = (self.phase0[c] + 2 * freq[c]) & MASK32
            info = self.meta[c].get(period, dict(enable=0, group=0))
            gate = info["enable"] and not tripped[info["group"]]
            energy = 0
            for s in range(2):
                n = 6 * period + 2 * pair + s
                yi = self.filters[c][0].y(n)
                yq = self.filters[c][1].y(n)
                cos, sin = sincos([phases[s] >> 16])
                cos = int(cos[0])
                sin = int(sin[0])
                zi = (yi * cos - yq * sin + (1 << 14)) >> 15
                zq = (yi * sin + yq * cos + (1 << 14)) >> 15
                if not gate:
                    zi = zq = 0
                energy += zi * zi + zq * zq
                sum_i[s] += zi
                sum_q[s] += zq
                if info["group"] == 0:
                    sum0_i[s] += zi
                    sum0_q[s] += zq
            result["phase"].append([p >> 16 for p in phases])
            result["energy"].append(min(MASK32, energy >> 2))
            result["enable"].append(int(gate))
            result["group"].append(info["group"])
        saturation = 0
        for values in (sum_i, sum_q, sum0_i, sum0_q):
            for value in values:
                if sat16(value) != value:
                    saturation = 1
        self.sum_saturation = saturation
        result["x"] = [(sat16(sum_i[s]), sat16(sum_q[s])) for s in range(2)]
        result["x0"] = [(sat16(sum0_i[s]), sat16(sum0_q[s])) for s in range(2)]
        return result
