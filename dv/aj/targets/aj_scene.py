import os
import sys
from dataclasses import dataclass

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import aj_model as am  # noqa: E402
import aj_signals as sg  # noqa: E402
from cph_synth import satellite_signal  # noqa: E402

import aj_fast  # noqa: E402

DUMP_SAMPLES = 40000
DUMPS = 200
SETTLE_DUMPS = 10
SIGMA = 4.0
CN0_DBHZ = 45.0
NOISE_LAGS = 256
NOISE_BLOCK = 1 << 20

L1, L2, L5 = 0, 1, 2
CA_PRNS = (1, 2, 3, 4)
L5_PRNS = (1, 2)

# the interferers sit on whole kHz, so the satellites are placed between the 1 kHz lines of the
# codes, where a CW residual turns from dump to dump instead of biasing the prompt mean
DOPPLERS = (1250.0, -2750.0, 3250.0, -750.0)

MITIGATION_OFF = dict(blank_en=0, clip_blank=0, notch_en=0)
MATCH_FRAMES = 20000


class ModelMismatch(Exception):
    """aj_fast and aj_model.Block disagree, so no figure of the case can be trusted."""


def noise(count, sigma, seed):
    """Thermal noise drawn in fixed blocks, so a shorter run sees the first samples of a longer one."""
    blocks = [sg.thermal_noise(NOISE_BLOCK, sigma, seed * 1000 + k) for k in range(-(-count // NOISE_BLOCK))]
    return np.concatenate(blocks)[:count]


def pulse_pairs(count, peak_jn_db, sigma, seed, freq_hz=0.0):
    """Same samples as aj_signals.dme_pulses, with the per-pulse phase found by a sorted search."""
    first = sg.dme_pulse_times(count, seed)
    envelope = sg.dme_envelope(count, first)
    spacing = sg.DME_SPACING_S * sg.SAMPLE_RATE
    centers = np.sort(np.concatenate([first, first + spacing]))
    rng = np.random.default_rng(seed + 1)
    draws = np.asarray([rng.uniform(0, 2 * np.pi) for _ in centers])
    n = np.arange(count, dtype=np.float64)
    which = np.searchsorted(centers - spacing / 2, n, side="right") - 1
    phase = np.where(which >= 0, draws[np.maximum(which, 0)], 0.0)
    carrier = np.exp(1j * (2 * np.pi * freq_hz / sg.SAMPLE_RATE * n + phase))
    return sg.jammer_amplitude(peak_jn_db, sigma) * envelope * carrier, envelope, first


@dataclass
class Replica:
    """One satellite's replica (code, data and carrier) over the measured dumps, as the conjugate of
    its spectrum per dump, and the lags of the per-dump correlation that sample the noise."""
    prn: int
    spectrum: np.ndarray
    noise_lags: np.ndarray


@dataclass
class Loss:
    """C/N0 loss of a case against the scene's reference, per satellite and combined."""
    per_satellite: np.ndarray
    db: float
    floor: bool

    def __str__(self):
        each = " ".join(f"{x:.2f}" for x in self.per_satellite)
        return f"{'>=' if self.floor else ''}{self.db:.2f} dB (per satellite {each})"


class Scene:
    """Satellites of one band at 45 dB-Hz in thermal noise, with the replicas that measure them.

    The C/N0 loss of a case is the mean over the satellites of the ratio of prompt SNRs, against
    the same signal and noise with no interference and every mitigation off. Averaging over PRNs
    evens out the 1 kHz lines of the codes that a single CW falls on. A dump is one code period, so
    its circular correlation gives the prompt at lag 0 and the noise at lags far from the peak.
    """

    def __init__(self, band, dumps=DUMPS, settle_dumps=SETTLE_DUMPS, count=None, cn0_dbhz=CN0_DBHZ,
                 prns=None, sigma=SIGMA, seed=1, measure=True):
        self.band = band
        self.dumps = dumps
        self.settle = settle_dumps * DUMP_SAMPLES
        self.sigma = sigma
        self.count = (settle_dumps + dumps) * DUMP_SAMPLES + am.LATENCY if count is None else count
        self.clean = noise(self.count, sigma, seed)
        self.replicas = []
        if prns is None:
            prns = CA_PRNS if band == L1 else L5_PRNS
        window = slice(self.settle, self.settle + dumps * DUMP_SAMPLES)
        for k, prn in enumerate(prns):
            if band == L1:
                sat = sg.ca_satellite(prn, DOPPLERS[k], phase_cycles=0.1 * k, seed=10 + k)
            else:
                sat = sg.l5_satellite(prn, DOPPLERS[k], phase_cycles=0.1 * k, seed=10 + k)
            wave = satellite_signal(sat, self.count)
            # the amplitude of aj_signals.gps_signal
            self.clean += np.sqrt(10.0 ** (cn0_dbhz / 10.0) * sg.noise_power(sigma) / sg.SAMPLE_RATE) * wave
            if measure:
                spectrum = np.conj(np.fft.fft(wave[window].reshape(dumps, DUMP_SAMPLES), axis=1)).astype(np.complex64)
                self.replicas.append(Replica(prn, spectrum, self.noise_lags(spectrum[0])))
            del wave
        self.reference = None

    @staticmethod
    def noise_lags(spectrum):
        """Lags at least 300 samples from the peak where the replica's own correlation is at its floor."""
        own = np.abs(np.fft.ifft(np.abs(spectrum) ** 2))
        lags = np.arange(300, DUMP_SAMPLES - 300)
        return lags[np.argsort(own[lags])[:NOISE_LAGS]]

    def interfered(self, interference):
        signal = self.clean if interference is None else self.clean + interference
        return sg.quantize(signal)

    def output_spectrum(self, out_i, out_q):
        """Spectrum per measured dump of the block output, aligned to the ADC samples."""
        # output index m + LATENCY carries ADC sample m
        first = self.settle + am.LATENCY
        stop = first + self.dumps * DUMP_SAMPLES
        out = out_i[first:stop].astype(np.float32) + 1j * out_q[first:stop].astype(np.float32)
        return np.fft.fft(out.reshape(self.dumps, DUMP_SAMPLES), axis=1)

    def correlation(self, spectrum, replica):
        """Circular correlation of every dump with the replica, by lag."""
        return np.fft.ifft(spectrum * replica.spectrum, axis=1)

    def snr(self, out_i, out_q):
        """Prompt SNR per satellite, and whether each is at the estimator's floor."""
        values = []
        floors = []
        spectrum = self.output_spectrum(out_i, out_q)
        for replica in self.replicas:
            corr = self.correlation(spectrum, replica)
            prompt = corr[:, 0]
            noise = np.mean(np.abs(corr[:, replica.noise_lags]) ** 2)
            del corr
            signal = np.abs(np.mean(prompt)) ** 2 - noise / self.dumps
            # three standard deviations of the noise in the mean
            limit = 3.0 * noise / self.dumps
            floors.append(signal < limit)
            values.append(max(signal, limit) / noise)
        return np.asarray(values), np.asarray(floors)

    def measure_reference(self):
        adc_i, adc_q = self.interfered(None)
        problems, _ = model_match(adc_i, adc_q, self.band, MITIGATION_OFF, am.RESET_GAIN, MATCH_FRAMES)
        if problems:
            raise ModelMismatch(f"reference run: compiled model against aj_model: {problems}")
        run = aj_fast.run_band(adc_i, adc_q, band_config(**MITIGATION_OFF))
        self.reference, floors = self.snr(run.out_i, run.out_q)
        assert not floors.any()
        return run

    def run(self, interference, cfg, gain=am.RESET_GAIN, zero_log=0):
        adc_i, adc_q = self.interfered(interference)
        return aj_fast.run_band(adc_i, adc_q, cfg, gain, zero_log)

    def loss(self, run):
        if self.reference is None:
            self.measure_reference()
        snr, floors = self.snr(run.out_i, run.out_q)
        ratio = self.reference / snr
        return Loss(10 * np.log10(ratio), float(10 * np.log10(np.mean(ratio))), bool(floors.any()))

    def cn0(self):
        return 10 * np.log10(self.reference * 1e3)


def band_config(**fields):
    return am.BandConfig.from_words(am.band_words(**fields))


def formula_loss_db(jn_db, freq_hz, chip_rate):
    """Loss of a CW through a linear front end: 10 log10(1 + (J/N)(fs/Rc) sinc^2(fJ/Rc))."""
    return 10 * np.log10(1 + 10 ** (jn_db / 10) * sg.SAMPLE_RATE / chip_rate * np.sinc(freq_hz / chip_rate) ** 2)


def model_match(adc_i, adc_q, band, fields, gain, frames, window=12):
    """Run aj_model.Block on the first frames and aj_fast on the same samples; return mismatches."""
    block = am.Block(bands=(band,))
    block.configure(band, **fields)
    block.configure(band, gain=gain)
    block.commit(1 << band, load_gain=True)
    block.write(am.GLOBAL_REGS["STATS_WINDOW"][0], window)
    rows_i = np.zeros((frames, am.NUM_BANDS), dtype=np.int64)
    rows_q = np.zeros((frames, am.NUM_BANDS), dtype=np.int64)
    rows_i[:, band] = adc_i[:frames]
    rows_q[:, band] = adc_q[:frames]
    result = block.run(rows_i, rows_q)
    fast = aj_fast.run_band(adc_i[:frames], adc_q[:frames], block.active[band], gain)
    problems = []
    for name in ("out_i", "out_q", "gain", "engaged"):
        ref = getattr(result, name)[:, band]
        bad = np.nonzero(ref != getattr(fast, name))[0]
        if bad.size:
            problems.append(f"{name} differs first at frame {bad[0]}")
    events = [(e.frame, e.section, e.engage, e.z_i, e.z_q) for e in result.events]
    if events != fast.events:
        problems.append(f"events differ: {events[:3]} against {fast.events[:3]}")
    size = 1 << window
    for k, stats in enumerate(result.stats):
        frames_k = slice(k * size, (k + 1) * size)
        counts = (int(fast.blank[frames_k].sum()), int(fast.pulse[frames_k].sum()))
        if counts != (stats.bands[band].blanked, stats.bands[band].pulses):
            problems.append(f"window {k}: blanked and pulses {counts} against "
                            f"{(stats.bands[band].blanked, stats.bands[band].pulses)}")
    return problems, result
