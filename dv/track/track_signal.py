import math
from dataclasses import dataclass

import numpy as np

import cph_loopcoef
from cph_chan import ChanConfig
from cph_codes import CA_G2_DELAY, L5_XB, SEC_PERIOD, SIG_CA, SIG_L2C, SIG_L5, ca_g2_init, stages_to_word

FCW_SCALE = 2.0**32
NOISE_GAIN = 2.5
NH10 = 0x2B0
NH20 = 0x72B20

# chips per carrier cycle, as in the aiding coefficient
AID_RATIO = {sig: cph_loopcoef.CHIP_RATE[sig] / cph_loopcoef.CARRIER[sig] for sig in (SIG_CA, SIG_L2C, SIG_L5)}


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & (1 << 31) else value


@dataclass
class Emitter:
    """One satellite on a shortened time scale, in samples and cycles per sample."""

    cfg: ChanConfig
    code_fcw: int
    delay: float
    doppler: float
    rate: float = 0.0
    phase: float = 0.0
    cn0_dbhz: float = 70.0
    symbol_epochs: int = 20
    sec_offset: int = 0
    seed: int = 1

    @property
    def epoch_chips(self):
        return self.cfg.primary().epoch_len

    def carrier(self, n):
        n = np.asarray(n, dtype=np.float64)
        return self.phase + self.doppler * n + 0.5 * self.rate * n * n

    def carrier_fcw(self, n):
        return (self.doppler + self.rate * n) * FCW_SCALE

    def code(self, n):
        n = np.asarray(n, dtype=np.float64)
        drift = self.doppler * n + 0.5 * self.rate * n * n
        return self.delay + self.code_fcw / FCW_SCALE * n + AID_RATIO[self.cfg.sig] * drift

    def data_bits(self, count):
        """Signs of the data bits that the first count samples carry, by symbol index."""
        last_epoch = int(np.floor(float(self.code(count - 1)))) // self.epoch_chips
        rng = np.random.default_rng(self.seed)
        return 1.0 - 2.0 * rng.integers(0, 2, size=(last_epoch + self.sec_offset) // self.symbol_epochs + 1)

    def baseband(self, count):
        n = np.arange(count, dtype=np.int64)
        position = self.code(n)
        chip = np.floor(position).astype(np.int64)
        epoch = chip // self.epoch_chips
        sec = (epoch + self.sec_offset) % SEC_PERIOD
        data, data_en, pilot, _ = self.cfg.primary().chips(chip)
        data_pm = 1.0 - 2.0 * (data ^ ((self.cfg.nh_data >> sec) & 1))
        pilot_pm = 1.0 - 2.0 * (pilot ^ ((self.cfg.nh_pilot >> sec) & 1))
        symbols = (epoch + self.sec_offset) // self.symbol_epochs
        data_pm = data_pm * self.data_bits(count)[symbols]
        if self.cfg.sig == SIG_CA:
            signal = data_pm.astype(np.complex128)
        elif self.cfg.sig == SIG_L5:
            signal = (data_pm + 1j * pilot_pm) / np.sqrt(2.0)
        else:
            signal = np.where(data_en, data_pm, pilot_pm).astype(np.complex128)
        return signal * np.exp(2j * np.pi * self.carrier(n))


def synthesize(emitters, count, seed=0):
    """4-bit samples [sample, band], one emitter per band at most, in unit-variance noise."""
    rng = np.random.default_rng(seed)
    samples_i = np.zeros((count, 3), dtype=np.int8)
    samples_q = np.zeros((count, 3), dtype=np.int8)
    for band in range(3):
        signal = rng.standard_normal(count) + 1j * rng.standard_normal(count)
        for emitter in emitters:
            if emitter.cfg.band == band:
                amplitude = np.sqrt(10 ** (emitter.cn0_dbhz / 10.0) * 2.0 / cph_loopcoef.SAMPLE_RATE)
                signal = signal + amplitude * emitter.baseband(count)
        samples_i[:, band] = np.clip(np.floor(signal.real * NOISE_GAIN + 0.5), -8, 7)
        samples_q[:, band] = np.clip(np.floor(signal.imag * NOISE_GAIN + 0.5), -8, 7)
    return samples_i, samples_q


def ca_config(prn, code_len, code_fcw, carr_fcw, band=0):
    return ChanConfig(SIG_CA, band, 0x3FF, ca_g2_init(CA_G2_DELAY[prn]), 0, code_len, code_len, 0, 0,
                      1 << 31, carr_fcw & 0xFFFFFFFF, code_fcw)


def l5_config(prn, code_len, short_len, code_fcw, carr_fcw, nh=True, band=2):
    xbi = stages_to_word(L5_XB[(prn, "I5")][1])
    xbq = stages_to_word(L5_XB[(prn, "Q5")][1])
    nh_data = NH10 | NH10 << 10 if nh else 0
    nh_pilot = NH20 if nh else 0
    return ChanConfig(SIG_L5, band, 0x1FFF, xbi, xbq, code_len, short_len, nh_data, nh_pilot,
                      1 << 31, carr_fcw & 0xFFFFFFFF, code_fcw)


def l2c_config(cm, cl, code_fcw, carr_fcw, band=1):
    return ChanConfig(SIG_L2C, band, cm, cl, 0, 767250, 10230, 0, 0, 1 << 31, carr_fcw & 0xFFFFFFFF,
                      code_fcw)


@dataclass
class Handover:
    """STEER that lands at the first epoch sample after an OPEN at sample 0."""

    epoch_sample: int
    carr_fcw: int
    code_fcw: int
    slew: float


def first_epoch(cfg):
    return math.ceil(cfg.primary().epoch_len * (1 << 32) / cfg.code_fcw)


def plan_handover(emitter, cfg, phase_error=0.0, code_error=0.0, at=None, wrap=True):
    """Set the emitter's initial phase so that the steered carrier starts phase_error cycles
    behind the signal, and return the STEER that lines up the code."""
    epoch = first_epoch(cfg)
    at = epoch if at is None else at
    carr = int(round(emitter.carrier_fcw(at)))
    code = emitter.code_fcw + int(round(AID_RATIO[cfg.sig] * carr))
    local_phase = (epoch * signed32(cfg.carr_fcw)) / FCW_SCALE
    emitter.phase = 0.0
    emitter.phase = local_phase + phase_error - float(emitter.carrier(epoch))
    slew = float(emitter.code(epoch)) - epoch * cfg.code_fcw / FCW_SCALE + code_error
    if wrap:
        period = cfg.code_len
        slew = (slew + period / 2) % period - period / 2
    return Handover(epoch, carr & 0xFFFFFFFF, code & 0xFFFFFFFF, slew)


def loop_words(sig, samples, pll_bt=0.015, fll_bt=0.005, dll_bt=0.01, base=None, **ctrl):
    """LOOP_CTRL and LOOP_COEF0..7 for updates of the given length in samples. The loop
    products B T are those of a 15 Hz PLL, a 5 Hz FLL and a 10 Hz DLL at 1 ms."""
    coh_ms = samples / cph_loopcoef.EPOCH_SAMPLES
    period = coh_ms * 1e-3
    gains = cph_loopcoef.design(pll_bt / period, fll_bt / period, dll_bt / period, coh_ms)
    coefs = cph_loopcoef.coefficients(gains, sig)
    if base is not None:
        coefs[7] = base & 0xFFFFFFFF
    ctrl.setdefault("dll_shift", gains["dll_shift"])
    ctrl_word = cph_loopcoef.ctrl_word(sig=sig, coh_ms=1, **ctrl)
    return ctrl_word, coefs
