"""Observation loop of the testbench"""

from dataclasses import dataclass, field

import numpy as np
from scipy import signal

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

from model.pa import PowerAmplifier
from .bench import NUM_CARRIERS, pack_iq, resolved, unpack_words

SAMPLE_RATE = 737.28e6
SAMPLES_PER_CLOCK = 2

# Clocks of DAC output gathered before the models run on them
CHUNK_CLOCKS = 32


def loop_amplifiers(count):
    """One PA per branch, each with its own memory and compression."""
    amplifiers = []
    for branch in range(count):
        skew = 1.0 + 0.1 * branch
        amplifiers.append(PowerAmplifier(
            taps=((1.0, (0.08 - 0.03j) * skew, -0.02 + 0.01j),
                  ((-0.12 + 0.05j) * skew, 0.03 - 0.02j, 0.0),
                  (0.02 - 0.01j, 0.0, 0.0)),
            saturation=0.9 - 0.02 * branch,
            phase_alpha=0.25 + 0.03 * branch))
    return amplifiers


class StreamingAmplifier:
    """PA model run chunk by chunk with its memory carried over."""

    def __init__(self, amplifier):
        self.amplifier = amplifier
        self.depth = max(len(row) for row in amplifier.taps) - 1
        self.history = np.zeros(self.depth, dtype=np.complex128)

    def __call__(self, chunk):
        joined = np.concatenate([self.history, chunk])
        self.history = joined[len(joined) - self.depth:]
        return self.amplifier(joined)[self.depth:]


def delay_taps(delay, half_width=8, beta=8.0):
    """Causal FIR of a whole and fractional delay in samples, unit gain at DC."""
    whole = int(np.floor(delay))
    if whole < half_width:
        raise ValueError(f"a delay of {delay} samples is too short for {half_width} taps each side")
    lags = np.arange(whole - half_width + 1, whole + half_width + 1)
    window = np.kaiser(len(lags), beta)
    shaped = np.sinc(lags - delay) * window
    taps = np.zeros(whole + half_width + 1)
    taps[lags] = shaped / shaped.sum()
    return taps


@dataclass
class Receiver:
    """Observation receiver: delay, complex gain, noise and a 16-bit ADC."""
    delay: float = 24.375
    gain: float = 0.7
    phase: float = 0.9
    noise_rms: float = 4.0
    seed: int = 1
    taps: np.ndarray = field(init=False, repr=False)

    def __post_init__(self):
        self.taps = delay_taps(self.delay) * self.gain * np.exp(1j * self.phase)
        self.state = np.zeros(len(self.taps) - 1, dtype=np.complex128)
        self.rng = np.random.default_rng(self.seed)

    def __call__(self, chunk):
        out, self.state = signal.lfilter(self.taps, [1.0], chunk, zi=self.state)
        noise = self.rng.standard_normal((2, len(chunk))) * (self.noise_rms / np.sqrt(2))
        real = np.clip(np.round(out.real + noise[0]), -32768, 32767)
        imag = np.clip(np.round(out.imag + noise[1]), -32768, 32767)
        return real + 1j * imag


class RfSwitch:
    """Observation switch that passes the branch it left until it has settled.

    The select is taken in the clock of the strobe. Until settle_clocks have
    passed, the switch delivers the previous branch (or noise when
    unsettled is "noise"), so a capture that starts too early sees the wrong
    signal.
    """

    def __init__(self, settle_clocks, unsettled="previous", noise_rms=2000.0, seed=2):
        self.settle_clocks = settle_clocks
        self.unsettled = unsettled
        self.noise_rms = noise_rms
        self.rng = np.random.default_rng(seed)
        self.selected = 0
        self.previous = 0
        self.settled_at = 0
        self.strobes = []

    def strobe(self, clock, select):
        self.previous = self.selected
        self.selected = select
        self.settled_at = clock + self.settle_clocks
        self.strobes.append((clock, select))

    def route(self, clocks, outputs):
        """Switch output samples for the given clocks from the PA outputs of every branch."""
        settled = np.repeat(clocks >= self.settled_at, SAMPLES_PER_CLOCK)
        chosen = outputs[self.selected]
        if settled.all():
            return chosen
        if self.unsettled == "noise":
            other = self.noise_rms / np.sqrt(2) * (self.rng.standard_normal(len(chosen))
                                                   + 1j * self.rng.standard_normal(len(chosen)))
        else:
            other = outputs[self.previous]
        return np.where(settled, chosen, other)


class LoopBench:
    """Carrier source and observation loop in one falling-edge coroutine.

    Carrier 0 of every branch plays its own periodic waveform at the common
    cadence, which is found once from s_axis_tready and then counted, because
    reading the ready vector in every clock adds about 40% to the run time of
    the four-branch build.

    The DAC words of CHUNK_CLOCKS clocks are gathered, run through the PA of
    each branch, the switch and the receiver as one block and played out on
    obs_data over the next CHUNK_CLOCKS clocks. The loop therefore adds
    2 * CHUNK_CLOCKS samples to the receiver's own delay, and loop_delay()
    gives the total from dac_data to obs_data.
    """

    def __init__(self, dut, num_branches, waveforms, amplifiers=None, receiver=None, switch=None):
        self.dut = dut
        self.num_branches = num_branches
        self.waveforms = [np.asarray(w) for w in waveforms]
        self.words_per_branch = [[pack_iq(v.real, v.imag) for v in w] for w in self.waveforms]
        self.amplifiers = [StreamingAmplifier(pa) for pa in (amplifiers or loop_amplifiers(num_branches))]
        self.receiver = receiver or Receiver()
        self.switch = switch or RfSwitch(settle_clocks=1500)
        self.clock = 0
        self.valid = True
        self.cadence = None
        self.positions = [0] * num_branches
        self.words = []
        self.queue = []
        self.recordings = []
        self.tasks = []

    def loop_delay(self):
        """Samples from a sample on dac_data to the same sample on obs_data."""
        return self.receiver.delay + SAMPLES_PER_CLOCK * CHUNK_CLOCKS

    def start(self):
        self.tasks = [cocotb.start_soon(self._run()), cocotb.start_soon(self._follow_switch())]

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    async def record(self, branch, samples):
        """DAC samples of one branch from the next chunk on."""
        done = Event()
        entry = {"branch": branch, "count": samples, "parts": [], "have": 0, "done": done}
        self.recordings.append(entry)
        await done.wait()
        return np.concatenate(entry["parts"])[:samples]

    async def _follow_switch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.obs_sw_strobe)
            await ReadOnly()
            self.switch.strobe(self.clock, resolved(dut.obs_sw_sel.value) or 0)

    def _carrier_word(self):
        word = 0
        for branch in range(self.num_branches):
            words = self.words_per_branch[branch]
            word |= words[self.positions[branch] % len(words)] << (branch * NUM_CARRIERS * 32)
            self.positions[branch] += 1
        return word

    def _process(self, first_clock):
        nb = self.num_branches
        i, q = unpack_words(self.words, nb * SAMPLES_PER_CLOCK)
        dac = (i + 1j * q).reshape(len(self.words), nb, SAMPLES_PER_CLOCK)
        self.words = []
        clocks = np.arange(first_clock, first_clock + len(dac))
        outputs = [self.amplifiers[b](dac[:, b, :].reshape(-1)) for b in range(nb)]
        received = self.receiver(self.switch.route(clocks, outputs))

        # Hand DAC samples to the waiting recordings
        for entry in list(self.recordings):
            entry["parts"].append(dac[:, entry["branch"], :].reshape(-1))
            entry["have"] += dac.shape[0] * SAMPLES_PER_CLOCK
            if entry["have"] >= entry["count"]:
                self.recordings.remove(entry)
                entry["done"].set()

        # Pack both samples of a clock into one obs_data word
        words = (received.real.astype(np.int64) & 0xFFFF) | ((received.imag.astype(np.int64) & 0xFFFF) << 16)
        pairs = words.astype(np.uint64).reshape(-1, SAMPLES_PER_CLOCK)
        self.queue = (pairs[:, 0] | (pairs[:, 1] << 32)).tolist()

    async def _run(self):
        dut = self.dut
        edge = FallingEdge(dut.clk)
        ready_port = dut.s_axis_tready
        data_port = dut.s_axis_tdata
        dac_port = dut.dac_data
        obs_port = dut.obs_data
        obs_valid_port = dut.obs_valid
        obs_valid_port.value = 0
        obs_valid = 0
        dut.s_axis_tvalid.value = sum(1 << (branch * NUM_CARRIERS) for branch in range(self.num_branches))
        position = 0
        first_clock = 1
        while True:
            await edge
            self.clock += 1

            # Offer the next carrier samples at the cadence
            if self.cadence is None:
                if resolved(ready_port.value):
                    self.cadence = self.clock % 3
            if self.cadence == self.clock % 3:
                data_port.value = self._carrier_word()

            # Gather the DAC words, zero while unresolved
            self.words.append(resolved(dac_port.value) or 0)

            # Play out the previous chunk, writing obs_valid only when it changes
            if position < len(self.queue):
                obs_port.value = self.queue[position]
                if int(self.valid) != obs_valid:
                    obs_valid = int(self.valid)
                    obs_valid_port.value = obs_valid
                position += 1
            if len(self.words) == CHUNK_CLOCKS:
                self._process(first_clock)
                first_clock = self.clock + 1
                position = 0


def channel_power(frequencies, density, center, width):
    band = np.abs(frequencies - center) <= width / 2
    step = frequencies[1] - frequencies[0]
    return float(density[band].sum() * step)


@dataclass
class Aclr:
    main_db: float
    lower_db: float
    upper_db: float

    @property
    def worst_db(self):
        return max(self.lower_db, self.upper_db)

    def __str__(self):
        return f"ACLR {self.worst_db:.1f} dBc (lower {self.lower_db:.1f}, upper {self.upper_db:.1f})"


def aclr(samples, bandwidth, spacing, rate=SAMPLE_RATE, segment=4096):
    """Adjacent-channel leakage of complex samples from a Welch PSD."""
    frequencies, density = signal.welch(np.asarray(samples, dtype=np.complex128), fs=rate,
                                        window="blackmanharris", nperseg=segment,
                                        return_onesided=False, detrend=False)
    order = np.argsort(frequencies)
    frequencies, density = frequencies[order], density[order]
    main = channel_power(frequencies, density, 0.0, bandwidth)
    lower = channel_power(frequencies, density, -spacing, bandwidth)
    upper = channel_power(frequencies, density, spacing, bandwidth)
    return Aclr(10 * np.log10(main), 10 * np.log10(lower / main), 10 * np.log10(upper / main))


def through_amplifier(samples, amplifier):
    """PA output of DAC samples, with the PA memory filled by the first samples."""
    return amplifier(np.asarray(samples, dtype=np.complex128))[8:]


def band_limited(count, bandwidth, rms, rate, seed):
    """Periodic complex noise with a flat spectrum inside +-bandwidth/2, as integers."""
    rng = np.random.default_rng(seed)
    frequencies = np.fft.fftfreq(count, 1 / rate)
    spectrum = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * (
        np.abs(frequencies) <= bandwidth / 2)
    waveform = np.fft.ifft(spectrum)
    waveform *= rms / np.sqrt(np.mean(np.abs(waveform) ** 2))
    real = np.clip(np.round(waveform.real), -32768, 32767)
    imag = np.clip(np.round(waveform.imag), -32768, 32767)
    return real + 1j * imag

