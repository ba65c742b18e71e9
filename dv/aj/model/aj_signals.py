import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cph_codes import SIG_CA, SIG_L5, L5_XB, ca_prn_g2, stages_to_word  # noqa: E402
from cph_synth import Satellite, satellite_signal  # noqa: E402

SAMPLE_RATE = 40.0e6
FULL_SCALE = 2047
CA_CHIP_RATE = 1.023e6
L5_CHIP_RATE = 10.23e6

# dme-like pulse pairs
DME_WIDTH_S = 3.5e-6
DME_SPACING_S = 12e-6
DME_PAIR_RATE = 7200.0


def noise_power(sigma):
    """Complex thermal noise power for sigma LSB per component."""
    return 2.0 * sigma * sigma


def thermal_noise(count, sigma, seed):
    """Complex white Gaussian noise at 40 Msps, sigma LSB per component."""
    rng = np.random.default_rng(seed)
    return sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def ca_satellite(prn=1, doppler_hz=0.0, delay_chips=0.0, phase_cycles=0.0, seed=1):
    """C/A on L1 with the published G2 delay of the PRN, for cph_synth.satellite_signal."""
    return Satellite(sig=SIG_CA, band=0, code0=0x3FF, code1=ca_prn_g2(prn), doppler_hz=doppler_hz,
                     delay_chips=delay_chips, phase_cycles=phase_cycles, seed=seed)


def l5_satellite(prn=1, doppler_hz=0.0, delay_chips=0.0, phase_cycles=0.0, seed=1):
    """L5 I5 and Q5 of a PRN with a table entry in cph_codes.L5_XB (no secondary codes)."""
    _, xbi = L5_XB[(prn, "I5")]
    _, xbq = L5_XB.get((prn, "Q5"), L5_XB[(prn, "I5")])
    return Satellite(sig=SIG_L5, band=2, code0=0x1FFF, code1=stages_to_word(xbi),
                     code2=stages_to_word(xbq), code_len=10230, short_len=8190, doppler_hz=doppler_hz,
                     delay_chips=delay_chips, phase_cycles=phase_cycles, seed=seed)


def gps_signal(sat, count, cn0_dbhz, sigma, start=0):
    """Complex baseband of one satellite at cn0_dbhz against noise of sigma LSB per component.

    The noise density is N0 = 2 sigma^2 / fs, so the amplitude is sqrt(C/N0 * N0).
    """
    amplitude = np.sqrt(10.0 ** (cn0_dbhz / 10.0) * noise_power(sigma) / SAMPLE_RATE)
    return amplitude * satellite_signal(sat, count, start)


def jammer_amplitude(jn_db, sigma):
    """Amplitude of a tone whose power is jn_db above the noise power in the 40 MHz band."""
    return np.sqrt(10.0 ** (jn_db / 10.0) * noise_power(sigma))


def cw(count, jn_db, freq_hz, sigma, phase=0.0, start=0, on_sample=0):
    """CW at freq_hz from the band center, zero before on_sample."""
    n = np.arange(count, dtype=np.float64) + start
    tone = jammer_amplitude(jn_db, sigma) * np.exp(1j * (2 * np.pi * freq_hz / SAMPLE_RATE * n + phase))
    tone[n < on_sample] = 0.0
    return tone


def swept_cw(count, jn_db, f_low, f_high, rate_hz_per_s, sigma, phase=0.0, start=0):
    """CW swept linearly from f_low to f_high and back (triangle) at rate_hz_per_s.

    The phase is the integral of the frequency, so the sweep is continuous. 1 MHz per ms is 1e9.
    """
    n = np.arange(count, dtype=np.float64) + start
    t = n / SAMPLE_RATE
    span = f_high - f_low
    period = 2.0 * span / rate_hz_per_s
    position = np.mod(t, period)
    rising = position < period / 2
    freq = np.where(rising, f_low + rate_hz_per_s * position, f_high - rate_hz_per_s * (position - period / 2))
    # phase of the triangle in closed form, so it does not depend on where a block starts
    whole = np.floor(t / period)
    cycle_phase = (f_low + f_high) / 2 * period
    rise_phase = f_low * position + 0.5 * rate_hz_per_s * position ** 2
    half = period / 2
    fall_time = position - half
    fall_phase = (f_low * half + 0.5 * rate_hz_per_s * half ** 2
                  + f_high * fall_time - 0.5 * rate_hz_per_s * fall_time ** 2)
    cycles = whole * cycle_phase + np.where(rising, rise_phase, fall_phase)
    tone = jammer_amplitude(jn_db, sigma) * np.exp(1j * (2 * np.pi * cycles + phase))
    return tone, freq


def dme_pulse_times(count, seed, pair_rate=DME_PAIR_RATE, start=0):
    """Sample positions of the first pulse of each pair: a Poisson stream with a dead time.

    The dead time (three pulse widths after the second pulse) keeps pairs from overlapping.
    """
    rng = np.random.default_rng(seed)
    dead = (DME_SPACING_S + 3 * DME_WIDTH_S) * SAMPLE_RATE
    mean_gap = SAMPLE_RATE / pair_rate - dead
    times = []
    position = start + rng.exponential(mean_gap)
    while position < start + count:
        times.append(position)
        position += dead + rng.exponential(mean_gap)
    return np.asarray(times)


def dme_envelope(count, first_pulses, start=0):
    """Peak-normalized envelope of the pulse pairs (Gaussian, 3.5 us at half amplitude, 12 us apart)."""
    n = np.arange(count, dtype=np.float64) + start
    alpha = 4.0 * np.log(2.0) / (DME_WIDTH_S * SAMPLE_RATE) ** 2
    reach = 4.0 * DME_WIDTH_S * SAMPLE_RATE
    envelope = np.zeros(count)
    spacing = DME_SPACING_S * SAMPLE_RATE
    for first in first_pulses:
        for center in (first, first + spacing):
            low = max(int(center - reach) - start, 0)
            high = min(int(center + reach) - start + 1, count)
            if low < high:
                envelope[low:high] += np.exp(-alpha * (n[low:high] - center) ** 2)
    return envelope


def dme_pulses(count, peak_jn_db, sigma, seed, freq_hz=0.0, pair_rate=DME_PAIR_RATE, start=0):
    """Pulse pairs at peak_jn_db over the noise; returns (samples, envelope, first_pulses).

    Each pulse has its own random carrier phase. The envelope is peak-normalized, and first_pulses
    are the sample positions of the first pulse of each pair.
    """
    first = dme_pulse_times(count, seed, pair_rate, start)
    envelope = dme_envelope(count, first, start)
    rng = np.random.default_rng(seed + 1)
    n = np.arange(count, dtype=np.float64) + start
    phase = np.zeros(count)
    spacing = DME_SPACING_S * SAMPLE_RATE
    for center in np.sort(np.concatenate([first, first + spacing])):
        phase[n >= center - spacing / 2] = rng.uniform(0, 2 * np.pi)
    carrier = np.exp(1j * (2 * np.pi * freq_hz / SAMPLE_RATE * n + phase))
    return jammer_amplitude(peak_jn_db, sigma) * envelope * carrier, envelope, first


def quantize(signal, full_scale=FULL_SCALE):
    """12-bit ADC: round to the nearest LSB and clip at full scale; returns int64 (I, Q)."""
    samples_i = np.clip(np.floor(signal.real + 0.5), -full_scale - 1, full_scale).astype(np.int64)
    samples_q = np.clip(np.floor(signal.imag + 0.5), -full_scale - 1, full_scale).astype(np.int64)
    return samples_i, samples_q


def adc_bands(signals):
    """(I, Q) int64 arrays [sample, band] from three complex band signals (None for an idle band)."""
    count = max(len(s) for s in signals if s is not None)
    samples_i = np.zeros((count, 3), dtype=np.int64)
    samples_q = np.zeros((count, 3), dtype=np.int64)
    for band, signal in enumerate(signals):
        if signal is not None:
            samples_i[:, band], samples_q[:, band] = quantize(signal)
    return samples_i, samples_q


def pack_adc(samples_i, samples_q):
    """ADC port words [sample, band]: I in bits 23:12 and Q in bits 11:0."""
    return ((np.asarray(samples_i).astype(np.int64) & 0xFFF) << 12) | (np.asarray(samples_q).astype(np.int64) & 0xFFF)
