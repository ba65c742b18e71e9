from dataclasses import dataclass

import numpy as np

from cph_codes import SEC_PERIOD, SIG_CA, SIG_L2C, SIG_L5, PrimaryCode

SAMPLE_RATE = 40.0e6
CARRIER_HZ = (1575.42e6, 1227.60e6, 1176.45e6)
CHIP_RATE = {SIG_CA: 1.023e6, SIG_L2C: 1.023e6, SIG_L5: 10.23e6}
DATA_RATE = {SIG_CA: 50.0, SIG_L2C: 50.0, SIG_L5: 100.0}


@dataclass
class Satellite:
    sig: int
    band: int
    code0: int
    code1: int
    code2: int = 0
    code_len: int = 1023
    short_len: int = 1023
    nh_data: int = 0
    nh_pilot: int = 0
    delay_chips: float = 0.0
    doppler_hz: float = 0.0
    doppler_rate: float = 0.0
    phase_cycles: float = 0.0
    cn0_dbhz: float = 45.0
    seed: int = 1

    def primary(self):
        return PrimaryCode(self.sig, self.code0, self.code1, self.code2, self.code_len, self.short_len)


def code_fcw(sig, band, doppler_hz=0.0):
    rate = CHIP_RATE[sig] * (1.0 + doppler_hz / CARRIER_HZ[band])
    return int(round(rate / SAMPLE_RATE * 2**32)) & 0xFFFFFFFF


def carr_fcw(doppler_hz):
    return int(round(doppler_hz / SAMPLE_RATE * 2**32)) & 0xFFFFFFFF


def satellite_signal(sat, count, start=0):
    """Complex baseband of one satellite, unit noise density scale applied by the caller."""
    t = (np.arange(count, dtype=np.float64) + start) / SAMPLE_RATE
    code = sat.primary()
    scale = 1.0 + (sat.doppler_hz + 0.5 * sat.doppler_rate * t) / CARRIER_HZ[sat.band]
    chip_pos = sat.delay_chips + CHIP_RATE[sat.sig] * t * scale
    chip_index = np.floor(chip_pos).astype(np.int64)
    if chip_index.min() < 0:
        chip_index = chip_index - (chip_index.min() // code.epoch_len) * code.epoch_len
    epoch = chip_index // code.epoch_len
    sec = epoch % SEC_PERIOD
    data, data_en, pilot, pilot_en = code.chips(chip_index)
    data_pm = 1.0 - 2.0 * (data ^ ((sat.nh_data >> sec) & 1))
    pilot_pm = 1.0 - 2.0 * (pilot ^ ((sat.nh_pilot >> sec) & 1))

    rng = np.random.default_rng(sat.seed)
    symbols_per_epoch = 20 if sat.sig == SIG_CA else 1
    bits = 1.0 - 2.0 * rng.integers(0, 2, size=int(epoch.max()) // symbols_per_epoch + 2)
    data_pm = data_pm * bits[epoch // symbols_per_epoch]

    phase = 2 * np.pi * (sat.phase_cycles + sat.doppler_hz * t + 0.5 * sat.doppler_rate * t * t)
    carrier = np.exp(1j * phase)
    if sat.sig == SIG_CA:
        baseband = data_pm.astype(np.complex128)
    elif sat.sig == SIG_L5:
        baseband = (data_pm + 1j * pilot_pm) / np.sqrt(2.0)
    else:
        baseband = np.where(data_en, data_pm, pilot_pm).astype(np.complex128)
    return baseband * carrier


def synthesize(satellites, count, seed=0, gain=2.5, start=0):
    """4-bit I and Q arrays [sample, band] of the given satellites in unit-variance noise."""
    rng = np.random.default_rng(seed)
    samples_i = np.zeros((count, 3), dtype=np.int8)
    samples_q = np.zeros((count, 3), dtype=np.int8)
    for band in range(3):
        noise = rng.standard_normal(count) + 1j * rng.standard_normal(count)
        signal = noise
        for sat in satellites:
            if sat.band != band:
                continue
            # unit noise variance per component gives N0 = 2 / fs
            amplitude = np.sqrt(10 ** (sat.cn0_dbhz / 10.0) * 2.0 / SAMPLE_RATE)
            signal = signal + amplitude * satellite_signal(sat, count, start)
        samples_i[:, band] = np.clip(np.floor(signal.real * gain + 0.5), -8, 7)
        samples_q[:, band] = np.clip(np.floor(signal.imag * gain + 0.5), -8, 7)
    return samples_i, samples_q


def random_samples(count, seed=0):
    rng = np.random.default_rng(seed)
    return (rng.integers(-8, 8, size=(count, 3)).astype(np.int8),
            rng.integers(-8, 8, size=(count, 3)).astype(np.int8))


def pack_words(samples_i, samples_q):
    """One 24-bit word per sample: L5 byte on top, L1 byte at the bottom."""
    byte = ((samples_i.astype(np.int64) & 0xF) << 4) | (samples_q.astype(np.int64) & 0xF)
    return byte[:, 0] | (byte[:, 1] << 8) | (byte[:, 2] << 16)


def write_memh(path, samples_i, samples_q):
    words = pack_words(samples_i, samples_q)
    with open(path, "w") as handle:
        handle.write("\n".join(f"{w:06x}" for w in words))
        handle.write("\n")
