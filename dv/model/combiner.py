"""Carrier combiner: acceptance, gain, interpolation, NCO, mixer, sums and meters"""

from operator import add, mul

import numpy as np

from .config import NUM_CARRIERS, NUM_GROUPS
from .fixed import saturate, to_signed
from .sincos import cos_sin, sincos

# Accepting handshake to the first output clock of the period
LATENCY = 19
FLUSH_CLOCKS = 22
NCO_FREQ_DELAY = 11
GATE_LEAD = 3

# A sync in clock s sets the phase of sample 0 in output clock s + SYNC_DELAY
SYNC_DELAY = 12
CARRIER_POWER_DELAY = 7
MASK32 = (1 << 32) - 1

HALFBAND = np.array([87, -243, 556, -1099, 1979, -3340, 5413, -8652, 14197, -26252, 82911], dtype=np.int64)
POLYPHASE = np.array([134, 932, 2258, 1805, -3697, -12613, -13766, 7359, 52457, 100892, 121956,
                      100892, 52457, 7359, -13766, -12613, -3697, 1805, 2258, 932, 134], dtype=np.int64)


def accept(samples, valid, enable=True):
    """Sample a_in of each cadence period and the underflow flags of an enabled carrier."""
    samples = np.asarray(samples, dtype=np.complex128)
    valid = np.asarray(valid, dtype=bool)
    if not enable:
        return np.zeros(len(samples), dtype=np.complex128), np.zeros(len(samples), dtype=bool)
    return np.where(valid, samples, 0), ~valid


def gain_stage(samples, gain):
    """a[m] = sat16((a_in * gain + 2**13) >> 14), I and Q alike; gain may vary per period."""
    samples = np.asarray(samples)
    gain = np.asarray(gain, dtype=np.int64)
    real = saturate((samples.real.astype(np.int64) * gain + (1 << 13)) >> 14, 16)
    imag = saturate((samples.imag.astype(np.int64) * gain + (1 << 13)) >> 14, 16)
    return real, imag


def halfband(part):
    """u[2m] and u[2m+1] from a[m], history of zeros."""
    part = np.asarray(part, dtype=np.int64)
    count = len(part)
    padded = np.concatenate([np.zeros(21, dtype=np.int64), part])
    even = np.zeros(count, dtype=np.int64)
    for i in range(11):
        even += HALFBAND[i] * (padded[21 - i:21 - i + count] + padded[i:i + count])
    even = (even + (1 << 16)) >> 17
    odd = padded[11:11 + count]
    out = np.empty(2 * count, dtype=np.int64)
    out[0::2] = even
    out[1::2] = odd
    return out


def polyphase(part):
    """y[3p+j] from u[p], history of zeros."""
    part = np.asarray(part, dtype=np.int64)
    count = len(part)
    padded = np.concatenate([np.zeros(6, dtype=np.int64), part])
    out = np.empty(3 * count, dtype=np.int64)
    for j in range(3):
        total = np.zeros(count, dtype=np.int64)
        for i in range(7):
            total += POLYPHASE[3 * i + j] * padded[6 - i:6 - i + count]
        out[j::3] = (total + (1 << 16)) >> 17
    return out


def schedule(initial, changes, length):
    """Per-index values from an initial value and (first index, value) changes."""
    values = np.full(length, int(initial), dtype=np.int64)
    for start, value in sorted(changes):
        values[max(start, 0):] = int(value)
    return values


def nco_phases(freq, phase0, clocks, loads=()):
    """32-bit phases of samples 0 and 1 of every clock; freq is a word or one per clock.

    loads lists (clock, phase) phase syncs, each setting sample 0 of that clock. A
    load before clock 0 is advanced to clock 0 at the frequency of clock 0.
    """
    freq = np.broadcast_to(np.asarray(freq, dtype=np.int64) % (1 << 32), (clocks,))
    steps = np.concatenate([[0], np.cumsum(2 * freq[:-1] % (1 << 32)) % (1 << 32)])
    sample0 = (int(phase0) + steps) % (1 << 32)

    # Restart the accumulation at every load
    for clock, phase in sorted(loads):
        if clock < 0:
            sample0[:] = (int(phase) + 2 * int(freq[0]) * -clock + steps) % (1 << 32)
        elif clock < clocks:
            sample0[clock:] = (int(phase) + steps[clock:] - steps[clock]) % (1 << 32)
    sample1 = (sample0 + freq) % (1 << 32)
    return np.stack([sample0, sample1], axis=1)


def mix(y_i, y_q, phase16):
    cos, sin = sincos(phase16)
    z_i = (y_i * cos - y_q * sin + (1 << 14)) >> 15
    z_q = (y_i * sin + y_q * cos + (1 << 14)) >> 15
    return z_i, z_q


def mix_sample(y_i, y_q, phase16):
    """mix() of one sample in Python ints."""
    cos, sin = cos_sin(phase16)
    return (y_i * cos - y_q * sin + (1 << 14)) >> 15, (y_i * sin + y_q * cos + (1 << 14)) >> 15


def carrier_chain(samples, gain):
    """Interpolated 737.28 Msps samples y (I, Q) of one carrier from its accepted samples."""
    a_i, a_q = gain_stage(samples, gain)
    return polyphase(halfband(a_i)), polyphase(halfband(a_q)), a_i, a_q


def clock_energy(z_i, z_q):
    """Energy field of each clock, a quarter of the energy of its two samples limited to 32 bits."""
    pair = (z_i * z_i + z_q * z_q).reshape(-1, 2).sum(axis=1)
    return np.minimum(pair >> 2, MASK32)


def group_window_log2(window_log2):
    return min(max(window_log2, 1), 20)


def group_clock_powers(x, x0):
    """Power of group 0 (x0) and group 1 (x - x0) in each clock of composite clocks (N, 2)."""
    samples = np.asarray(x).reshape(-1)
    samples0 = np.asarray(x0).reshape(-1)
    rest = samples - samples0
    p0 = (samples0.real.astype(np.int64) ** 2 + samples0.imag.astype(np.int64) ** 2).reshape(-1, 2).sum(axis=1)
    p1 = (rest.real.astype(np.int64) ** 2 + rest.imag.astype(np.int64) ** 2).reshape(-1, 2).sum(axis=1)
    return p0, p1


def group_mean(total, width):
    """Group meter result of a window sum, limited to 32 bits."""
    return np.minimum(np.asarray(total, dtype=np.int64) >> width, MASK32)


def group_powers(x, x0, window_log2, window_start):
    """Per window of the group meter: (last clock, power of group 0, power of group 1)."""
    width = group_window_log2(window_log2)
    length = 1 << (width - 1)
    p0, p1 = group_clock_powers(x, x0)

    # Clocks before bus clock 0 carry zeros
    lead = -window_start if window_start < 0 else 0
    p0 = np.concatenate([np.zeros(lead, dtype=np.int64), p0[max(window_start, 0):]])
    p1 = np.concatenate([np.zeros(lead, dtype=np.int64), p1[max(window_start, 0):]])
    complete = len(p0) // length
    sums0 = p0[:complete * length].reshape(complete, length).sum(axis=1)
    sums1 = p1[:complete * length].reshape(complete, length).sum(axis=1)
    last = window_start + (np.arange(complete) + 1) * length - 1
    return last, group_mean(sums0, width), group_mean(sums1, width)


def combine(inputs, config, phase0=None, window_start=None, retunes=None, gain_steps=None,
            group_steps=None, syncs=None):
    """Combiner bus for accepted samples of every carrier, one input period per entry.

    inputs[c] holds complex integer samples; a period whose carrier underflowed
    holds zero. Bus clock 0 is the output clock of period 0's first pair, LATENCY
    clocks after its accepting handshake. window_start is the bus clock at which
    the group power windows start (the first output clock after the flush); the
    group limit is applied only when it is given. retunes[c] lists (bus clock,
    freq) from which F changes, and gain_steps[c] lists (period, gain) from which
    the gain changes. group_steps[c] lists (period, group) likewise. syncs[c]
    lists (bus clock, phase) phase loads, the bus clock being the one whose
    sample 0 takes the phase.
    """
    syncs = syncs or {}
    retunes = retunes or {}
    gain_steps = gain_steps or {}
    group_steps = group_steps or {}
    periods = max(len(s) for s in inputs)
    clocks = 3 * periods
    if phase0 is None:
        phase0 = [0] * NUM_CARRIERS
    bus = {
        "phase": np.zeros((NUM_CARRIERS, clocks, 2), dtype=np.int64),
        "energy": np.zeros((NUM_CARRIERS, clocks), dtype=np.int64),
        "enable": np.zeros((NUM_CARRIERS, clocks), dtype=bool),
        "group": np.zeros((NUM_CARRIERS, clocks), dtype=np.int64),
        "cancel": np.zeros((NUM_CARRIERS, clocks, 2), dtype=np.complex128),
    }

    # Carrier channels up to the mixer
    mixed = []
    powers = []
    for c in range(NUM_CARRIERS):
        settings = config.carriers[c]
        samples = np.zeros(periods, dtype=np.complex128)
        samples[:len(inputs[c])] = inputs[c]
        if not settings.enable:
            samples[:] = 0
        gains = schedule(settings.gain, gain_steps.get(c, ()), periods)
        y_i, y_q, a_i, a_q = carrier_chain(samples, gains)
        powers.append(a_i * a_i + a_q * a_q)
        phases = nco_phases(schedule(settings.freq, retunes.get(c, ()), clocks), phase0[c], clocks,
                            syncs.get(c, ()))
        bus["phase"][c] = phases >> 16
        z_i, z_q = mix(y_i, y_q, (phases >> 16).reshape(-1))
        mixed.append((z_i, z_q))
        bus["group"][c] = np.repeat(schedule(settings.group, group_steps.get(c, ()), periods), 3)

    # Gate, sum and apply the group limit until no new group trips
    removed = {}
    trips = []
    while True:
        total_i = np.zeros(2 * clocks, dtype=np.int64)
        total_q = np.zeros(2 * clocks, dtype=np.int64)
        zero_i = np.zeros(2 * clocks, dtype=np.int64)
        zero_q = np.zeros(2 * clocks, dtype=np.int64)
        for c in range(NUM_CARRIERS):
            settings = config.carriers[c]
            passed = np.full(clocks, bool(settings.enable))
            for group, start in removed.items():
                passed[max(start, 0):] &= bus["group"][c][max(start, 0):] != group
            mask = np.repeat(passed, 2)
            z_i = np.where(mask, mixed[c][0], 0)
            z_q = np.where(mask, mixed[c][1], 0)
            bus["enable"][c] = passed
            bus["energy"][c] = clock_energy(z_i, z_q)
            total_i += z_i
            total_q += z_q
            in_zero = np.repeat(bus["group"][c] == 0, 2)
            zero_i += np.where(in_zero, z_i, 0)
            zero_q += np.where(in_zero, z_q, 0)
        x_i, x_q = saturate(total_i, 16), saturate(total_q, 16)
        x0_i, x0_q = saturate(zero_i, 16), saturate(zero_q, 16)
        x = (x_i + 1j * x_q).reshape(clocks, 2)
        x0 = (x0_i + 1j * x0_q).reshape(clocks, 2)
        if window_start is None:
            break
        limits = config.group_limit.limit
        last, power0, power1 = group_powers(x, x0, config.group_limit.window_log2, window_start)
        new_trip = None
        for group, power in ((0, power0), (1, power1)):
            if group in removed or not limits[group]:
                continue
            over = np.nonzero(power > limits[group])[0]
            if len(over) and (new_trip is None or last[over[0]] < new_trip[1]):
                new_trip = (group, int(last[over[0]]))
        if new_trip is None:
            break
        group, end = new_trip
        removed[group] = end + 8
        trips.append((end + 5, group))

    saturated = ((x_i != total_i) | (x_q != total_q) | (x0_i != zero_i) | (x0_q != zero_q))
    bus["x"] = x
    bus["x0"] = x0
    bus["sum_saturation"] = saturated.reshape(clocks, 2).any(axis=1)
    bus["carrier_sample_power"] = powers
    bus["group_trips"] = trips
    if window_start is not None:
        bus["group_windows"] = group_powers(x, x0, config.group_limit.window_log2, window_start)
    return bus


def carrier_power(sample_power, window):
    """Results of each complete window of 2**window periods, windows starting at period 0."""
    length = 1 << window
    complete = len(sample_power) // length
    sums = np.asarray(sample_power[:complete * length]).reshape(complete, length).sum(axis=1)
    return sums >> window


class CarrierFilter:
    """Interpolator of one part of one carrier for the clock model; a flush restarts it from zeros."""

    def __init__(self):
        self.samples = []
        self.zero_below = 0
        self.periods = {}

    def push(self, value):
        self.samples.append(int(value))

    def reset(self):
        self.zero_below = len(self.samples)
        self.periods = {}

    def y(self, n):
        """Output sample n, that is y[6m + k] of input period m."""
        period = n // 6
        if period not in self.periods:
            # Outputs of period m reach back to input m - 24
            first = max(self.zero_below, period - 24, 0)
            part = self.samples[first:period + 1]
            self.periods = {m: v for m, v in self.periods.items() if m >= period - 2}
            self.periods[period] = last_period(part) if part else [0] * 6
        return self.periods[period][n - 6 * period]


_HALFBAND_TAPS = HALFBAND.tolist()
_POLYPHASE_TAPS = POLYPHASE.tolist()


def last_period(part):
    """polyphase(halfband(part))[-6:] in Python ints, the only outputs the clock model asks for.

    A numpy call per carrier, part and period made the clock model the slowest part
    of the combiner tests, so the last period is summed term by term here instead.
    """
    length = len(part)
    padded = [0] * 21 + list(part)

    # Half-band outputs u[2k] and u[2k + 1] of the last four inputs, zeros before the first
    u = []
    for k in range(length - 4, length):
        if k < 0:
            u += [0, 0]
            continue
        even = sum(map(mul, _HALFBAND_TAPS, map(add, padded[k + 21:k + 10:-1], padded[k:k + 11])))
        u += [(even + (1 << 16)) >> 17, padded[k + 11]]

    # Polyphase outputs y[3p + j] of the last two half-band samples
    out = []
    for last in (6, 7):
        history = u[last::-1][:7]
        for j in range(3):
            total = sum(map(mul, _POLYPHASE_TAPS[j::3], history))
            out.append((total + (1 << 16)) >> 17)
    return out


def gained(data, gain):
    """a = the accepted I and Q words through the gain stage, as ints."""
    gain = int(gain)
    real = saturate((to_signed(data, 16) * gain + (1 << 13)) >> 14, 16)
    imag = saturate((to_signed(data >> 16, 16) * gain + (1 << 13)) >> 14, 16)
    return real, imag


class CombinerModel:
    """Combiner ports clock by clock, with flush, meters and the group limit."""

    def __init__(self):
        self.clock = 0
        self.clear = 0
        self.flush_count = FLUSH_CLOCKS
        self.flush_hist = {}
        self.freq_hist = {}
        self.tripped_hist = {}
        self.period = -1
        self.period_clock = {}
        self.meta = [dict() for _ in range(NUM_CARRIERS)]
        self.filters = [(CarrierFilter(), CarrierFilter()) for _ in range(NUM_CARRIERS)]
        self.phase0 = [0] * NUM_CARRIERS
        self.loads = [None] * NUM_CARRIERS
        self.held = [None] * NUM_CARRIERS
        self.underflow = [0] * NUM_CARRIERS
        self.out_hist = {}
        self.sum_saturation = 0

        # Carrier meters
        self.cm = [dict(acc=0, count=0, shift=0, pending=[]) for _ in range(NUM_CARRIERS)]
        self.carrier_power = [0] * NUM_CARRIERS

        # Group meter
        self.gm = dict(acc=[0, 0], count=0, shift=1, total=[0, 0], total_shift=1,
                       publish=False, compare=False)
        self.group_power = [0, 0]
        self.group_trip = [0, 0]
        self.group_tripped = [0, 0]
        self.out = self.zero_out()

    @staticmethod
    def zero_out():
        return dict(x=[(0, 0), (0, 0)], x0=[(0, 0), (0, 0)],
                    phase=[[0, 0] for _ in range(NUM_CARRIERS)], energy=[0] * NUM_CARRIERS,
                    enable=[0] * NUM_CARRIERS, group=[0] * NUM_CARRIERS)

    def flush(self):
        return self.clear or self.flush_count != 0

    def tready(self, cadence, cfg, clear):
        flush = clear or self.flush_count != 0
        return [int(cadence == 0 and cfg["enable"][c] and not flush) for c in range(NUM_CARRIERS)]

    def step(self, inputs):
        """Apply the port values of this clock; the outputs afterwards are those of the next clock.

        inputs may hold nco_sync and nco_phase, one entry per carrier, and both
        read as zero when absent.
        """
        t = self.clock
        cfg = inputs["cfg"]
        self.clear = inputs["clear"]
        flush = self.flush()

        # Take phase syncs, and drop every load while clear is high
        sync = inputs.get("nco_sync", [0] * NUM_CARRIERS)
        for c in range(NUM_CARRIERS):
            if self.clear:
                self.loads[c] = None
                self.held[c] = None
            elif sync[c]:
                self.loads[c] = (t + SYNC_DELAY, int(inputs["nco_phase"][c]) % (1 << 32))

        self.flush_hist[t] = flush
        self.freq_hist[t] = list(cfg["freq"])
        self.tripped_hist[t] = list(self.group_tripped)
        cadence = inputs["cadence"]
        ready = [int(cadence == 0 and cfg["enable"][c] and not flush) for c in range(NUM_CARRIERS)]

        # Accept one sample per carrier and period
        underflow = [0] * NUM_CARRIERS
        if cadence == 0:
            self.period += 1
            self.period_clock[t] = self.period
            for c in range(NUM_CARRIERS):
                take = ready[c] and inputs["tvalid"][c]
                a_i, a_q = gained(inputs["tdata"][c] if take else 0, cfg["gain"][c])
                self.filters[c][0].push(a_i)
                self.filters[c][1].push(a_q)
                self.meta[c][self.period] = dict(enable=ready[c], group=cfg["group"][c],
                                                 live=not flush, power=a_i * a_i + a_q * a_q)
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
        for c in range(NUM_CARRIERS):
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
            meter.update(acc=[0, 0], count=0, shift=group_window_log2(cfg["window_log2"]),
                         total=[0, 0], total_shift=1, publish=False, compare=False)
            self.group_power = [0, 0]
            self.group_trip = [0, 0]
            self.group_tripped = [0, 0]
            return
        # Drop a clear in the clock of a trip pulse, because the trip in the same clock wins
        trip = [0, 0]
        tripped = list(self.group_tripped)
        for g in range(NUM_GROUPS):
            limit = cfg["limit"][g]
            if meter["compare"] and limit and not tripped[g] and self.group_power[g] > limit:
                trip[g] = 1
                tripped[g] = 1
            elif inputs["group_trip_clear"][g] and not self.group_trip[g]:
                tripped[g] = 0
        power = list(self.group_power)
        if meter["publish"]:
            power = [min(meter["total"][g] >> meter["total_shift"], MASK32) for g in range(NUM_GROUPS)]
        meter["compare"] = meter["publish"]
        meter["publish"] = False
        out, live = self.out_hist.get(t - 2, (None, False))
        if live and not self.flush_hist.get(t - 1, True) and not self.flush_hist.get(t - 2, True):
            power0 = sum(i * i + q * q for i, q in out["x0"])
            power1 = sum((i - i0) ** 2 + (q - q0) ** 2 for (i, q), (i0, q0) in zip(out["x"], out["x0"]))
            clock_power = [power0, power1]
            if meter["count"] == (1 << (meter["shift"] - 1)) - 1:
                meter["total"] = [meter["acc"][g] + clock_power[g] for g in range(NUM_GROUPS)]
                meter["total_shift"] = meter["shift"]
                meter["acc"] = [0, 0]
                meter["count"] = 0
                meter["shift"] = group_window_log2(cfg["window_log2"])
                meter["publish"] = True
            else:
                meter["acc"] = [meter["acc"][g] + clock_power[g] for g in range(NUM_GROUPS)]
                meter["count"] += 1
        self.group_power = power
        self.group_trip = trip
        self.group_tripped = tripped

    def compute_out(self, clock, flush_now):
        """Out of a clock, registered at the end of the clock before."""
        if flush_now:
            self.phase0 = [0] * NUM_CARRIERS
            self.sum_saturation = 0

            # Run a phase loaded during the flush on to the first live clock
            freq = self.freq_hist.get(clock - NCO_FREQ_DELAY, [0] * NUM_CARRIERS)
            for c in range(NUM_CARRIERS):
                load = self.loads[c]
                if load is not None and load[0] <= clock:
                    self.held[c] = load[1]
                    self.loads[c] = None
                if self.held[c] is not None:
                    self.held[c] = (self.held[c] + 2 * int(freq[c])) % (1 << 32)
            return self.zero_out()
        prev_live = self.out_hist.get(clock - 1, (None, False))[1]
        base = clock - LATENCY
        accept = next(tt for tt in (base, base - 1, base - 2) if tt in self.period_clock)
        pair = base - accept
        period = self.period_clock[accept]
        freq = self.freq_hist.get(clock - NCO_FREQ_DELAY, [0] * NUM_CARRIERS)
        tripped = self.tripped_hist.get(clock - GATE_LEAD, [0, 0])

        # Advance every NCO by one clock
        phase16 = []
        for c in range(NUM_CARRIERS):
            if not prev_live:
                self.phase0[c] = self.held[c] if self.held[c] is not None else 0
                self.held[c] = None
            load = self.loads[c]
            if load is not None and load[0] == clock:
                self.phase0[c] = load[1]
                self.loads[c] = None
            step = int(freq[c]) % (1 << 32)
            start = self.phase0[c] % (1 << 32)
            phase16.append([start >> 16, ((start + step) % (1 << 32)) >> 16])
            self.phase0[c] = (start + 2 * step) % (1 << 32)

        # Interpolate, mix and gate every carrier
        infos = [self.meta[c].get(period, dict(enable=0, group=0)) for c in range(NUM_CARRIERS)]
        samples = [6 * period + 2 * pair + s for s in range(2)]
        gate = [bool(info["enable"]) and not tripped[info["group"]] for info in infos]
        energy = []
        sums = [[0, 0], [0, 0], [0, 0], [0, 0]]
        for c in range(NUM_CARRIERS):
            pair_energy = 0
            for s, n in enumerate(samples):
                # Read the filters of a gated carrier too, because a read fills their period cache
                y_i = self.filters[c][0].y(n)
                y_q = self.filters[c][1].y(n)
                if not gate[c]:
                    continue
                z_i, z_q = mix_sample(y_i, y_q, phase16[c][s])
                pair_energy += z_i * z_i + z_q * z_q
                sums[0][s] += z_i
                sums[1][s] += z_q
                if infos[c]["group"] == 0:
                    sums[2][s] += z_i
                    sums[3][s] += z_q
            energy.append(min(pair_energy >> 2, MASK32))
        result = dict(phase=phase16, energy=energy, enable=[int(g) for g in gate],
                      group=[info["group"] for info in infos])

        # Sum all carriers and those of group 0
        x_i, x_q, x0_i, x0_q = ([saturate(value, 16) for value in values] for values in sums)
        self.sum_saturation = int(any(saturate(value, 16) != value for values in sums for value in values))
        result["x"] = [(x_i[s], x_q[s]) for s in range(2)]
        result["x0"] = [(x0_i[s], x0_q[s]) for s in range(2)]
        return result
