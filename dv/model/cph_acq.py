from dataclasses import dataclass

import numpy as np

from cph_chan import COS_TABLE, SIN_TABLE
from cph_codes import G1_TAPS, G2_TAPS, fibonacci_chips

MASK32 = (1 << 32) - 1

CODE_BINS = 4000
DECIMATION = 10
SNAPSHOT_SAMPLES = 16_000
CAPTURE_SAMPLES = SNAPSHOT_SAMPLES * DECIMATION
EXCLUSION_BINS = 4
MAG_SHIFT = 6
RAW_RATE = 40.0e6
ACQ_RATE = RAW_RATE / DECIMATION


@dataclass
class AcqResult:
    bin_index: int
    bins: int
    capture_start: int
    peak_bin: int
    peak: int
    second_bin: int
    second: int
    bin_fcw: int
    mean: int
    g2_init: int
    last: bool


def decimate(raw_i, raw_q, start, shift):
    """Snapshot of one band: boxcar of ten raw samples, arithmetic shift, 4-bit saturation."""
    stop = start + CAPTURE_SAMPLES
    if stop > raw_i.shape[0]:
        raise ValueError(f"capture needs raw samples up to {stop}, only {raw_i.shape[0]} loaded")
    out = []
    for raw in (raw_i, raw_q):
        sums = raw[start:stop].astype(np.int64).reshape(SNAPSHOT_SAMPLES, DECIMATION).sum(axis=1)
        out.append(np.clip(sums >> shift, -8, 7))
    return out[0], out[1]


def replica(g2_init):
    """One code period of the C/A replica at 4000 samples, +1 for chip 0 and -1 for chip 1."""
    g1 = fibonacci_chips(0x3FF, G1_TAPS, 10, 1023)
    g2 = fibonacci_chips(g2_init & 0x3FF, G2_TAPS, 10, 1023)
    chips = (g1 ^ g2).astype(np.int64)
    index = np.arange(CODE_BINS, dtype=np.int64) * 1023 // CODE_BINS
    return 1 - 2 * chips[index]


def circular_distance(a, b):
    gap = abs(a - b)
    return min(gap, CODE_BINS - gap)


def doppler_cells(snap_i, snap_q, code, fcw, coh, ncoh):
    """Non-coherent cells of the 4000 code bins at one carrier FCW."""
    coherent = CODE_BINS << coh
    length = coherent * ncoh
    n = np.arange(length, dtype=np.int64)
    sector = ((n * fcw) & MASK32) >> 29
    cos = COS_TABLE[sector]
    sin = SIN_TABLE[sector]
    wiped_i = snap_i[:length] * cos + snap_q[:length] * sin
    wiped_q = snap_q[:length] * cos - snap_i[:length] * sin
    code_spectrum = np.conj(np.fft.fft(code.astype(np.float64)))
    cells = np.zeros(CODE_BINS, dtype=np.int64)
    for interval in range(ncoh):
        part = slice(interval * coherent, (interval + 1) * coherent)
        folded_i = wiped_i[part].reshape(-1, CODE_BINS).sum(axis=0)
        folded_q = wiped_q[part].reshape(-1, CODE_BINS).sum(axis=0)
        corr = np.fft.ifft(np.fft.fft(folded_i + 1j * folded_q) * code_spectrum)
        sum_i = np.rint(corr.real).astype(np.int64)
        sum_q = np.rint(corr.imag).astype(np.int64)
        cells += ((sum_i * sum_i + sum_q * sum_q) >> MAG_SHIFT) & MASK32
    return cells


def track(cells):
    """Peak, second peak outside the exclusion window and mean, ties to the lower bin."""
    order = np.lexsort((np.arange(CODE_BINS), -cells))
    peak_bin = int(order[0])
    second_bin = next(int(b) for b in order if circular_distance(int(b), peak_bin) > EXCLUSION_BINS)
    return peak_bin, int(cells[peak_bin]), second_bin, int(cells[second_bin]), int(cells.sum()) // CODE_BINS


def search(snap_i, snap_q, g2_init, dopp_start, dopp_step, dopp_count, coh=0, ncoh=1, capture_start=0):
    code = replica(g2_init)
    results = []
    for index in range(dopp_count):
        fcw = (dopp_start + index * dopp_step) & MASK32
        cells = doppler_cells(snap_i, snap_q, code, fcw, coh, ncoh)
        peak_bin, peak, second_bin, second, mean = track(cells)
        results.append(AcqResult(index, dopp_count, capture_start, peak_bin, peak, second_bin, second,
                                 fcw, mean, g2_init & 0x3FF, index == dopp_count - 1))
    return results


def true_code_bin(delay_samples):
    """Code bin of a signal whose code period starts delay_samples raw samples after the capture start."""
    return ((delay_samples - 4.5) / DECIMATION) % CODE_BINS


def doppler_fcw(doppler_hz):
    return int(round(doppler_hz / ACQ_RATE * 2**32)) & MASK32
