import math

import numpy as np

import cph_loopcoef as lc

FCW = 2.0 ** 32

# columns of one record line, one line per channel and epoch
EPOCH = 0
CHANNEL = 1
PHASE = 2
DELAY = 3
STATUS = 4
DUMP = 5
LENGTH = 6
INDEX = 7
TRUE_INDEX = 8
APPLIED_COH = 9
APPLIED_SEC = 10
CARRIER_FCW = 11
CODE_FCW = 12
PROMPT_I = 13
PROMPT_Q = 14
# dump hidden from the loops, and the loop state after the dumps up to the previous epoch
SKIPPED = 15
AMP = 16
BIN = 17
FREQ = 18
HIST = 19
POWER = 20
COLUMNS = 21


def read_records(path, epochs, channels):
    """Records as an array indexed [epoch - 1, channel, column]."""
    data = np.loadtxt(path, ndmin=2)
    if data.shape != (epochs * channels, COLUMNS):
        raise ValueError(f"{path}: {data.shape} records, expected {(epochs * channels, COLUMNS)}")
    return data.reshape(epochs, channels, COLUMNS)


def code_fcw(doppler, sig=lc.SIG_CA):
    return FCW * lc.CHIP_RATE[sig] * (1.0 + doppler / lc.CARRIER[sig]) / lc.SAMPLE_RATE


def carrier_fcw(doppler):
    return doppler * FCW / lc.SAMPLE_RATE


def code_fraction_doppler(near, fraction, sig=lc.SIG_CA, span=16):
    """Doppler near `near` Hz whose code FCW lies exactly `fraction` of an LSB above an
    integer, picked among those whose carrier FCW / 64 lies nearest half-way, so that the
    aid rounding is exercised too."""
    base = lc.CHIP_RATE[sig] * FCW / lc.SAMPLE_RATE
    centre = math.floor(code_fcw(near, sig))
    best = None
    for n in range(centre - span, centre + span + 1):
        doppler = lc.CARRIER[sig] * ((n + fraction) / base - 1.0)
        aid = carrier_fcw(doppler) / 64.0
        score = (abs(aid - math.floor(aid) - 0.5), abs(doppler - near))
        if best is None or score < best[0]:
            best = (score, doppler)
    return best[1]


def handover_doppler_mhz(doppler, sig=lc.SIG_CA, span=20):
    """Doppler in mHz, nearest to `doppler`, from which the testbench forms the handover FCWs
    that a STEER from firmware would carry: both FCWs of `doppler` rounded to nearest."""
    target = (math.floor(carrier_fcw(doppler) + 0.5), math.floor(code_fcw(doppler, sig) + 0.5))
    centre = round(doppler * 1000.0)
    for step in range(span + 1):
        for start in (centre - step, centre + step):
            hz = start / 1000.0
            if (math.floor(carrier_fcw(hz) + 0.5), math.floor(code_fcw(hz, sig) + 0.5)) == target:
                return start
    raise ValueError(f"no handover Doppler within {span} mHz of {doppler} Hz")


def interval_means(values, ends):
    """Mean of per-epoch values over each dump interval; ends are epoch counts."""
    return np.array([values[start:end].mean() for start, end in zip(ends[:-1], ends[1:])])


def mean_removed_fraction(response, window):
    """Fraction of the variance of a loop error that remains about its mean over `window`
    updates, for white discriminator noise and the error's impulse response `response`."""
    correlation = np.correlate(response, response, "full")
    centre = len(response) - 1
    correlation = correlation / correlation[centre]
    lags = np.arange(-(window - 1), window)
    inside = (lags + centre >= 0) & (lags + centre < len(correlation))
    weights = (window - np.abs(lags[inside])) * correlation[lags[inside] + centre]
    return 1.0 - float(np.sum(weights)) / window ** 2


def slips(phase, step=0.5):
    """Number of changes of the phase ambiguity, counted in half cycles from the first value."""
    turns = np.rint((phase - phase[0]) / step)
    return int(np.count_nonzero(np.diff(turns)))

