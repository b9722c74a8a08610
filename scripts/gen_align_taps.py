#!/usr/bin/env python3
"""Generate the alignment interpolation taps (rtl/engine/sdf_align_interp_rail.sv)."""

import argparse

import numpy as np

PHASES = 8
TAPS = 8
FIRST_TAP = -3
FRACTION_BITS = 15
ONE = 1 << FRACTION_BITS

# Design band, cycles per sample at 737.28 Msps
SAMPLE_RATE_MHZ = 737.28
PASS_EDGE = 230.0 / SAMPLE_RATE_MHZ
OUTSIDE_WEIGHT = 0.001
GRID = 4096

OFFSETS = np.arange(FIRST_TAP, FIRST_TAP + TAPS)


def delay_of(phase):
    return (phase - PHASES // 2) / PHASES


def design_phase(delay):
    """Weighted least-squares taps with a unit sum, as floats."""
    frequency = (np.arange(GRID) + 0.5) / (2 * GRID)
    weight = np.where(frequency <= PASS_EDGE, 1.0, OUTSIDE_WEIGHT)

    # Set up the real normal equations of |sum h[k] e^(j w k) - e^(j w d)|^2
    angle = 2 * np.pi * np.outer(frequency, OFFSETS)
    basis = np.vstack([np.cos(angle), np.sin(angle)])
    target = np.concatenate([np.cos(2 * np.pi * frequency * delay),
                             np.sin(2 * np.pi * frequency * delay)])
    row_weight = np.concatenate([weight, weight])
    gram = basis.T @ (basis * row_weight[:, None])
    right = basis.T @ (target * row_weight)

    # Solve with the unit-sum constraint by a Lagrange multiplier
    system = np.zeros((TAPS + 1, TAPS + 1))
    system[:TAPS, :TAPS] = gram
    system[:TAPS, TAPS] = 1.0
    system[TAPS, :TAPS] = 1.0
    solution = np.linalg.solve(system, np.append(right, 1.0))
    return solution[:TAPS]


def quantize(taps):
    """Round to Q1.15 and correct the largest tap so that the phase sums to one."""
    rounded = np.round(taps * ONE).astype(np.int64)
    largest = int(np.argmax(np.abs(rounded)))
    rounded[largest] += ONE - int(rounded.sum())
    return rounded


def design_table():
    table = []
    for phase in range(PHASES):
        if phase == PHASES // 2:
            identity = np.zeros(TAPS, dtype=np.int64)
            identity[-FIRST_TAP] = ONE
            table.append(identity)
        else:
            table.append(quantize(design_phase(delay_of(phase))))
    return np.array(table)


def response(taps, frequency):
    return np.exp(2j * np.pi * np.outer(frequency, OFFSETS)) @ (taps / ONE)


def print_rst(table):
    print("gen_align_taps: list-table rows")
    for phase, taps in enumerate(table):
        print(f"   * - {phase}")
        for value in taps:
            print(f"     - {value}")


def print_sv(table):
    print("gen_align_taps: SystemVerilog constant")
    print("  localparam coef_t H[PHASES][TAPS] = '{")
    for phase, taps in enumerate(table):
        comma = "," if phase + 1 < PHASES else ""
        print("      '{" + ", ".join(str(value) for value in taps) + "}" + comma)
    print("  };")


def signed_peak(values):
    return values[np.argmax(np.abs(values))]


def print_figures(table):
    """Gain, delay errors and absolute sum of every phase over the band."""
    frequency = np.linspace(1e-4, PASS_EDGE, 2000)
    outside = np.linspace(PASS_EDGE, 0.5, 500)
    print(f"gen_align_taps: figures over |f| <= {PASS_EDGE:.4f} ({PASS_EDGE * SAMPLE_RATE_MHZ:.1f} MHz), "
          "above the band up to Nyquist")
    print("  p      d    DC sum  gain min  gain max  phase delay error  group delay error"
          "  abs sum  above band: gain min  max  phase error (rad)")
    gains = []
    for phase, taps in enumerate(table):
        delay = delay_of(phase)
        values = response(taps, frequency)
        gains.append(np.abs(values))
        unwrapped = np.unwrap(np.angle(values))
        phase_delay = unwrapped / (2 * np.pi * frequency)
        group_delay = np.gradient(unwrapped, frequency) / (2 * np.pi)
        above = response(taps, outside) * np.exp(-2j * np.pi * outside * delay)
        print(f"  {phase}  {delay:+.3f}  {taps.sum():6d}  {gains[-1].min():.6f}  {gains[-1].max():.6f}"
              f"  {signed_peak(phase_delay - delay):+.5f}           {signed_peak(group_delay - delay):+.5f}"
              f"           {np.abs(taps).sum() / ONE:.4f}   {np.abs(above).min():.4f}  {np.abs(above).max():.4f}"
              f"  {np.abs(np.angle(above)).max():.4f}")

    # Compare the phases at each frequency
    gains = np.array(gains)
    spread = gains.max(axis=0) / gains.min(axis=0) - 1
    low = frequency <= 50.0 / SAMPLE_RATE_MHZ
    print(f"gen_align_taps: largest gain spread across phases {100 * spread.max():.3f}% "
          f"({20 * np.log10(1 + spread.max()):.4f} dB), {100 * spread[low].max():.3f}% below 50 MHz")


# Carrier plans of the sweep, (offset, bandwidth) in MHz
PLANS = {
    "mixed": ((-180.0, 100.0), (-70.0, 20.0), (40.0, 50.0), (170.0, 100.0)),
    "spread": ((-150.0, 20.0), (-50.0, 50.0), (50.0, 20.0), (150.0, 50.0)),
    "wide": ((-180.0, 100.0), (-80.0, 100.0)),
    "centre": ((0.0, 100.0),),
    "offset": ((170.0, 100.0),),
    "single80": ((100.0, 80.0),),
    "medium": ((-130.0, 50.0),),
    "narrow": ((-70.0, 20.0),),
    "pair100": ((-150.0, 100.0), (150.0, 100.0)),
    "pair50": ((-100.0, 50.0), (100.0, 50.0)),
    "pair20": ((-100.0, 20.0), (100.0, 20.0)),
    "far20": ((-200.0, 20.0), (200.0, 20.0)),
    "pair138": ((-138.24, 20.0), (138.24, 20.0)),
}
LENGTH = 8192
LAGS = 64
OCCUPANCY = 0.98
MINIMUM_RMS_BANDWIDTH_MHZ = 28.0
SIDE_PEAK_LIMIT = 0.9
SIDE_PEAK_FIRST = 1
SIDE_PEAK_LAST = 4.5
NARROWEST_CARRIER_MHZ = 20.0


def plan_spectrum(carriers):
    """Power spectrum of a plan with equal power per carrier, on the FFT grid."""
    frequency = np.fft.fftfreq(LENGTH) * SAMPLE_RATE_MHZ
    power = np.zeros(LENGTH)
    for centre, bandwidth in carriers:
        inside = np.abs(frequency - centre) <= OCCUPANCY * bandwidth / 2
        power[inside] += 1.0 / inside.sum()
    return power


def rms_bandwidth(power):
    """RMS bandwidth about the centroid in MHz, and the centroid in cycles per sample."""
    frequency = np.fft.fftfreq(LENGTH)
    centroid = np.sum(frequency * power) / np.sum(power)
    spread = np.sum((frequency - centroid) ** 2 * power) / np.sum(power)
    return np.sqrt(spread) * SAMPLE_RATE_MHZ, centroid


def side_peak(power, first, last):
    """Largest local peak of the normalized autocorrelation magnitude at lags first to last."""
    frequency = np.fft.fftfreq(LENGTH)
    offsets = np.arange(first * 32 - 1, last * 32 + 2) / 32
    magnitude = np.abs(np.exp(2j * np.pi * np.outer(offsets, frequency)) @ power) / power.sum()
    peaks = (magnitude[1:-1] >= magnitude[:-2]) & (magnitude[1:-1] >= magnitude[2:])
    return magnitude[1:-1][peaks].max(initial=0.0)


def envelope(z, start, count):
    """Amplitude summed over samples n - 3 .. n + 4 and shifted by 3, for n = start .. start + count - 1."""
    segment = z[start - 3:start + count + 4]
    magnitude = segment.real.astype(np.int64) ** 2 + segment.imag.astype(np.int64) ** 2
    root = np.floor(np.sqrt(magnitude.astype(np.float64))).astype(np.int64)
    root -= root * root > magnitude
    root += (root + 1) * (root + 1) <= magnitude
    amplitude = np.minimum(root, 32767)
    return np.convolve(amplitude, np.ones(8, dtype=np.int64), mode="valid") >> 3


def correlate(x, y):
    value = np.sum(np.conj(x) * y)
    re = int(round(value.real)) >> 20
    im = int(round(value.imag)) >> 20
    return re * re + im * im, value


def interpolate(y, start, taps, window):
    acc_re = np.zeros(window, dtype=np.int64)
    acc_im = np.zeros(window, dtype=np.int64)
    for index, offset in enumerate(OFFSETS):
        segment = y[start + offset:start + offset + window]
        acc_re += int(taps[index]) * segment.real.astype(np.int64)
        acc_im += int(taps[index]) * segment.imag.astype(np.int64)
    return ((acc_re + 16384) >> 15) + 1j * ((acc_im + 16384) >> 15)


def sweep(table, plan, arguments):
    """Integer and fractional search of known delays D + f, f on a grid of 1/32 sample."""
    generator = np.random.default_rng(arguments.seed)
    frequency = np.fft.fftfreq(LENGTH)
    power = plan_spectrum(PLANS[plan])
    bandwidth, centroid = rms_bandwidth(power)
    side = side_peak(power, SIDE_PEAK_FIRST, SIDE_PEAK_LAST)
    half = np.abs(np.sum(power * np.exp(1j * np.pi * frequency))) / power.sum()
    narrowest = min(width for _, width in PLANS[plan])
    eligible = (bandwidth >= MINIMUM_RMS_BANDWIDTH_MHZ and side < SIDE_PEAK_LIMIT * half
                and narrowest >= NARROWEST_CARRIER_MHZ)

    # A plan that fails only the side-peak condition must be found or refused
    refusable = (bandwidth >= MINIMUM_RMS_BANDWIDTH_MHZ and narrowest >= NARROWEST_CARRIER_MHZ
                 and not eligible)
    window = arguments.window
    snr_db = arguments.snr
    signals = arguments.signals
    smallest = None
    start = 3
    worst_delay = 0.0
    worst_gain = 0.0
    worst_phase = 0.0
    misses = 0
    cases = 0
    edges = 0
    refusals = 0
    print(f"gen_align_taps: sweep of plan {plan}, RMS bandwidth {bandwidth:.1f} MHz, side peak {side:.3f}, "
          f"|r(1/2)| {half:.3f}, {signals} signals, SNR {snr_db} dB, window {window}, gain {arguments.gain}")
    for signal in range(signals):
        # Draw flat noise carriers, x at -12 dBFS
        spectrum = np.sqrt(power) * (generator.standard_normal(LENGTH) + 1j * generator.standard_normal(LENGTH))
        waveform = np.fft.ifft(spectrum)
        scale = 0.25 * 32768 / np.sqrt(np.mean(np.abs(waveform) ** 2))
        x = np.round(waveform.real * scale) + 1j * np.round(waveform.imag * scale)
        reference = x[start:start + window]
        x_envelope = envelope(x, start, window)

        for whole in (12 + signal, 37 + signal):
            for step in range(32):
                true_delay = whole + step / 32
                gain = arguments.gain * (0.5 + 0.5 * generator.random()) * np.exp(2j * np.pi * generator.random())

                # Delay exactly in the frequency domain and add noise
                delayed = gain * scale * np.fft.ifft(spectrum * np.exp(-2j * np.pi * frequency * true_delay))
                noise_rms = np.sqrt(np.mean(np.abs(delayed) ** 2) / 10 ** (snr_db / 10) / 2)
                delayed += noise_rms * (generator.standard_normal(LENGTH) + 1j * generator.standard_normal(LENGTH))
                y = np.round(delayed.real) + 1j * np.round(delayed.imag)

                # Search the envelope lag, then the integer lag within one lag of it
                y_envelope = envelope(y, start, window + LAGS - 1)
                products = [int(np.dot(x_envelope, y_envelope[lag:lag + window])) >> 17 for lag in range(LAGS)]
                envelope_lag = int(np.argmax(products))
                if envelope_lag in (0, LAGS - 1):
                    edges += 1
                    continue
                base = max(0, min(envelope_lag - 7, LAGS - 16))
                walked = range(max(base, envelope_lag - 7), min(base + 16, envelope_lag + 8))
                magnitudes = {lag: correlate(reference, y[start + lag:start + lag + window])[0] for lag in walked}
                nearby = (envelope_lag - 1, envelope_lag, envelope_lag + 1)
                best_lag = max(nearby, key=lambda lag: (magnitudes[lag], -lag))

                # Take the lag nearest a held delay of the true delay rounded to eighths
                held = int(round(8 * true_delay)) if arguments.held else None
                if held is not None:
                    best_lag = (held + 4) >> 3
                if best_lag in (0, LAGS - 1):
                    edges += 1
                    continue

                # Look for a side peak within five lags of D*
                ambiguous = False
                for lag in range(best_lag - 5, best_lag + 6) if held is None else ():
                    if lag == best_lag or lag - 1 not in magnitudes or lag + 1 not in magnitudes:
                        continue
                    peak = magnitudes[lag - 1] < magnitudes[lag] >= magnitudes[lag + 1]
                    ambiguous |= peak and 8 * magnitudes[lag] >= 7 * magnitudes[best_lag]

                # Search the fractional phase
                scores = []
                correlations = []
                for taps in table:
                    interpolated = interpolate(y, start + best_lag, taps, window)
                    magnitude, value = correlate(reference, interpolated)
                    if arguments.normalize:
                        magnitude /= np.sum(np.abs(interpolated) ** 2)
                    scores.append(magnitude)
                    correlations.append(value)
                best_phase = int(np.argmax(scores))
                peak = max(abs(int(round(correlations[PHASES // 2].real))), abs(int(round(correlations[PHASES // 2].imag))))
                smallest = peak >> 20 if smallest is None else min(smallest, peak >> 20)
                found = best_lag + delay_of(best_phase)
                far = abs(8 * found - held) > 4 if held is not None else abs(found - envelope_lag) > 1
                if ambiguous or far:
                    refusals += 1
                    continue

                # Compare with the channel, turned by the residual delay at the centroid
                estimate = correlations[best_phase] / np.sum(np.abs(reference) ** 2)
                expected = gain * np.exp(2j * np.pi * centroid * (found - true_delay))
                error = found - true_delay
                cases += 1
                misses += abs(error) > 1 / 8 + 1e-9
                if abs(error) > abs(worst_delay):
                    worst_delay = error
                worst_gain = max(worst_gain, abs(abs(estimate) / abs(gain) - 1))
                worst_phase = max(worst_phase, abs(np.angle(estimate / expected)))
        print(f"  signal {signal}: {misses} of {cases} delays outside 1/8 sample")
    print(f"gen_align_taps: plan {plan}, {cases} delays aligned, {edges} refused on an edge, {refusals} refused "
          f"as ambiguous, {misses} outside 1/8 sample, largest delay error "
          f"{worst_delay:+.4f}, gain error {100 * worst_gain:.3f}%, phase error {worst_phase:.4f} rad, "
          f"smallest larger part of C(D*) >> 20 {smallest}"
          + ("" if eligible else ", found or refused" if refusable else ", outside the conditions of the tolerances"))
    if eligible:
        return misses + edges + refusals
    return misses if refusable else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sweep", action="store_true", help="search known delays on noise carriers")
    parser.add_argument("--plan", choices=list(PLANS), action="append", help="carrier plan of the sweep")
    parser.add_argument("--snr", type=float, default=30.0, help="SNR of the sweep in dB")
    parser.add_argument("--signals", type=int, default=6, help="signals per plan in the sweep")
    parser.add_argument("--window", type=int, default=2048, help="correlation window Na of the sweep")
    parser.add_argument("--gain", type=float, default=1.0, help="largest channel gain of the sweep")
    parser.add_argument("--seed", type=int, default=1, help="seed of the signals, gains and noise of the sweep")
    parser.add_argument("--held", action="store_true", help="search around a held delay of the true delay")
    parser.add_argument("--normalize", action="store_true",
                        help="divide each M_p by the energy of its phase (not the specified search)")
    arguments = parser.parse_args()

    table = design_table()
    print_rst(table)
    print_sv(table)
    print_figures(table)

    # Fail only on plans that meet the conditions of the tolerances
    if arguments.sweep:
        misses = sum(sweep(table, plan, arguments) for plan in arguments.plan or PLANS)
        if misses:
            raise SystemExit(f"gen_align_taps: {misses} delays outside 1/8 sample on plans that meet the "
                             "conditions of the tolerances")
        print("gen_align_taps: every plan that meets the conditions of the tolerances within 1/8 sample")


if __name__ == "__main__":
    main()
