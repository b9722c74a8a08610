# NR signal library checks on the ideal composite

import numpy as np

from nr.measure import evm, papr
from nr.pulse import cfr_weights, main_lobe, pulse_energy, pulse_shape, quantize_table
from nr.waveform import OUTPUT_RATE, composite, load_plan


def delayed(samples, delay):
    """Delay by a fractional number of samples with an FFT phase ramp."""
    size = len(samples)
    frequency = np.fft.fftfreq(size)
    return np.fft.ifft(np.fft.fft(samples) * np.exp(-2j * np.pi * frequency * delay))


def test_raw_composite():
    carriers = load_plan("mixed")
    total = composite(carriers)
    figure = papr(total)
    print(f"raw composite: {figure}", flush=True)
    assert 8.5 < figure.papr_db < 11.0

    for carrier in carriers:
        result = evm(total, carrier)
        print(f"carrier {carrier.bandwidth_mhz} MHz {carrier.modulation}: {result}", flush=True)
        assert result.percent < 0.05
        assert result.delay == 0


def test_timing_recovery():
    carriers = load_plan("mixed", symbols=2)
    total = np.concatenate((np.zeros(1000), delayed(composite(carriers), 0.4)))
    total = total * np.exp(0.7j)
    for carrier in carriers:
        result = evm(total, carrier)
        print(f"carrier {carrier.bandwidth_mhz} MHz delayed 1000.4: {result}", flush=True)
        assert result.delay == 1000
        assert abs(result.fractional_delay - 0.4) < 0.05
        assert result.percent < 0.2


def test_known_noise():
    """White noise of known density gives the EVM that its in-band share predicts."""
    carriers = load_plan("mixed", symbols=2)
    total = composite(carriers)
    rng = np.random.default_rng(7)
    noise_power = 1e-3 * np.mean(np.abs(total) ** 2)
    noise = np.sqrt(noise_power / 2) * (rng.standard_normal(len(total))
                                       + 1j * rng.standard_normal(len(total)))
    for carrier in carriers:
        carrier_power = np.mean(np.abs(carrier.samples) ** 2)
        expected = 100 * np.sqrt(noise_power * carrier.occupied_hz / OUTPUT_RATE / carrier_power)
        result = evm(total + noise, carrier)
        print(f"carrier {carrier.bandwidth_mhz} MHz: expected {expected:.3f}%, {result}", flush=True)
        assert abs(result.percent - expected) < 0.1 * expected


def test_pulses():
    carriers = load_plan("mixed", symbols=1)
    shapes = [pulse_shape(carrier) for carrier in carriers]
    weights = cfr_weights(carriers, shapes)
    for carrier, shape, weight in zip(carriers, shapes, weights):
        table = quantize_table(shape)
        print(f"carrier {carrier.bandwidth_mhz} MHz: main lobe {main_lobe(shape)}, "
              f"energy {pulse_energy(shape):.2f}, weight {weight:.3f}, table {table[:4]}", flush=True)
        assert table[0] == 1 << 14
        assert np.all(np.abs(table) < 1 << 15)
    for group in (0, 1):
        members = [weight for carrier, weight in zip(carriers, weights) if carrier.group == group]
        assert abs(sum(members) - 1) < 1e-12
