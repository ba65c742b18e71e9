"""Loop configuration words for the LOOPS command (loop_cfg_t)."""

import functools
import math

import numpy as np

SAMPLE_RATE = 40.0e6
EPOCH_SAMPLES = 40000

SIG_CA = 0
SIG_L2C = 1
SIG_L5 = 2

CHIP_RATE = {SIG_CA: 1.023e6, SIG_L2C: 1.023e6, SIG_L5: 10.23e6}
CARRIER = {SIG_CA: 1575.42e6, SIG_L2C: 1227.60e6, SIG_L5: 1176.45e6}

COH_CODES = {1: 0, 2: 1, 4: 2, 5: 3, 10: 4, 20: 5}

# pre-long factors in the spare bits [31:21] of coefficients 0 to 6, unsigned in 2^-8
FACTOR_LSB = 21
FACTOR_BITS = 11
FACTOR_FRAC = 8
# power n of 1/L^n of the products of c0 to c5 and of the DLL integrator (held in coefficient 6)
FACTOR_POWERS = (2, 1, 0, 1, 0, 0, 1)

# fractional bits, as in cph_loop_pkg
PHASE_FRAC = 14
DLL_FRAC = 15
FREQ_FRAC = 8
ACC_FRAC = 16
FLL_FRAC = 16
AID_SHIFT = 6

# Kaplan third-order PLL and second-order FLL shapes
PLL_A3 = 1.1
PLL_B3 = 2.4
PLL_W0_PER_BN = 1.0 / 0.7845
FLL_A2 = 1.414
FLL_W0_PER_BN = 1.0 / 0.53


def encode(value):
    """Signed 16-bit mantissa in [15:0], right shift in [20:16]."""
    if value == 0:
        return 0
    shift = 0
    while shift < 31 and abs(round(value * 2 ** (shift + 1))) <= 32767:
        shift += 1
    mant = int(round(value * 2 ** shift))
    if abs(mant) > 32767:
        raise ValueError(f"coefficient {value} out of range")
    return (shift << 16) | (mant & 0xFFFF)


def decode(word):
    mant = word & 0xFFFF
    if mant & 0x8000:
        mant -= 0x10000
    return mant / 2 ** ((word >> 16) & 0x1F)


def loop_response(filt, length):
    """Impulse response from discriminator noise to the interval-average
    NCO phase. filt(e) returns the output for this update; the output is in
    effect two intervals later, and the NCO phase is averaged over each
    interval."""
    freq = np.zeros(length + 3)
    phase = 0.0
    h = np.zeros(length)
    for k in range(length):
        avg = phase + freq[k] / 2
        h[k] = avg
        err = (1.0 if k == 0 else 0.0) - avg
        freq[k + 2] = filt(err)
        phase += freq[k]
    return -h


def noise_bandwidth(filt_factory, period, length):
    # the bisection also tries unstable loops, whose response overflows
    with np.errstate(over="ignore", invalid="ignore"):
        h = loop_response(filt_factory(), length)
        return float(np.sum(h * h)) / (2.0 * period)


def pll_filter(c0, c1, c2):
    state = {"acc": 0.0, "freq": 0.0}

    def step(err):
        state["acc"] += c0 * err
        state["freq"] += state["acc"] + c1 * err
        return state["freq"] + c2 * err

    return step


def dll_filter(c5, integral=0.0):
    state = {"off": 0.0}

    def step(err):
        state["off"] += integral * err
        return state["off"] + c5 * err

    return step


def dll_shift(dll_bn, period):
    """Default DLL integrator shift, which puts the integrator zero near a quarter of the loop gain."""
    return min(15, max(1, round(math.log2(1.0 / (dll_bn * period)))))


def dll_length(c5, shift):
    """Impulse response length that covers the slow mode of the integrator as well."""
    return int(1000 + 10.0 / max(c5, 1e-6) + (8 << shift if shift else 0))


def fll_bandwidth(f3, f4, period, length):
    """Noise bandwidth of the FLL alone, from frequency-discriminator noise
    to the NCO frequency, with the same delay. The discriminator sees the
    mean frequency of two successive intervals."""
    out = np.zeros(length + 3)
    acc = 0.0
    freq = 0.0
    h = np.zeros(length)
    for k in range(length):
        seen = (out[k] + out[k - 1]) / 2 if k else out[k] / 2
        h[k] = seen
        err = (1.0 if k == 0 else 0.0) - seen
        acc += f3 * err
        freq += acc + f4 * err
        out[k + 2] = freq
    return float(np.sum(h * h)) / (2.0 * period)


def solve(target, realized, lo=1e-3, hi=4.0):
    """Scale factor on w0 at which the realized bandwidth equals target."""
    for _ in range(40):
        mid = math.sqrt(lo * hi)
        if realized(mid) < target:
            lo = mid
        else:
            hi = mid
    return math.sqrt(lo * hi)


def pll_gains(bn, period, scale=1.0):
    w0 = bn * PLL_W0_PER_BN * scale
    return (w0 * period) ** 3, PLL_A3 * (w0 * period) ** 2, PLL_B3 * w0 * period


def fll_gains(bn, period, scale=1.0):
    w0 = bn * FLL_W0_PER_BN * scale
    return (w0 * period) ** 2, FLL_A2 * w0 * period


@functools.lru_cache(maxsize=64)
def design(pll_bn, fll_bn, dll_bn, coh_ms, spacing=1.0, shift=None):
    """Gains in cycles (carrier) and chips (code) per interval, solved so
    that the realized noise bandwidth of the delayed z-domain loop is the
    requested one. shift is the DLL integrator shift, None for the default
    and 0 for a first-order DLL."""
    period = coh_ms * 1e-3

    def pll_bw(scale):
        c0, c1, c2 = pll_gains(pll_bn, period, scale)
        return noise_bandwidth(lambda: pll_filter(c0, c1, c2), period, 4000)

    pll_scale = solve(pll_bn, pll_bw)
    c0, c1, c2 = pll_gains(pll_bn, period, pll_scale)

    f3 = f4 = 0.0
    if fll_bn:
        fll_scale = solve(fll_bn, lambda s: fll_bandwidth(*fll_gains(fll_bn, period, s), period, 4000))
        f3, f4 = fll_gains(fll_bn, period, fll_scale)

    if shift is None:
        shift = dll_shift(dll_bn, period)
    step = 2.0 ** -shift if shift else 0.0
    length = dll_length(4.0 * dll_bn * period, shift)

    def dll_bw(scale):
        c5 = 4.0 * dll_bn * period * scale
        return noise_bandwidth(lambda: dll_filter(c5, c5 * step), period, length)

    dll_scale = solve(dll_bn, dll_bw)
    c5 = 4.0 * dll_bn * period * dll_scale
    return {"pll": (c0, c1, c2), "fll": (f3, f4), "dll": c5, "dll_integral": c5 * step,
            "dll_shift": shift, "period": period, "spacing": spacing}


def coefficients(gains, sig=SIG_CA):
    """The eight loop_cfg_t coefficient words."""
    period = gains["period"]
    samples = EPOCH_SAMPLES * period / 1e-3
    fcw_per_cycle = 2.0 ** 32 / samples
    c0, c1, c2 = gains["pll"]
    f3, f4 = gains["fll"]
    half = gains["spacing"] / 2.0
    slope = 4.0 * (1.0 - half)
    phase_unit = 2.0 * math.pi * 2 ** PHASE_FRAC
    words = [
        encode(c0 * fcw_per_cycle * 2 ** ACC_FRAC / phase_unit),
        encode(c1 * fcw_per_cycle * 2 ** FREQ_FRAC / phase_unit),
        encode(c2 * fcw_per_cycle * 2 ** FREQ_FRAC / phase_unit),
        encode(f3 * fcw_per_cycle * 2 ** ACC_FRAC / 2 ** FLL_FRAC),
        encode(f4 * fcw_per_cycle * 2 ** FREQ_FRAC / 2 ** FLL_FRAC),
        encode(gains["dll"] * fcw_per_cycle * 2 ** FREQ_FRAC / (slope * 2 ** DLL_FRAC)),
        encode(CHIP_RATE[sig] / CARRIER[sig] * 2 ** (FREQ_FRAC + AID_SHIFT)),
        int(round(CHIP_RATE[sig] / SAMPLE_RATE * 2 ** 32)) & 0xFFFFFFFF,
    ]
    return words


def ctrl_word(enable=True, sig=SIG_CA, keep_fll=False, sync=False, coh_ms=1, sum_shift=None,
              block_shift=7, smooth_shift=6, dll_shift=0, lock_cn0=28):
    if sum_shift is None:
        sum_shift = 1 + math.ceil(math.log2(coh_ms))
    return ((1 if enable else 0)
            | (sig & 3) << 1
            | (1 if keep_fll else 0) << 3
            | (1 if sync else 0) << 4
            | COH_CODES[coh_ms] << 5
            | (sum_shift & 0xF) << 8
            | (block_shift & 0xF) << 12
            | (smooth_shift & 0xF) << 16
            | (dll_shift & 0xF) << 20
            | (lock_cn0 & 0xFF) << 24)


def loops(pll_bn, fll_bn, dll_bn, coh_ms=1, sig=SIG_CA, spacing=1.0, dll_shift=None, **ctrl):
    """(ctrl, [coef0..coef7]) for cph.loops(ch, pll_bn, fll_bn, dll_bn, coh_ms). dll_shift is
    the DLL integrator shift, None for the default and 0 for a first-order DLL. Above 1 ms the
    coefficients carry the pre-long factors that keep the programmed bandwidths at 1 ms."""
    gains = design(pll_bn, fll_bn, dll_bn, coh_ms, spacing, dll_shift)
    word = ctrl_word(sig=sig, coh_ms=coh_ms, dll_shift=gains["dll_shift"], **ctrl)
    coefs = coefficients(gains, sig)
    if coh_ms > 1:
        fields = prelong_fields(word, tuple(coefs), pll_bn, fll_bn, dll_bn, spacing)
        for k, field in enumerate(fields):
            coefs[k] |= field << FACTOR_LSB
    return word, coefs


def inverse_shift(coh_ms):
    """Power of two of 1 / L that the loops take by a shift, the rest (0.8) being a factor."""
    return {1: 0, 2: 1, 4: 2, 5: 2, 10: 3, 20: 4}[coh_ms]


def coh_length(ctrl):
    return next(ms for ms, code in COH_CODES.items() if code == (ctrl >> 5) & 7)


def scaled_gains(ctrl, coefs, ratios, spacing=1.0):
    """Gains of the 1 ms loop before the long length when the prototype frequencies of the PLL,
    FLL and DLL are multiplied by the given ratios, before the factors are quantized."""
    length = coh_length(ctrl)
    pll, fll, dll = ratios
    gains = word_gains(ctrl, coefs, 1, spacing)
    c0, c1, c2 = gains["pll"]
    f3, f4 = gains["fll"]
    gains["pll"] = (c0 * pll ** 3 / length ** 2, c1 * pll ** 2 / length, c2 * pll)
    gains["fll"] = (f3 * fll ** 2 / length, f4 * fll)
    gains["dll"] *= dll
    gains["dll_integral"] *= dll / length
    return gains


@functools.lru_cache(maxsize=64)
def prelong_fields(ctrl, coefs, pll_bn, fll_bn, dll_bn, spacing=1.0):
    """The seven pre-long factor fields. Each loop's prototype frequency at 1 ms is solved so that
    the z-domain loop of the scaled words realizes the programmed bandwidth, since the correction
    for the delay of the long interval is larger than the one the 1 ms loop needs."""
    length = coh_length(ctrl)
    base = word_gains(ctrl, list(coefs), 1, spacing)

    def pll_bw(ratio):
        gains = scaled_gains(ctrl, list(coefs), (ratio, 1.0, 1.0), spacing)
        return noise_bandwidth(lambda: pll_filter(*gains["pll"]), 1e-3, 4000)

    def fll_bw(ratio):
        gains = scaled_gains(ctrl, list(coefs), (1.0, ratio, 1.0), spacing)
        return fll_bandwidth(*gains["fll"], 1e-3, 4000)

    def dll_bw(ratio):
        gains = scaled_gains(ctrl, list(coefs), (1.0, 1.0, ratio), spacing)
        return noise_bandwidth(lambda: dll_filter(gains["dll"], gains["dll_integral"]), 1e-3,
                               dll_length(gains["dll"], base["dll_shift"]))

    pll = solve(pll_bn, pll_bw, 0.25, 4.0)
    fll = solve(fll_bn, fll_bw, 0.25, 4.0) if base["fll"][0] else 1.0
    dll = solve(dll_bn, dll_bw, 0.25, 4.0)
    ratio_powers = (pll ** 3, pll ** 2, pll, fll ** 2, fll, dll, dll)
    shift = inverse_shift(length)
    fields = []
    for ratio, power in zip(ratio_powers, FACTOR_POWERS):
        field = round(ratio * 2.0 ** (power * shift) / length ** power * 2 ** FACTOR_FRAC)
        if not 0 < field < 1 << FACTOR_BITS:
            raise ValueError(f"pre-long factor {field / 2 ** FACTOR_FRAC} out of range")
        fields.append(field)
    return tuple(fields)


def pack_cfg(ctrl, coefs):
    """loop_cfg_t as one integer: ctrl in the top word, coef[7] next, coef[0] lowest."""
    value = ctrl & 0xFFFFFFFF
    for k in reversed(range(8)):
        value = (value << 32) | (coefs[k] & 0xFFFFFFFF)
    return value


def word_gains(ctrl, coefs, coh_ms=1, spacing=1.0):
    """Per-update gains (as design() returns them) of quantized words applied at coh_ms."""
    samples = EPOCH_SAMPLES * coh_ms
    fcw_per_cycle = 2.0 ** 32 / samples
    phase_unit = 2.0 * math.pi * 2 ** PHASE_FRAC
    c0 = decode(coefs[0]) * phase_unit / (fcw_per_cycle * 2 ** ACC_FRAC)
    c1 = decode(coefs[1]) * phase_unit / (fcw_per_cycle * 2 ** FREQ_FRAC)
    c2 = decode(coefs[2]) * phase_unit / (fcw_per_cycle * 2 ** FREQ_FRAC)
    f3 = decode(coefs[3]) * 2 ** FLL_FRAC / (fcw_per_cycle * 2 ** ACC_FRAC)
    f4 = decode(coefs[4]) * 2 ** FLL_FRAC / (fcw_per_cycle * 2 ** FREQ_FRAC)
    slope = 4.0 * (1.0 - spacing / 2.0)
    c5 = decode(coefs[5]) * slope * 2 ** DLL_FRAC / (fcw_per_cycle * 2 ** FREQ_FRAC)
    shift = (ctrl >> 20) & 0xF
    return {"pll": (c0, c1, c2), "fll": (f3, f4), "dll": c5,
            "dll_integral": c5 * 2.0 ** -shift if shift else 0.0, "dll_shift": shift,
            "period": coh_ms * 1e-3, "spacing": spacing}


def presync_gains(ctrl, coefs, spacing=1.0):
    """Per-update gains of the 1 ms loop that runs until the long coherent length is posted.
    Each product takes its pre-long factor, or 1 / L^n where the factor field is zero: 1 / L^2
    (c0 e), 1 / L (c1 e, c3 f and the DLL integrator) and 1 (the rest)."""
    length = coh_length(ctrl)
    shift = inverse_shift(length)
    factors = []
    for k, power in enumerate(FACTOR_POWERS):
        field = (coefs[k] >> FACTOR_LSB) & ((1 << FACTOR_BITS) - 1)
        if field:
            factors.append(field / 2 ** FACTOR_FRAC / 2.0 ** (power * shift))
        else:
            factors.append(1.0 / length ** power)
    gains = word_gains(ctrl, coefs, 1, spacing)
    c0, c1, c2 = gains["pll"]
    f3, f4 = gains["fll"]
    gains["pll"] = (c0 * factors[0], c1 * factors[1], c2 * factors[2])
    gains["fll"] = (f3 * factors[3], f4 * factors[4])
    gains["dll"] *= factors[5]
    gains["dll_integral"] *= factors[6]
    return gains


def realized(ctrl, coefs, coh_ms=1, spacing=1.0, gains=None):
    """Noise bandwidths (PLL, FLL, DLL) of the quantized words, or of the given per-update gains."""
    if gains is None:
        gains = word_gains(ctrl, coefs, coh_ms, spacing)
    period = gains["period"]
    c0, c1, c2 = gains["pll"]
    f3, f4 = gains["fll"]
    c5 = gains["dll"]
    integral = gains["dll_integral"]
    pll = noise_bandwidth(lambda: pll_filter(c0, c1, c2), period, 4000)
    fll = fll_bandwidth(f3, f4, period, 4000) if f3 else 0.0
    dll = noise_bandwidth(lambda: dll_filter(c5, integral), period,
                          dll_length(c5, gains["dll_shift"]))
    return pll, fll, dll


def open_loop(loop, gains):
    """Numerator and denominator of the open loop G(z) in powers of z^-1: the filter, two
    intervals of delay and the interval average of the NCO (PLL and DLL) or of the two
    frequencies the discriminator compares (FLL)."""
    integrator = np.array([1.0, -1.0])
    delay_average = np.array([0.0, 0.0, 0.5, 0.5])
    if loop == "pll":
        c0, c1, c2 = gains["pll"]
        square = np.convolve(integrator, integrator)
        filt = c2 * square + np.pad(c1 * integrator, (0, 1)) + np.pad([c0], (0, 2))
        return np.convolve(filt, delay_average), np.convolve(square, integrator)
    if loop == "fll":
        f3, f4 = gains["fll"]
        square = np.convolve(integrator, integrator)
        filt = np.pad(f4 * integrator, (0, 1)) + np.pad([f3], (0, 2))
        return np.convolve(filt, delay_average), square
    c5 = gains["dll"]
    if not gains["dll_integral"]:
        return c5 * delay_average, integrator
    filt = c5 * integrator + np.pad([gains["dll_integral"]], (0, 1))
    return np.convolve(filt, delay_average), np.convolve(integrator, integrator)


def closed_loop_radius(num, den, gain):
    """Largest pole magnitude of 1 + gain G(z)."""
    size = max(len(num), len(den))
    poly = np.pad(den, (0, size - len(den))) + gain * np.pad(num, (0, size - len(num)))
    poly = np.trim_zeros(poly, "b")
    return float(np.max(np.abs(np.roots(poly))))


def closed_loop_bandwidth(loop, gains, length=None):
    """One-sided noise bandwidth of H = G / (1 + G) from its impulse response, in hertz."""
    if length is None:
        length = dll_length(gains["dll"], gains["dll_shift"]) if loop == "dll" else 4000
    num, den = open_loop(loop, gains)
    size = max(len(num), len(den))
    num = np.pad(num, (0, size - len(num)))
    den = np.pad(den, (0, size - len(den))) + num
    h = np.zeros(length)
    for k in range(length):
        value = num[k] if k < size else 0.0
        for i in range(1, min(k, size - 1) + 1):
            value -= den[i] * h[k - i]
        h[k] = value / den[0]
    return float(np.sum(h * h)) / (2.0 * gains["period"])


def gain_margins(loop, gains, limit=1e6):
    """Lowest and highest factors on the nominal loop gain that keep the loop stable. The
    lower margin is 0 when the loop stays stable down to zero gain, and None is returned
    when the nominal loop is unstable."""
    num, den = open_loop(loop, gains)

    def stable(gain):
        return closed_loop_radius(num, den, gain) < 1.0

    if not stable(1.0):
        return None

    def edge(inside, outside):
        for _ in range(60):
            mid = math.sqrt(inside * outside)
            if stable(mid):
                inside = mid
            else:
                outside = mid
        return inside

    upper = 2.0
    while stable(upper) and upper < limit:
        upper *= 2.0
    up = edge(upper / 2.0, upper) if upper < limit else math.inf
    lower = 0.5
    while stable(lower) and lower > 1.0 / limit:
        lower /= 2.0
    down = edge(lower * 2.0, lower) if lower > 1.0 / limit else 0.0
    return down, up


if __name__ == "__main__":
    ctrl, coefs = loops(15.0, 5.0, 1.0, 1)
    print(hex(ctrl), [hex(c) for c in coefs])
    print(realized(ctrl, coefs))
