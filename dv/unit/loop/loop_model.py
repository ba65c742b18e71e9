"""Floating-point models of the loops and of the C/N0 estimator, written from doc/loops.rst."""

import math

import numpy as np

import cph_loopcoef as lc

FCW = 2.0 ** 32
PERIOD = 1e-3


def triangle(x):
    return max(0.0, 1.0 - abs(x))


def sinc(x):
    if abs(x) < 1e-9:
        return 1.0
    return math.sin(math.pi * x) / (math.pi * x)


def to_sum(x):
    """Correlator sum as the testbench rounds it, half away from zero."""
    return float(math.floor(x + 0.5) if x >= 0.0 else math.ceil(x - 0.5))


def fcw_hz(word):
    return word * lc.SAMPLE_RATE / FCW


class Channel:
    """One noise-free C/A channel of the testbench correlator model at 1 ms dumps."""

    def __init__(self, amplitude, doppler, truth, sig=lc.SIG_CA):
        self.amplitude = amplitude
        self.chip_rate = lc.CHIP_RATE[sig]
        self.carrier = lc.CARRIER[sig]
        self.freq = truth
        self.phase = 0.0
        self.code = 0.0
        self.carr_fcw = float(math.floor(doppler * FCW / lc.SAMPLE_RATE + 0.5)
                              if doppler >= 0 else math.ceil(doppler * FCW / lc.SAMPLE_RATE - 0.5))
        self.code_fcw = float(math.floor(self.chip_rate * (1.0 + doppler / self.carrier) * FCW
                                         / lc.SAMPLE_RATE + 0.5))

    def epoch(self):
        """Integer early, prompt and late sums of one epoch and the mean code error."""
        df = self.freq - fcw_hz(self.carr_fcw)
        amp = self.amplitude * sinc(df * PERIOD)
        mean_phase = self.phase + df * PERIOD / 2.0
        rate = self.chip_rate * (1.0 + self.freq / self.carrier)
        tau = self.code + (rate - self.code_fcw * lc.SAMPLE_RATE / FCW) * PERIOD / 2.0
        re = amp * math.cos(2.0 * math.pi * mean_phase)
        im = amp * math.sin(2.0 * math.pi * mean_phase)
        sums = [(to_sum(re * shape), to_sum(im * shape))
                for shape in (triangle(0.5 - tau), triangle(tau), triangle(0.5 + tau))]
        self.phase += df * PERIOD
        self.code += (rate - self.code_fcw * lc.SAMPLE_RATE / FCW) * PERIOD
        return sums, tau


class FloatLoop:
    """The loops of one C/A channel at 1 ms with every quantity in floating point. No product,
    quotient or FCW is rounded."""

    def __init__(self, ctrl, coefs):
        self.c = [lc.decode(word) for word in coefs[:7]]
        self.base = float(coefs[7])
        self.sum_shift = (ctrl >> 8) & 0xF
        self.block = 1 << min(7, (ctrl >> 12) & 0xF)
        self.smooth = 2.0 ** -((ctrl >> 16) & 0xF)
        self.int_shift = (ctrl >> 20) & 0xF
        self.keep_fll = (ctrl >> 3) & 1
        self.seeded = False

    def seed(self, prompt, carr_next, code_next):
        i, q = prompt
        self.acc = 0.0
        self.freq = carr_next * 2.0 ** lc.FREQ_FRAC
        self.off = ((code_next - self.base) * 2.0 ** lc.FREQ_FRAC
                    - self.c[6] * carr_next / 2.0 ** lc.AID_SHIFT)
        self.amp = math.hypot(i, q) / 2.0 ** self.sum_shift
        self.quad = self.amp / 2.0
        self.power = (i * i + q * q) / 4.0 ** self.sum_shift
        self.angle = math.atan2(q, i) / (2.0 * math.pi)
        self.noise = 0.0
        self.sum_amp = 0.0
        self.sum_power = 0.0
        self.count = 0
        self.lock = False
        self.fll_on = True
        self.seeded = True
        return carr_next, code_next

    def update(self, sums):
        scale = 2.0 ** -self.sum_shift
        (ei, eq), (i, q), (li, lq) = [(a * scale, b * scale) for a, b in sums]
        early = ei * ei + eq * eq
        late = li * li + lq * lq
        power = i * i + q * q

        # smoothing, discriminators and lock
        self.amp += (abs(i) - self.amp) * self.smooth
        self.quad += (abs(q) - self.quad) * self.smooth
        self.power += (power - self.power) * self.smooth
        phase_err = q * math.copysign(1.0, i) / self.amp * 2.0 ** lc.PHASE_FRAC
        den = max(self.power - self.noise, self.power / 16.0)
        dll_err = (early - late) / den * 2.0 ** lc.DLL_FRAC
        if self.lock:
            self.lock = not self.amp < self.quad
        else:
            self.lock = self.amp > 2.0 * self.quad
        self.fll_on = self.keep_fll or not self.lock
        angle = math.atan2(q, i) / (2.0 * math.pi)
        turn = (angle - self.angle + 0.25) % 0.5 - 0.25
        self.angle = angle
        freq_err = turn * 2.0 ** lc.FLL_FRAC if self.fll_on else 0.0

        # C/N0 block
        self.sum_amp += abs(i)
        self.sum_power += power / self.block
        self.count += 1
        if self.count == self.block:
            signal = (self.sum_amp / self.block) ** 2
            self.noise = max(self.sum_power - signal, 0.0)
            self.sum_amp = self.sum_power = 0.0
            self.count = 0

        # filters
        c = self.c
        self.acc += c[0] * phase_err + c[3] * freq_err
        self.freq += self.acc / 2.0 ** (lc.ACC_FRAC - lc.FREQ_FRAC) + c[1] * phase_err + c[4] * freq_err
        carr = (self.freq + c[2] * phase_err) / 2.0 ** lc.FREQ_FRAC
        if self.int_shift:
            self.off += c[5] * dll_err / 2.0 ** self.int_shift
        aid = carr / 2.0 ** lc.AID_SHIFT
        code = self.base + (self.off + c[6] * aid + c[5] * dll_err) / 2.0 ** lc.FREQ_FRAC
        return carr, code


def float_code_error(ctrl, coefs, amplitude, doppler, truth, epochs, settle):
    """Mean code error over epochs settle + 1 to epochs of the floating-point loop closed around
    the testbench correlator. The correlator takes whole FCWs, so the posts are rounded with
    error feedback, and each lands at the next dump epoch."""
    channel = Channel(amplitude, doppler, truth)
    loop = FloatLoop(ctrl, coefs)
    pending = None
    carr_rem = code_rem = 0.0
    taus = np.zeros(epochs)
    for k in range(epochs):
        sums, taus[k] = channel.epoch()
        if pending is not None:
            channel.carr_fcw, channel.code_fcw = pending
        if not loop.seeded:
            pending = loop.seed(sums[1], channel.carr_fcw, channel.code_fcw)
            continue
        carr, code = loop.update(sums)
        carr_post = math.floor(carr + carr_rem + 0.5)
        code_post = math.floor(code + code_rem + 0.5)
        carr_rem += carr - carr_post
        code_rem += code - code_post
        pending = (float(carr_post), float(code_post))
    return float(taus[settle:].mean())


def cn0_estimate(prompts, period):
    """C/N0 in dB-Hz of one block of scaled prompt sums (complex) by the moment estimator."""
    prompts = np.asarray(prompts)
    signal = np.mean(np.abs(prompts.real)) ** 2
    noise = np.mean(np.abs(prompts) ** 2) - signal
    if noise <= 0.0 or signal <= 0.0:
        return math.inf
    return 10.0 * math.log10(signal / (noise * period))
