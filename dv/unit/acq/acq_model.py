"""Bit-exact NumPy model of the L1 C/A acquisition engine."""

import numpy as np

CODE_BINS = 4000
SAMPLES_PER_MS = 4000
SNAP_SAMPLES = 16000
DECIMATION = 10
CHIPS = 1023
MAG_SHIFT = 6
EXCLUSION = 4

COS = np.array([2, 1, -1, -2, -2, -1, 1, 2], dtype=np.int64)
SIN = np.array([1, 2, 2, 1, -1, -2, -2, -1], dtype=np.int64)


def ca_chips(g2_init):
    """1023 code bits of a C/A code, G1 all ones and G2 from g2_init (bit k-1 is stage k)."""
    g1 = [1] * 10
    g2 = [(g2_init >> k) & 1 for k in range(10)]
    bits = np.zeros(CHIPS, dtype=np.int64)
    for n in range(CHIPS):
        bits[n] = g1[9] ^ g2[9]
        f1 = g1[2] ^ g1[9]
        f2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
        g1 = [f1] + g1[:9]
        g2 = [f2] + g2[:9]
    return bits


def g2_init_for_delay(delay):
    """G2 state whose output is the all-ones G2 sequence delayed by delay chips."""
    g2 = [1] * 10
    for _ in range((CHIPS - delay) % CHIPS):
        f2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
        g2 = [f2] + g2[:9]
    return sum(bit << k for k, bit in enumerate(g2))


def replica_bits(g2_init):
    """Replica sample k (0..3999) takes chip floor(k*1023/4000); bit 1 is a -1 chip."""
    chips = ca_chips(g2_init)
    k = np.arange(SAMPLES_PER_MS)
    return chips[(k * CHIPS) // SAMPLES_PER_MS]


def decimate(raw_i, raw_q, shift):
    """Boxcar of ten, arithmetic shift right, saturate to 4 bits."""
    count = SNAP_SAMPLES * DECIMATION
    sum_i = np.asarray(raw_i[:count], dtype=np.int64).reshape(SNAP_SAMPLES, DECIMATION).sum(axis=1)
    sum_q = np.asarray(raw_q[:count], dtype=np.int64).reshape(SNAP_SAMPLES, DECIMATION).sum(axis=1)
    snap_i = np.clip(sum_i >> shift, -8, 7)
    snap_q = np.clip(sum_q >> shift, -8, 7)
    return snap_i, snap_q


def wipe(snap_i, snap_q, fcw, count):
    n = np.arange(count, dtype=np.int64)
    phase = (n * (fcw & 0xFFFFFFFF)) & 0xFFFFFFFF
    sector = phase >> 29
    cos, sin = COS[sector], SIN[sector]
    i, q = snap_i[:count], snap_q[:count]
    return i * cos + q * sin, q * cos - i * sin


def effective(coh, ncoh, dopp_count):
    coh = 2 if coh == 3 else coh
    limit = 4 >> coh
    intervals = 1 if ncoh == 0 else min(ncoh, limit)
    bins = 1 if dopp_count == 0 else dopp_count
    return coh, intervals, bins


def circular_corr(x, sign):
    """out[b] = sum_m x[m] * sign[(m - b) mod 4000], exact for small integers."""
    spectrum = np.fft.rfft(x.astype(np.float64)) * np.conj(np.fft.rfft(sign.astype(np.float64)))
    return np.rint(np.fft.irfft(spectrum, n=len(x))).astype(np.int64)


def cells(snap_i, snap_q, g2_init, fcw, coh, intervals):
    """Non-coherent cells of one Doppler bin over the 4000 code bins."""
    sign = 1 - 2 * replica_bits(g2_init)
    length = SAMPLES_PER_MS << coh
    im, qm = wipe(snap_i, snap_q, fcw, length * intervals)
    total = np.zeros(CODE_BINS, dtype=np.int64)
    for k in range(intervals):
        seg_i = im[k * length:(k + 1) * length].reshape(-1, SAMPLES_PER_MS).sum(axis=0)
        seg_q = qm[k * length:(k + 1) * length].reshape(-1, SAMPLES_PER_MS).sum(axis=0)
        acc_i = circular_corr(seg_i, sign)
        acc_q = circular_corr(seg_q, sign)
        total += (acc_i * acc_i + acc_q * acc_q) >> MAG_SHIFT
    return total


def circular_far(bins, peak_bin):
    diff = np.abs(np.asarray(bins) - peak_bin)
    return np.minimum(diff, CODE_BINS - diff) > EXCLUSION


def track(values):
    """Peak, best cell more than four bins from it (circularly), and floor mean; ties to the lower bin."""
    values = np.asarray(values, dtype=np.int64)
    peak_bin = int(np.argmax(values))
    far = circular_far(np.arange(len(values)), peak_bin)
    masked = np.where(far, values, -1)
    second_bin = int(np.argmax(masked))
    return {
        "peak_bin": peak_bin,
        "peak": int(values[peak_bin]),
        "second_bin": second_bin,
        "second": int(values[second_bin]),
        "mean": int(values.sum() // CODE_BINS),
    }


def search(snap_i, snap_q, g2_init, dopp_start, dopp_step, dopp_count, coh, ncoh, cells_out=None):
    """One result per Doppler bin, in record order, and the cells of each bin into cells_out."""
    coh, intervals, bins = effective(coh, ncoh, dopp_count)
    results = []
    for d in range(bins):
        fcw = (dopp_start + d * dopp_step) & 0xFFFFFFFF
        values = cells(snap_i, snap_q, g2_init, fcw, coh, intervals)
        if cells_out is not None:
            cells_out.append(values)
        result = track(values)
        result.update(index=d, bins=bins, fcw=fcw, last=(d == bins - 1))
        results.append(result)
    return results


def record_words(result, capture_start, g2_init):
    """The eight 64-bit beats of an acquisition record, sequence field left at zero."""
    flags = 1 if result["last"] else 0
    word = (result["bins"] << 16) | result["index"]
    beat0 = 3 | (flags << 10) | (word << 32)
    return [
        beat0,
        capture_start,
        (result["peak_bin"] << 32) | result["peak"],
        (result["second_bin"] << 32) | result["second"],
        (result["fcw"] << 32) | result["mean"],
        g2_init,
        0,
        0,
    ]


def fcw_of(freq_hz):
    return int(round(freq_hz * 2**32 / (SAMPLES_PER_MS * 1000))) & 0xFFFFFFFF


def synthesize(rng, g2_init, delay, doppler_hz, cn0_dbhz, count, sigma=2.0, phase=None):
    """Raw 40 Msps 4-bit samples of one C/A signal in noise; delay in raw samples."""
    fs = 40e6
    t = np.arange(count, dtype=np.float64)
    chips = ca_chips(g2_init)
    code_rate = 1.023e6 * (1.0 + doppler_hz / 1575.42e6)
    code_phase = (t - delay) * code_rate / fs
    code = 1.0 - 2.0 * chips[np.floor(code_phase).astype(np.int64) % CHIPS]
    amplitude = np.sqrt(2.0 * sigma**2 * 10 ** (cn0_dbhz / 10.0) / fs)
    if phase is None:
        phase = rng.uniform(0.0, 2.0 * np.pi)
    carrier = np.exp(1j * (2.0 * np.pi * doppler_hz * t / fs + phase))
    signal = amplitude * code * carrier
    noise = rng.normal(0.0, sigma, count) + 1j * rng.normal(0.0, sigma, count)
    x = signal + noise
    raw_i = np.clip(np.floor(x.real + 0.5), -8, 7).astype(np.int64)
    raw_q = np.clip(np.floor(x.imag + 0.5), -8, 7).astype(np.int64)
    return raw_i, raw_q


def true_bin(delay):
    """Code bin of a raw delay after the decimator's own delay of 4.5 raw samples."""
    return ((delay - 4.5) / DECIMATION) % CODE_BINS


def detected(results, delay, doppler_hz, dopp_start_hz, dopp_step_hz):
    best = max(results, key=lambda r: (r["peak"], -r["index"]))
    code_error = abs(best["peak_bin"] - true_bin(delay))
    code_error = min(code_error, CODE_BINS - code_error)
    dopp_error = abs(dopp_start_hz + best["index"] * dopp_step_hz - doppler_hz)
    return code_error <= 1.0 and dopp_error <= dopp_step_hz, best, code_error, dopp_error
