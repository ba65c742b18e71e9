from dataclasses import dataclass, field

import numpy as np

import aj_fast
import aj_model as am
import aj_signals as sg
import aj_scene as sc
from aj_scene import L1, L5

# Firmware settings of the steady CW cases: the step with the least loss at 0.5 MHz, and engage ratios
# that let a section take one of three equal tones, whose removal leaves two thirds of the power.
CW_NOTCH = dict(m=6, mu_shift=14, engage_ratio=0x13, release_ratio=0x11)
# a CW that switches on needs a larger step to engage within 10,000 samples
SWITCH_NOTCH = dict(CW_NOTCH, mu_shift=12)
CW_ONLY = dict(blank_en=0, clip_blank=0, **CW_NOTCH)

PULSE_SEED = 21
# the DME channel at 1176 MHz
PULSE_FREQ_HZ = -0.45e6
SWITCH_ON_SAMPLE = 12000
SWEEP = (-5e6, 5e6, 1e9)


@dataclass
class Case:
    """One target case: the band, its firmware settings and its interference."""
    name: str
    band: int
    fields: dict = field(default_factory=dict)
    tones: tuple = ()
    sweep_jn_db: float = None
    pulse_jn_db: float = None
    cn0_dbhz: float = sc.CN0_DBHZ
    prns: tuple = None
    dumps: int = sc.DUMPS

    def scene(self, count=None):
        measure = count is None
        return sc.Scene(self.band, dumps=self.dumps, count=count, cn0_dbhz=self.cn0_dbhz, prns=self.prns,
                        measure=measure)

    def interference(self, count, sigma=sc.SIGMA):
        parts = []
        for k, (jn_db, freq_hz, on_sample) in enumerate(self.tones):
            parts.append(sg.cw(count, jn_db, freq_hz, sigma, phase=0.7 * k, on_sample=on_sample))
        if self.sweep_jn_db is not None:
            f_low, f_high, rate = SWEEP
            parts.append(sg.swept_cw(count, self.sweep_jn_db, f_low, f_high, rate, sigma)[0])
        if self.pulse_jn_db is not None:
            parts.append(self.pulses(count, sigma)[0])
        return sum(parts) if parts else None

    def pulses(self, count, sigma=sc.SIGMA):
        return sc.pulse_pairs(count, self.pulse_jn_db, sigma, PULSE_SEED, PULSE_FREQ_HZ)

    @property
    def cfg(self):
        return sc.band_config(**self.fields)


def tone_name(jn_db, freq_hz):
    return f"{jn_db}db_{round(freq_hz / 1e3)}khz"


QUIET = [Case("quiet_l1", L1), Case("quiet_l5", L5)]

ONE_CW_POINTS = [(20, 0.5e6), (35, 0.5e6), (50, 0.5e6), (20, 2e6), (35, 2e6), (50, 2e6), (20, 6e6), (50, 6e6),
                 (20, 18e6), (50, 18e6)]
ONE_CW = [Case("cw_" + tone_name(j, f), L1, CW_ONLY, ((j, f, 0),)) for j, f in ONE_CW_POINTS]

# the formula's region of at most 11 dB and both sides of it
OFF_CW_POINTS = [(20, 0.5e6), (20, 2e6), (20, 18e6), (30, 18e6), (35, 6e6), (50, 18e6)]
OFF_CW = [Case("off_cw_" + tone_name(j, f), L1, sc.MITIGATION_OFF, ((j, f, 0),)) for j, f in OFF_CW_POINTS]

THREE_CW = [Case("three_cw", L1, CW_ONLY, ((40, -2.5e6, 0), (40, 1.0e6, 0), (40, 4.0e6, 0)))]

SWITCH_ON = [Case("switch_on_50db", L1, SWITCH_NOTCH, ((50, 2e6, SWITCH_ON_SAMPLE),)),
             Case("switch_on_20db", L1, SWITCH_NOTCH, ((20, 2e6, SWITCH_ON_SAMPLE),))]

# runs longer than max_run in fixed-threshold mode and of clipped samples
LONG_RUN = [Case("long_run_fixed", L1, dict(fixed_mode=1, fixed_threshold=1000, **SWITCH_NOTCH),
                 ((50, 2e6, SWITCH_ON_SAMPLE),)),
            Case("long_run_clip", L1, SWITCH_NOTCH, ((60, 2e6, SWITCH_ON_SAMPLE),))]

SWEPT = [Case("swept_cw", L1, CW_ONLY, sweep_jn_db=40)]

PULSES = [Case(f"pulses_{j}db", L5, pulse_jn_db=j) for j in (30, 40, 50, 60)]

CW_AND_PULSES = [Case("cw_and_pulses", L5, CW_NOTCH, ((40, 2e6, 0),), pulse_jn_db=60)]

# a strong satellite, so the correlation shape is measured to a fraction of a nanosecond
SHIFT = [Case(name, band, CW_ONLY, ((30, freq_hz, 0),), cn0_dbhz=60.0, prns=(1,), dumps=50)
         for name, band, freq_hz in (("shift_ca_500khz", L1, 0.5e6), ("shift_ca_2000khz", L1, 2e6),
                                     ("shift_l5_1000khz", L5, 1e6))]

ALL = QUIET + ONE_CW + OFF_CW + THREE_CW + SWITCH_ON + LONG_RUN + SWEPT + PULSES + CW_AND_PULSES + SHIFT
BY_NAME = {case.name: case for case in ALL}


def adc_samples(case, count):
    """The first count ADC samples of a case, for a run against the RTL."""
    return case.scene(count).interfered(case.interference(count))


def run(scene, case, match_frames, zero_log=0):
    """The case through aj_fast over the whole scene, after checking aj_fast against aj_model.Block
    on the first match_frames samples."""
    adc_i, adc_q = scene.interfered(case.interference(scene.count))
    problems, _ = sc.model_match(adc_i, adc_q, case.band, case.fields, am.RESET_GAIN, match_frames)
    if problems:
        raise sc.ModelMismatch(f"{case.name}: compiled model against aj_model: {problems}")
    return aj_fast.run_band(adc_i, adc_q, case.cfg, am.RESET_GAIN, zero_log), adc_i, adc_q


def dilate(flags, before, after):
    """Flags widened to cover before samples ahead of and after samples behind each set flag."""
    flags = np.asarray(flags, dtype=bool)
    count = flags.size
    starts = np.zeros(count + 1, dtype=np.int64)
    where = np.nonzero(flags)[0]
    np.add.at(starts, np.maximum(where - before, 0), 1)
    np.add.at(starts, np.minimum(where + after + 1, count), -1)
    return np.cumsum(starts[:count]) > 0
