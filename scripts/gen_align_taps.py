#!/usr/bin/env python3
"""Generate the fractional-delay taps of alignment (rtl/engine/sdf_align_interp.sv).

Each phase is a least-squares fit of the delay d = (p - 4) / 8 over the
band that the composite occupies, with a light weight on the rest of the
band up to Nyquist. The sum of the taps is held at exactly one in the fit
and again after rounding. The script prints the table as rows of the
specification's list-table and as the SystemVerilog constant, then the
figures of each phase. Run from the repository root, with --sweep to add
the delay search on a band-limited test signal.
"""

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


def print_figures(table):
    """DC gain, passband gain, delay errors and absolute sum of every phase."""
    frequency = np.linspace(1e-4, PASS_EDGE, 2000)
    outside = np.linspace(PASS_EDGE, 0.5, 500)
    print("gen_align_taps: figures over |f| <= %.4f (%.1f MHz)" % (PASS_EDGE, PASS_EDGE * SAMPLE_RATE_MHZ))
    print("  p      d    DC sum  gain min   gain max  phase delay err  group delay err"
          "  abs sum  max gain above band")
    gains = []
    for phase, taps in enumerate(table):
        delay = delay_of(phase)
        values = response(taps, frequency)
        gain = np.abs(values)
        gains.append(gain)
        unwrapped = np.unwrap(np.angle(values))
        phase_delay = unwrapped / (2 * np.pi * frequency)
        group_delay = np.gradient(unwrapped, frequency) / (2 * np.pi)
        above = np.abs(response(taps, outside)).max()
        print("  %d  %+.3f  %6d  %.6f  %.6f  %+.5f          %+.5f          %.4f   %.4f" % (
            phase, delay, taps.sum(), gain.min(), gain.max(),
            np.abs(phase_delay - delay).max() * np.sign((phase_delay - delay)[np.abs(phase_delay - delay).argmax()]),
            np.abs(group_delay - delay).max() * np.sign((group_delay - delay)[np.abs(group_delay - delay).argmax()]),
            np.abs(taps).sum() / ONE, above))
    gains = np.array(gains)
    spread = gains.max(axis=0) / gains.min(axis=0) - 1
    print("gen_align_taps: largest gain spread across phases in the band %.5f%% (%.4f dB)" % (
        100 * spread.max(), 20 * np.log10(1 + spread.max())))


# Carrier plans of the sweep, (offset, bandwidth) in MHz
PLANS = {
    "mixed": ((-180.0, 100.0), (-70.0, 20.0), (40.0, 50.0), (170.0, 100.0)),
    "centre": ((0.0, 100.0),),
    "offset": ((170.0, 100.0),),
    "wide": ((-180.0, 100.0), (-80.0, 100.0)),
    "spread": ((-150.0, 20.0), (-50.0, 50.0), (50.0, 20.0), (150.0, 50.0)),
    "single80": ((100.0, 80.0),),
    "medium": ((-130.0, 50.0),),
    "narrow": ((-70.0, 20.0),),
}


def test_signal(length, carriers, generator):
    """Periodic noise carriers with flat spectra, equal power per carrier."""
    frequency = np.fft.fftfreq(length) * SAMPLE_RATE_MHZ
    spectrum = np.zeros(length, dtype=complex)
    for centre, bandwidth in carriers:
        inside = np.abs(frequency - centre) <= 0.49 * bandwidth
        level = 1.0 / np.sqrt(inside.sum())
        spectrum[inside] = level * (generator.standard_normal(inside.sum())
                                    + 1j * generator.standard_normal(inside.sum()))
    return spectrum


def correlate(x, y):
    value = np.sum(np.conj(x) * y)
    re = int(round(value.real)) >> 20
    im = int(round(value.imag)) >> 20
    return re * re + im * im, value


def sweep(table, plan, snr_db, trials):
    """Integer and fractional search of a known delay D + f, f on a grid of 1/32."""
    length = 8192
    window = 2048
    lags = 64
    generator = np.random.default_rng(1)
    worst_delay = 0.0
    worst_gain = 0.0
    worst_phase = 0.0
    misses = 0
    cases = 0
    print(f"gen_align_taps: delay sweep of plan {plan}, {trials} signals, SNR {snr_db} dB, window {window}")
    for trial in range(trials):
        spectrum = test_signal(length, PLANS[plan], generator)
        scale = 0.25 * 32768 / np.sqrt(np.mean(np.abs(np.fft.ifft(spectrum) * length) ** 2))
        reference = np.fft.ifft(spectrum) * length * scale
        x = np.round(reference.real) + 1j * np.round(reference.imag)
        frequency = np.fft.fftfreq(length)
        for integer in (12 + trial, 37 + trial):
            for step in range(32):
                true_delay = integer + step / 32
                gain = (0.5 + 0.5 * generator.random()) * np.exp(2j * np.pi * generator.random())

                # Delay exactly in the frequency domain and add noise
                delayed = np.fft.ifft(spectrum * np.exp(-2j * np.pi * frequency * true_delay)) * length * scale
                delayed = gain * delayed
                noise_level = np.sqrt(np.mean(np.abs(delayed) ** 2) / 10 ** (snr_db / 10) / 2)
                delayed += noise_level * (generator.standard_normal(length)
                                          + 1j * generator.standard_normal(length))
                y = np.round(delayed.real) + 1j * np.round(delayed.imag)

                # Search the integer lag
                start = 3
                reference_window = x[start:start + window]
                magnitudes = [correlate(reference_window, y[start + lag:start + lag + window])[0]
                              for lag in range(lags)]
                best_lag = int(np.argmax(magnitudes))

                # Search the fractional phase with the integer taps
                results = []
                for taps in table:
                    acc_re = np.zeros(window, dtype=np.int64)
                    acc_im = np.zeros(window, dtype=np.int64)
                    for index, offset in enumerate(OFFSETS):
                        segment = y[start + best_lag + offset:start + best_lag + offset + window]
                        acc_re += int(taps[index]) * segment.real.astype(np.int64)
                        acc_im += int(taps[index]) * segment.imag.astype(np.int64)
                    interpolated = ((acc_re + 16384) >> 15) + 1j * ((acc_im + 16384) >> 15)
                    results.append(correlate(reference_window, interpolated))
                best_phase = int(np.argmax([magnitude for magnitude, _ in results]))
                found = best_lag + delay_of(best_phase)
                error = found - true_delay
                estimate = results[best_phase][1] / np.sum(np.abs(reference_window) ** 2)
                gain_error = abs(estimate) / abs(gain) - 1
                # Expect the residual delay to turn the gain by 2 pi fc (true - found)
                power = np.abs(spectrum) ** 2
                centroid = np.sum(frequency * power) / np.sum(power)
                expected = gain * np.exp(2j * np.pi * centroid * (found - true_delay))
                phase_error = np.angle(estimate / expected)
                cases += 1
                misses += abs(error) > 1 / 8 + 1e-9
                if abs(error) > abs(worst_delay):
                    worst_delay = error
                worst_gain = max(worst_gain, abs(gain_error))
                worst_phase = max(worst_phase, abs(phase_error))
        print(f"  signal {trial}: worst delay error so far {worst_delay:+.4f} samples, "
              f"{misses} of {cases} outside 1/8")
    print(f"gen_align_taps: plan {plan}, {cases} delays, {misses} outside 1/8 sample, worst delay error "
          f"{worst_delay:+.4f}, worst gain error {100 * worst_gain:.3f}%, "
          f"worst phase error {worst_phase:.4f} rad")
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sweep", action="store_true", help="run the delay search on a test signal")
    parser.add_argument("--plan", choices=sorted(PLANS), action="append", help="carrier plan of the sweep")
    parser.add_argument("--snr", type=float, default=30.0, help="SNR of the sweep in dB")
    parser.add_argument("--signals", type=int, default=4, help="signals in the sweep")
    arguments = parser.parse_args()

    table = design_table()
    print_rst(table)
    print_sv(table)
    print_figures(table)
    if arguments.sweep:
        misses = sum(sweep(table, plan, arguments.snr, arguments.signals)
                     for plan in arguments.plan or sorted(PLANS))
        if misses:
            raise SystemExit(f"gen_align_taps: {misses} delays found outside 1/8 sample")


if __name__ == "__main__":
    main()
