import numpy as np

import aj_model as am
import aj_signals as sig

OFF = dict(dc_en=0, blank_en=0, fixed_mode=0, clip_blank=0, notch_en=0, gain_loop=0)

# fast notch settings, so sections engage and release within a short run
QUICK_NOTCH = dict(notch_en=7, m=5, mu_shift=7, pow_shift=2, min_dwell=32, engage_ratio=0x30,
                   release_ratio=0x20)

MODES = {
    "all off": dict(OFF, gain=150),
    "dc removal": dict(OFF, dc_en=1, dc_shift=8, gain=150),
    "adaptive blanker": dict(OFF, blank_en=1, factor=0x40, floor_shift=4, pre=3, post=5, gain=150),
    "fixed blanker and clip": dict(OFF, blank_en=1, fixed_mode=1, fixed_threshold=900, clip_blank=1, pre=8,
                                   post=20, gain=150),
    "one notch section": dict(OFF, notch_en=2, m=4, mu_shift=6, pow_shift=1, min_dwell=16, gain=150),
    "three notch sections": dict(OFF, gain=150, **QUICK_NOTCH),
    "gain loop": dict(OFF, gain_loop=1, gw=7, target=60, mag_threshold=3, gain=120),
    "reset configuration": {},
}


def band_writes(band, fields):
    """Register writes that stage a band configuration (reset values for the fields not given)."""
    words = am.band_words(**fields)
    base = am.BAND_BASE + am.BAND_STRIDE * band
    return [(base + offset, word) for offset, word in sorted(words.items())]


def mixed_band(count, seed, sigma=30.0, start=0, cw_db=None, cw_hz=None, pulses_db=None, dc=(0, 0)):
    """Noise with an optional CW, pulse pairs and DC offset; returns the complex band signal."""
    rng = np.random.default_rng(seed)
    signal = sig.thermal_noise(count, sigma, seed)
    if cw_db is not None:
        freq = rng.uniform(-15e6, 15e6) if cw_hz is None else cw_hz
        signal = signal + sig.cw(count, cw_db, freq, sigma, phase=rng.uniform(0, 2 * np.pi), start=start)
    if pulses_db is not None:
        pulses, _, _ = sig.dme_pulses(count, pulses_db, sigma, seed + 7, pair_rate=40000, start=start)
        signal = signal + pulses
    return signal + complex(*dc)


def mixed(count, seed, **kwargs):
    """(adc_i, adc_q) of three bands: CW on L1, pulses on L2, CW and pulses with DC on L5."""
    signals = [
        mixed_band(count, seed, cw_db=kwargs.get("cw_db", 30), cw_hz=kwargs.get("cw_hz")),
        mixed_band(count, seed + 1, pulses_db=kwargs.get("pulses_db", 35)),
        mixed_band(count, seed + 2, cw_db=25, pulses_db=40, dc=(35, -20)),
    ]
    return sig.adc_bands(signals)


def random_config(rng):
    """A random band configuration, every field in its register range."""
    fields = {}
    for name, (_, _, width, _) in am.BAND_FIELDS.items():
        fields[name] = int(rng.integers(0, 1 << width))
    # keep most runs in a useful region, with the odd value at the ends of the ranges
    if rng.random() < 0.8:
        fields["dc_shift"] = int(rng.integers(6, 26))
        fields["max_run"] = int(rng.choice([0, 1, 2, 3, 40, 300, 1024, 65535]))
        fields["min_dwell"] = int(rng.choice([0, 1, 8, 32, 100, 4096]))
        fields["m"] = int(rng.integers(0, 8))
        fields["mu_shift"] = int(rng.integers(4, 12))
        fields["pow_shift"] = int(rng.integers(0, 6))
        fields["gw"] = int(rng.integers(5, 10))
        fields["engage_ratio"] = int(rng.integers(0x14, 0x50))
        fields["release_ratio"] = int(rng.integers(0x08, 0x30))
        fields["factor"] = int(rng.integers(0x18, 0x80))
        fields["fixed_threshold"] = int(rng.integers(100, 2500))
    return fields


def random_interference(count, rng, seed, start=0):
    """One band of noise with a random mix of CW, swept CW, pulses, DC and clipping."""
    sigma = float(rng.choice([3.0, 10.0, 40.0, 200.0]))
    signal = sig.thermal_noise(count, sigma, seed)
    if rng.random() < 0.6:
        freq = rng.uniform(-18e6, 18e6)
        on = int(rng.integers(0, count)) if rng.random() < 0.4 else 0
        signal = signal + sig.cw(count, rng.uniform(10, 55), freq, sigma, rng.uniform(0, 6.28), start, on)
    if rng.random() < 0.3:
        low = rng.uniform(-15e6, 5e6)
        tone, _ = sig.swept_cw(count, rng.uniform(10, 40), low, low + rng.uniform(1e6, 10e6),
                               rng.choice([1e9, 5e9]), sigma, start=start)
        signal = signal + tone
    if rng.random() < 0.4:
        pulses, _, _ = sig.dme_pulses(count, rng.uniform(15, 60), sigma, seed + 3,
                                      freq_hz=rng.uniform(-5e6, 5e6), pair_rate=rng.choice([7200, 40000]),
                                      start=start)
        signal = signal + pulses
    if rng.random() < 0.3:
        signal = signal + complex(rng.uniform(-300, 300), rng.uniform(-300, 300))
    return signal


def random_gaps(count, rng, overruns=True):
    """Strobe gaps: mostly nine or ten cycles, with longer gaps and, if asked, strobes too soon."""
    gaps = rng.choice([9, 10], size=count, p=[0.7, 0.3])
    long = rng.random(count) < 0.01
    gaps[long] = rng.integers(11, 300, size=int(long.sum()))
    if overruns:
        early = rng.random(count) < 0.003
        gaps[early] = rng.integers(1, 9, size=int(early.sum()))
    return gaps
