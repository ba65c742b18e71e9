from functools import lru_cache

import numpy as np
import pytest

import aj_model as am
import aj_signals as sig
from aj_model import LATENCY, Block, env, rnd, sat

OFF = dict(dc_en=0, blank_en=0, clip_blank=0, notch_en=0, gain_loop=0)


def block(bands=(0,), load_gain=True, **fields):
    model = Block(bands=bands)
    for band in bands:
        model.configure(band, **{**OFF, **fields})
    model.commit(7, load_gain=load_gain)
    return model


def band0(samples_i, samples_q=None):
    samples_i = np.asarray(samples_i, dtype=np.int64)
    samples_q = np.zeros_like(samples_i) if samples_q is None else np.asarray(samples_q, dtype=np.int64)
    adc_i = np.zeros((samples_i.size, 3), dtype=np.int64)
    adc_q = np.zeros((samples_i.size, 3), dtype=np.int64)
    adc_i[:, 0] = samples_i
    adc_q[:, 0] = samples_q
    return adc_i, adc_q


def complex_band0(signal):
    samples_i, samples_q = sig.quantize(signal)
    return band0(samples_i, samples_q)


# arithmetic rules

def test_rounding_and_saturation():
    assert rnd(5, 1) == 3
    assert rnd(-5, 1) == -2
    assert rnd(-3, 1) == -1
    assert rnd(0x17FFF, 16) == 1
    assert rnd(0x18000, 16) == 2
    assert rnd(-0x8000, 16) == 0
    assert rnd(-0x8001, 16) == -1
    assert sat(2048, 12) == 2047
    assert sat(-2049, 12) == -2048
    assert sat(-2048, 12) == -2048
    assert am.z18(1 << 25) == (1 << 17) - 1
    assert am.z18(-(1 << 25)) == -(1 << 17)
    assert am.z18(0x17F) == 1 and am.z18(0x180) == 2


def test_envelope():
    assert env(3, -4) == 5
    assert env(-4, 3) == 5
    assert env(-2048, -2048) == 3072
    assert env(0, -7) == 7
    assert env(5, 5) == 7


def test_gain_table():
    assert am.MANTISSA == tuple(round(128 * 2 ** (j / 16)) for j in range(16))


def test_gain_rounding_by_hand():
    # code 160: shift 15 - 10 = 5, mantissa 128, so o = rnd((x << 3) * 128, 15) = x / 32 rounded
    model = block(gain=160)
    inputs = [15, 16, -16, -17, 48, 1000, -1000]
    result = model.run(*band0(inputs + [0] * LATENCY))
    assert result.out_i[LATENCY:, 0].tolist() == [0, 1, 0, -1, 2, 7, -8]


# dc removal

def test_dc_first_samples_by_hand():
    band = am.Band(0)
    cfg = am.BandConfig.from_words(am.band_words(dc_shift=16))
    out = band.stage_input([100, 100, 100], [-100, 0, 0], cfg)
    # D steps 0, 100, 199, 298 on I and 0, -100, -100, -100 on Q, all below half an LSB
    assert [o[:2] for o in out] == [(100, -100), (100, 0), (100, 0)]
    assert (band.dc_i, band.dc_q) == (298, -100)


def test_dc_removal_converges():
    rng = np.random.default_rng(4)
    count = 40000
    samples_i = np.round(300 + 20 * rng.standard_normal(count)).astype(np.int64)
    samples_q = np.round(-200 + 20 * rng.standard_normal(count)).astype(np.int64)
    band = am.Band(0)
    cfg = am.BandConfig.from_words(am.band_words(dc_shift=8))
    out = np.asarray([s[:2] for s in band.stage_input(samples_i.tolist(), samples_q.tolist(), cfg)])
    tail = out[count // 2:]
    assert abs(tail[:, 0].mean()) < 1.0 and abs(tail[:, 1].mean()) < 1.0
    assert abs(band.dc_i / 65536 - 300) < 5 and abs(band.dc_q / 65536 + 200) < 5


# latency and pipeline

MODES = {
    "all off": {},
    "dc": dict(dc_en=1),
    "blanker": dict(blank_en=1, clip_blank=1),
    "fixed": dict(blank_en=1, fixed_mode=1, fixed_threshold=4000),
    "notch": dict(notch_en=7, min_dwell=65535),
    "gain loop": dict(gain_loop=1),
    "reset": {name: f[3] for name, f in am.BAND_FIELDS.items() if name != "gain"},
}


@pytest.mark.parametrize("mode", list(MODES))
def test_latency_in_every_mode(mode):
    model = block(gain=200, **MODES[mode])
    samples = np.zeros(200, dtype=np.int64)
    samples[60] = 400
    result = model.run(*band0(samples))
    nonzero = np.nonzero(result.out_i[:, 0])[0]
    assert nonzero.size and nonzero[0] == 60 + LATENCY


def test_first_outputs_after_reset_are_zero():
    model = Block()
    result = model.run(np.full((40, 3), 1500), np.full((40, 3), -1500))
    assert not result.out_i[:LATENCY].any() and not result.out_q[:LATENCY].any()
    assert result.out_i[LATENCY:].any()


def test_split_runs_match_one_run():
    rng = np.random.default_rng(5)
    adc_i = rng.integers(-2048, 2048, size=(6000, 3))
    adc_q = rng.integers(-300, 300, size=(6000, 3))
    whole = Block().run(adc_i, adc_q)
    model = Block()
    cuts = [0, 1, 17, 255, 256, 1000, 4095, 4096, 6000]
    parts = [model.run(adc_i[a:b], adc_q[a:b]) for a, b in zip(cuts[:-1], cuts[1:])]
    assert np.array_equal(np.concatenate([p.out_i for p in parts]), whole.out_i)
    assert np.array_equal(np.concatenate([p.out_q for p in parts]), whole.out_q)
    assert [s.bands for p in parts for s in p.stats] == [s.bands for s in whole.stats]


def test_commit_without_change_keeps_state():
    rng = np.random.default_rng(6)
    adc_i = rng.integers(-2048, 2048, size=(3000, 3))
    adc_q = rng.integers(-2048, 2048, size=(3000, 3))
    whole = Block().run(adc_i, adc_q)
    model = Block()
    first = model.run(adc_i[:1234], adc_q[:1234])
    model.commit(7)
    second = model.run(adc_i[1234:], adc_q[1234:])
    assert np.array_equal(np.concatenate([first.out_i, second.out_i]), whole.out_i)


def test_commit_reaches_each_stage_at_its_own_sample():
    # LOAD_GAIN at frame F changes the gain stage from sample F - 15, which is output index F
    model = block(gain=160)
    samples = np.full(400, 40)
    before = model.run(*band0(samples[:200]))
    model.configure(0, gain=176)
    model.commit(1, load_gain=True)
    after = model.run(*band0(samples[200:]))
    out = np.concatenate([before.out_i[:, 0], after.out_i[:, 0]])
    # 320 * 128 / 2^15 = 1.25 and 320 * 128 / 2^14 = 2.5
    assert out[199] == 1 and out[200] == 3
    assert before.gain[-1, 0] == 160 and after.gain[0, 0] == 176


# pulse blanker

def blank_positions(result):
    # every output of a constant input is nonzero unless the sample is blanked
    return np.nonzero(result.out_i[LATENCY:, 0] == 0)[0]


@pytest.mark.parametrize("pre,post", [(0, 0), (2, 8), (8, 255), (12, 3)])
def test_hit_blanks_pre_to_post(pre, post):
    model = block(gain=200, blank_en=1, fixed_mode=1, fixed_threshold=1000, pre=pre, post=post)
    samples = np.full(800, 300)
    samples[400] = 1500
    result = model.run(*band0(samples))
    low = 400 - min(pre, am.MAX_PRE)
    high = 400 + post
    assert blank_positions(result)[:1].tolist() == [low]
    assert blank_positions(result).tolist() == list(range(low, high + 1))
    assert result.stats == []


def test_run_bound_and_continuous():
    max_run = 50
    model = block(gain=200, blank_en=1, fixed_mode=1, fixed_threshold=1000, pre=2, post=4, max_run=max_run)
    samples = np.full(1000, 300)
    samples[300:600] = 1500
    result = model.run(*band0(samples))
    # hits 300 .. 300 + max_run - 2, so blanking from 298 to the last hit plus post
    assert blank_positions(result).tolist() == list(range(298, 300 + max_run - 2 + 4 + 1))
    assert result.continuous == [(300 + max_run - 1 + am.ENTRY_LAG, 0)]
    assert model.status >> am.ST_CONTINUOUS & 1


def test_adaptive_floor_reseeded_ends_a_steady_run():
    model = block(gain=200, blank_en=1, factor=0x50, floor_shift=4, pre=0, post=0, max_run=100)
    samples = np.full(3000, 40)
    samples[1500:] = 1200
    result = model.run(*band0(samples))
    blanked = blank_positions(result)
    # the first hit is the second sample over the threshold
    assert blanked.tolist() == list(range(1501, 1501 + 99))
    assert model.bands[0].floor == 1200 << 8 or abs(model.bands[0].floor - (1200 << 8)) < 256


@pytest.mark.parametrize("gap,pulses", [(31, 1), (32, 2)])
def test_pulse_holdoff(gap, pulses):
    model = block(gain=200, blank_en=1, fixed_mode=1, fixed_threshold=700)
    model.write(am.GLOBAL_REGS["STATS_WINDOW"][0], 8)
    samples = np.full(256, 300)
    samples[[40, 41, 42 + gap, 43 + gap]] = 1500
    result = model.run(*band0(samples))
    assert result.stats[0].bands[0].pulses == pulses


def test_adaptive_hit_needs_two_samples_over():
    model = block(gain=200, blank_en=1, factor=0x50, floor_shift=4, pre=0, post=0)
    samples = np.full(1200, 40)
    samples[600] = 1000
    samples[[900, 901]] = 1000
    result = model.run(*band0(samples))
    assert blank_positions(result).tolist() == [901]


@pytest.mark.parametrize("level,pulses", [(1300, 0), (1500, 1)])
def test_pulse_counted_over_twice_the_threshold(level, pulses):
    model = block(gain=200, blank_en=1, fixed_mode=1, fixed_threshold=700, pre=0, post=0)
    model.write(am.GLOBAL_REGS["STATS_WINDOW"][0], 8)
    samples = np.full(256, 300)
    samples[40:50] = level
    result = model.run(*band0(samples))
    assert result.stats[0].bands[0].blanked == 10
    assert result.stats[0].bands[0].pulses == pulses


def test_dc_holds_after_a_hit_without_post():
    cfg = am.BandConfig.from_words(am.band_words(dc_shift=8, blank_en=1, post=0))
    band = am.Band(0)
    band.hit_last = 1
    band.stage_input([100], [0], cfg)
    assert band.dc_i == 0
    band.hit_last = 0
    band.stage_input([100], [0], cfg)
    assert band.dc_i == (100 << 16) >> 8


def test_dc_holds_while_the_post_counter_runs():
    on = am.BandConfig.from_words(am.band_words(dc_shift=8, blank_en=1))
    off = am.BandConfig.from_words(am.band_words(dc_shift=8, blank_en=0))
    band = am.Band(0)
    band.post_entry = 5
    assert [s[0] for s in band.stage_input([100, 100], [0, 0], on)] == [100, 100]
    assert band.dc_i == 0
    band.post_entry = 0
    band.stage_input([100], [0], on)
    assert band.dc_i == (100 << 16) >> 8

    # with the blanker off a stale post counter holds nothing
    band.post_entry = 5
    band.stage_input([100], [0], off)
    assert band.dc_i == 2 * ((100 << 16) >> 8) - (((100 << 16) >> 8) >> 8)


@lru_cache(maxsize=None)
def pulse_on_cw(notch_en):
    """A CW at J/N 40 dB, with and without a 100-sample burst at 150 LSB on top, at the reset settings."""
    count = 16000
    n = np.arange(count)
    burst = np.where((n >= 14000) & (n < 14100), 150 * np.exp(-2j * np.pi * 0.45e6 / sig.SAMPLE_RATE * n), 0)
    cw = sig.cw(count, 40, 2e6, RESET_SIGMA, phase=1.0) + sig.thermal_noise(count, RESET_SIGMA, seed=34)
    runs = []
    for signal in (cw, cw + burst):
        model = Block(bands=(0,))
        model.configure(0, notch_en=notch_en)
        model.commit(1)
        model.write(am.GLOBAL_REGS["STATS_WINDOW"][0], 8)
        runs.append(model.run(*complex_band0(signal)))
    return runs


def window_counts(result, first_frame):
    late = [s.bands[0] for s in result.stats if s.frame >= first_frame]
    return sum(b.blanked for b in late), sum(b.pulses for b in late)


def test_pulse_on_an_engaged_cw_is_blanked_against_the_noise():
    quiet, pulsed = pulse_on_cw(7)
    assert (pulsed.engaged[10000:, 0] & 1).all()
    assert window_counts(quiet, 10000) == (0, 0)

    # hits from the second burst sample (14001) to its last (14099), widened by pre 8 and post 40
    assert window_counts(pulsed, 10000) == (14099 + 40 - (14001 - 8) + 1, 1)


def test_pulse_on_a_cw_without_section_0_is_measured_against_the_cw():
    _, pulsed = pulse_on_cw(6)
    assert window_counts(pulsed, 10000) == (0, 0)


# blanking episodes

def episode_run(raw, count, **fields):
    """Band 0 in fixed mode on 300 LSB with 1500 LSB on the raw samples."""
    model = block(gain=200, blank_en=1, fixed_mode=1, fixed_threshold=1000, **fields)
    samples = np.full(count, 300)
    samples[np.asarray(raw, dtype=np.int64)] = 1500
    return model, model.run(*band0(samples))


def spread(hits, pre, post):
    return sorted({j for h in hits for j in range(h - pre, h + post + 1)})


def test_single_clean_samples_do_not_restart_the_run():
    # raw on every other sample: the clean ones count in the episode, so only its first
    # max_run - 1 samples can hit, and the first raw sample after them trips
    max_run = 50
    raw = np.arange(300, 700, 2)
    model, result = episode_run(raw, 1000, pre=0, post=0, max_run=max_run)
    assert blank_positions(result).tolist() == [j for j in raw if j <= 300 + max_run - 2]
    assert result.continuous == [(300 + max_run + am.ENTRY_LAG, 0)]


@pytest.mark.parametrize("gap,second_hits", [(31, 8), (32, 40)])
def test_32_quiet_samples_end_an_episode(gap, second_hits):
    # after 31 quiet samples the second burst is samples 41 on of the first episode, which trips at
    # its 50th; after 32 it starts an episode of its own, whose quiet tail cannot trip it
    max_run = 50
    first = np.arange(100, 110)
    second = np.arange(110 + gap, 150 + gap)
    model, result = episode_run(np.concatenate([first, second]), 400, pre=0, post=0, max_run=max_run)
    assert blank_positions(result).tolist() == first.tolist() + second[:second_hits].tolist()
    trips = [(100 + max_run - 1 + am.ENTRY_LAG, 0)] if gap < am.EPISODE_QUIET else []
    assert result.continuous == trips


@pytest.mark.parametrize("post", [0, 20])
def test_post_extension_keeps_an_episode_alive(post):
    # 40 clean samples end the episode only when the post extension does not run through them
    max_run = 60
    first = np.arange(100, 110)
    second = np.arange(150, 190)
    model, result = episode_run(np.concatenate([first, second]), 400, pre=0, post=post, max_run=max_run)
    hits = first.tolist() + [j for j in second if post == 0 or j <= 100 + max_run - 2]
    assert blank_positions(result).tolist() == spread(hits, 0, post)
    assert result.continuous == ([(100 + max_run - 1 + am.ENTRY_LAG, 0)] if post else [])


def test_no_hit_after_a_trip():
    # the burst 20 samples after the long one is still its episode, the one 40 samples later is not
    max_run = 50
    raw = np.r_[300:600, 620:630, 670:680]
    model, result = episode_run(raw, 1000, pre=2, post=4, max_run=max_run)
    hits = list(range(300, 300 + max_run - 1)) + list(range(670, 680))
    assert blank_positions(result).tolist() == spread(hits, 2, 4)
    assert result.continuous == [(300 + max_run - 1 + am.ENTRY_LAG, 0)]


def test_commit_of_an_extension_ends_the_episode():
    # a new post mid-run clears r, so the run starts a second episode with hits of its own
    max_run = 50
    model = block(gain=200, blank_en=1, fixed_mode=1, fixed_threshold=1000, pre=2, post=4, max_run=max_run)
    samples = np.full(1000, 300)
    samples[300:700] = 1500
    adc_i, adc_q = band0(samples)
    first = model.run(adc_i[:501], adc_q[:501])
    model.configure(0, post=5)
    model.commit(1)
    second = model.run(adc_i[501:], adc_q[501:])
    out = np.concatenate([first.out_i[:, 0], second.out_i[:, 0]])[LATENCY:]
    assert np.nonzero(out == 0)[0].tolist() == list(range(298, 353)) + list(range(498, 554))
    assert first.continuous + second.continuous == [(350, 0), (550, 0)]


ENTRY_CFG = am.BandConfig.from_words(am.band_words(fixed_mode=1, fixed_threshold=1000, notch_en=1, max_run=10))


def entry_band(run):
    """Band with section 0 engaged on z18 = 65000, the blanker's predictor at q16 = 2000."""
    band = am.Band(0)
    band.sections[0].zi = 65000 << 8
    band.sections[0].en = 1
    band.pred_i = 2000 << 8
    band.run = run
    return band


def test_hit_holds_the_predictor_by_hand():
    # p = 65000 * 2000, pred = 1984, e = rnd(12000 - 1984, 3) = 1252, so a hit; eps = 69967296 gives
    # e20 = 17081 and gu = 2^20 + 8540 + (3 * 278) >> 3 + (5 * 4) >> 4 = 1057221, so
    # q = rnd(rnd(p, 8) gu, 20) = 512000, where feeding back pred would leave rnd(p, 8) = 507813
    band = entry_band(0)
    continuous = []
    assert band.stage_entry([(1500, 0, False)], ENTRY_CFG, 7, continuous) == [(1500, 0, 1)]
    assert am.unit_scale(65000, 0) == 1057221
    assert (band.pred_i, band.pred_q, band.run, band.post_entry) == (512000, 0, 1, 40)
    assert continuous == []


def test_trip_reseeds_floor_and_predictor_by_hand():
    band = entry_band(9)
    continuous = []
    assert band.stage_entry([(1500, 0, False)], ENTRY_CFG, 7, continuous) == [(1500, 0, 0)]
    assert (band.floor, band.pred_i, band.pred_q, band.run) == (1252 << 8, 12000 << 8, 0, 10)
    assert continuous == [7]


def test_trip_ends_a_cw_phase_jump_on_an_engaged_zero():
    # the predictor holds the old phase through the hits, so only the trip ends the episode
    count = 12000
    n = np.arange(count)
    phase = np.where(n < 8000, 0.0, 2.0)
    signal = 150 * np.exp(1j * (2 * np.pi * 2e6 / sig.SAMPLE_RATE * n + phase)) + sig.thermal_noise(count, 4.0, 35)
    model = Block(bands=(0,))
    model.configure(0, min_dwell=256, pow_shift=6)
    model.commit(1)
    model.write(am.GLOBAL_REGS["STATS_WINDOW"][0], 10)
    result = model.run(*complex_band0(signal))
    assert (result.engaged[4000:8000, 0] & 1).all()

    # the first sample after the jump is over threshold alone, so the episode starts at 8001
    assert [frame - am.ENTRY_LAG for frame, _ in result.continuous] == [8001 + 1023]
    assert sum(s.bands[0].blanked for s in result.stats) == 1023 + 8 + 40


def blank_flags(raw, pre, post, max_run):
    """Blank flags of the entry and decision stages in fixed mode on a raw pattern, by sample."""
    cfg = am.BandConfig.from_words(am.band_words(fixed_mode=1, fixed_threshold=1000, pre=pre, post=post,
                                                 max_run=max_run, clip_blank=0, notch_en=0))
    band = am.Band(0)
    hits = band.stage_entry([(1500 if r else 300, 0, False) for r in raw], cfg, 0, [])
    out = band.stage_decision(hits + [(0, 0, 0)] * am.MAX_PRE, len(hits), cfg, 0)
    return np.asarray([b for _, _, b in out], dtype=np.int64)


def raw_pattern(rng, max_run, post, count):
    """A long burst that trips, then random bursts and gaps around the lengths that end an episode."""
    parts = [np.zeros(64, bool), np.ones(max_run + 20, bool)]
    bursts = [1, 2, 3, 30, max_run - 2, max_run - 1, max_run, max_run + 1, 2 * max_run]
    gaps = [1, 2, 31, 32, 33, post + 31, post + 32, post + 33, 200]
    while sum(p.size for p in parts) < count:
        parts.append(np.ones(int(rng.choice(bursts)) if rng.random() < 0.5 else int(rng.integers(1, 300)), bool))
        parts.append(np.zeros(int(rng.choice(gaps)) if rng.random() < 0.7 else int(rng.integers(1, 100)), bool))
    return np.concatenate(parts)


@pytest.mark.parametrize("max_run", [0, 2, 65535])
@pytest.mark.parametrize("pre,post", [(0, 0), (0, 255), (8, 0), (8, 255)])
def test_blanked_window_bound(pre, post, max_run):
    rng = np.random.default_rng(pre * 1000 + post + max_run)
    used = am.clamp(max_run, 2, 65535)
    raw = raw_pattern(rng, used, post, 5 * used + 40000)
    blank = blank_flags(raw, pre, post, max_run)
    window = used + post + 31
    bound = used - 1 + pre + post
    sums = np.cumsum(np.concatenate([[0], blank]))
    largest = int(np.max(sums[window:] - sums[:-window]))
    assert largest == bound, (largest, bound)


# notch

def section_state(section):
    return ((section.zi, section.zq), (section.ti, section.tq), (section.t2i, section.t2q),
            (section.v1i, section.v1q))


def test_section_first_samples_by_hand():
    # m = 6, mu_shift = 10, a 100 LSB input turning from I to Q after two samples
    band = am.Band(0)
    cfg = am.BandConfig()
    samples = [(800, 0, 0), (800, 0, 0), (0, 800, 0), (0, 800, 0), (0, 800, 0)]
    states = []
    for sample in samples:
        out, _ = band.stage_notch(0, [sample], cfg, 0, [], [0, 0, 0])
        assert out == [sample]
        states.append(section_state(band.sections[0]))

    # with z0 = 0 the predictor takes (u << 8) >>> 6 = 3200, and t16 = rnd(3200, 8) = 13
    assert states[0] == ((0, 0), (3200, 0), (0, 0), (800, 0))
    assert states[1] == ((0, 0), (3200, 0), (13, 0), (800, 0))

    # g = 800 * 13, and env(v1) >> 2 = 200 outweighs env(t2) = 13, so L = 7, s = 24 and delta = 10400
    assert states[2] == ((10400, 0), (0, 3200), (13, 0), (0, 800))

    # z18 = 41, p = 533j, pred = 0, rnd(p, 8) = 2j, t = 2 + (204798 >>> 6) = 3201; g = 800j * conj(13) = 10400j
    assert states[3] == ((10400, 10400), (0, 3201), (0, 13), (0, 800))

    # p = (-533, 533), pred = 0, rnd(p, 8) = (-2, 2), t = (-2 + (2 >>> 6), 2 + (204798 >>> 6));
    # g = 800j * conj(13j) = 10400
    assert states[4] == ((20800, 10400), (-2, 3201), (0, 13), (0, 800))


def test_section_step_on_its_regressor_by_hand():
    # z0 = 0.5 and t = 800 (t16 units) on a steady 100 LSB input, so env(t2) = 800 sets L = 9
    band = am.Band(0)
    section = band.sections[0]
    section.zi, section.ti, section.t2i, section.v1i = 1 << 23, 800 << 8, 800, 8
    states = []
    for _ in range(2):
        band.stage_notch(0, [(800, 0, 0)], am.BandConfig(), 0, [], [0, 0, 0])
        states.append(section_state(section))

    # p = 32768 * 800, pred = 400, v = 400, t = 102400 + (102400 >>> 6); g = 8 * 800, s = 28
    assert states[0] == ((8389008, 0), (104000, 0), (800, 0), (400, 0))

    # z18 = 32770, t16 = 406, p = 13304620, pred = 203, rnd(p, 8) = 51971,
    # t = 51971 + (152829 >>> 6); g = 400 * 800 over 2^28
    assert states[1] == ((8409008, 0), (54358, 0), (406, 0), (597, 0))


@pytest.mark.parametrize("z18,blank,after", [
    (65600, 0, 65600 << 8),
    (65700, 0, (65700 << 8) - 16425),
    (-65700, 0, -(65700 << 8) + 16425),
    (65700, 1, 65700 << 8),
])
def test_zero_bound_by_hand(z18, blank, after):
    # at m = 6 the bound is 2^32 + 2^24: 65600^2 is below it and 65700^2 above, and the gradient is
    # zero with t2 = 0
    band = am.Band(0)
    section = band.sections[0]
    section.zi = z18 << 8
    band.stage_notch(0, [(0, 0, blank)], am.BandConfig(), 0, [], [0, 0, 0])
    assert (section.zi, section.zq) == (after, 0)


def test_blanked_sample_holds_the_section_by_hand():
    # p = 65000 * 2000 and gu = 1057221, so t = rnd(rnd(p, 8) gu, 20); z, ain and dwell hold
    band = am.Band(0)
    section = band.sections[0]
    section.zi, section.ti, section.ain, section.dwell = 65000 << 8, 2000 << 8, 1 << 20, 9
    out, _ = band.stage_notch(0, [(0, 0, 1)], am.BandConfig(), 0, [], [0, 0, 0])
    assert out == [(1984, 0, 1)]
    assert section_state(section) == ((65000 << 8, 0), (512000, 0), (2000, 0), (0, 0))
    assert (section.ain, section.dwell) == (1 << 20, 9)


def unit_scale_error(zr, zi):
    magnitude = np.hypot(zr, zi) / 2**16
    return am.unit_scale(zr, zi) / 2**20 * magnitude - 1, magnitude


def test_unit_scale_against_inverse_magnitude():
    # the expansion leaves about 35/128 of the fourth power of the deviation, and the five roundings
    # down cost at most 3.7 units of 2^-20
    for zr in range(int(np.sqrt(7 / 8) * 2**16) + 1, int(np.sqrt(9 / 8) * 2**16), 5):
        for zi in (0, zr // 3):
            error, magnitude = unit_scale_error(zr, zi)
            deviation = 1 - magnitude ** 2
            if abs(deviation) <= 1 / 8:
                assert abs(error) <= 0.4 * deviation ** 4 + 4 * 2.0 ** -20, (zr, zi, error)

    # the deviation is clamped outside
    assert am.unit_scale(0, 0) == am.unit_scale(60000, 0) == am.unit_scale(61000, 0)
    assert am.unit_scale((1 << 17) - 1, 0) == am.unit_scale(70000, 0) == am.unit_scale(69600, 0)


def zero_magnitudes(low, high):
    """Every z18 on the real axis with |z0| in (low, high]."""
    return range(int(low * 2**16) + 1, int(high * 2**16) + 1)


def random_zeros(low, high, count=50000, seed=44):
    """z18 pairs at random angles with |z0| in (low, high]."""
    rng = np.random.default_rng(seed)
    zeros = rng.uniform(low, high, count) * np.exp(2j * np.pi * rng.random(count)) * 2**16
    pairs = zip(np.round(zeros.real).astype(int).tolist(), np.round(zeros.imag).astype(int).tolist())
    return [(zr, zi) for zr, zi in pairs if low < np.hypot(zr, zi) / 2**16 <= high]


def test_unit_scale_never_grows_the_prediction():
    # every zero up to its bound at m = 1, |z0|^2 = 1 + 2^-3, and below down to the clamp
    high = np.sqrt(1 + 2.0 ** -3)
    zeros = [(zr, 0) for zr in zero_magnitudes(np.sqrt(7 / 8), high)] + random_zeros(np.sqrt(7 / 8), high)
    worst = max(unit_scale_error(zr, zi)[0] for zr, zi in zeros)
    assert worst < 1e-8, worst


@pytest.mark.parametrize("m", [1, 2, 3, 6, 12])
def test_unit_scale_within_4e6_from_099_to_102(m):
    # up to the zero's bound at m, |z0|^2 = 1 + 2^-(2 + m), or 1.02 where the bound lies beyond
    high = min(np.sqrt(1 + 2.0 ** -(2 + m)), 1.02)
    zeros = [(zr, 0) for zr in zero_magnitudes(0.99, high)] + random_zeros(0.99, high)
    worst = max(abs(unit_scale_error(zr, zi)[0]) for zr, zi in zeros)
    assert worst <= 4e-6, worst


@pytest.mark.parametrize("m, shortfall", [(1, 1e-4), (2, 1e-5)])
def test_unit_scale_short_of_one_beyond_102(m, shortfall):
    # between 1.02 and the zero's bound the left-out terms grow, and gu |z0| stays below 1
    high = np.sqrt(1 + 2.0 ** -(2 + m))
    zeros = [(zr, 0) for zr in zero_magnitudes(1.02, high)] + random_zeros(1.02, high)
    errors = [unit_scale_error(zr, zi)[0] for zr, zi in zeros]
    assert max(errors) < 1e-8 and -min(errors) <= shortfall, (max(errors), min(errors))


@pytest.mark.parametrize("amplitude", [800, 8000])
@pytest.mark.parametrize("magnitude", [0.9901, 0.996, 1.0, 1.0039])
def test_long_blank_keeps_the_prediction(magnitude, amplitude):
    # 2,000 blanked samples on tones across the band; feeding back the prediction alone would leave
    # |z0|^2000 of it (3e-4 at 0.996)
    for freq in (0.5e6, 2e6, -7.3e6, 18e6):
        band = am.Band(0)
        section = band.sections[0]
        zero = magnitude * np.exp(2j * np.pi * freq / sig.SAMPLE_RATE) * 2**16
        section.zi, section.zq = int(round(zero.real)) << 8, int(round(zero.imag)) << 8
        section.ti = amplitude << 8
        band.stage_notch(0, [(0, 0, 1)] * 2000, am.BandConfig(), 0, [], [0, 0, 0])
        kept = abs(complex(section.ti, section.tq)) / 2**8 / amplitude
        assert abs(kept - 1) < 0.01, (freq, kept)


def notch_only(m=6, pow_shift=0, mu_shift=10, **fields):
    return block(gain=160, notch_en=1, m=m, pow_shift=pow_shift, mu_shift=mu_shift, min_dwell=64, **fields)


def section_output(model, adc_i, adc_q):
    """Section 0 input and output of band 0 for every sample, by running the stage directly."""
    band = model.bands[0]
    model.run(np.zeros((0, 3)), np.zeros((0, 3)))
    samples = [(int(i) << 3, int(q) << 3, 0) for i, q in zip(adc_i[:, 0], adc_q[:, 0])]
    out, _ = band.stage_notch(0, samples, model.active[0], 0, [], [0, 0, 0])
    x = np.asarray([s[0] + 1j * s[1] for s in samples]) / 8
    y = np.asarray([s[0] + 1j * s[1] for s in out]) / 8
    return x, y


def test_cw_notch_depth_from_zero_precision():
    count = 40000
    amplitude = 1000
    for freq in (0.5e6, 2e6, -7.3e6):
        n = np.arange(count)
        signal = amplitude * np.exp(2j * np.pi * freq / sig.SAMPLE_RATE * n)
        model = notch_only()
        x, y = section_output(model, *complex_band0(signal))
        assert model.bands[0].sections[0].en
        tail = slice(count // 2, None)
        depth = 10 * np.log10(np.mean(np.abs(x[tail]) ** 2) / np.mean(np.abs(y[tail]) ** 2))
        tone = np.abs(np.mean(y[tail] * np.exp(-2j * np.pi * freq / sig.SAMPLE_RATE * n[tail])))

        # half an LSB of the 18-bit zero in each part, times 1 / (1 - r) at m = 6
        bound = -20 * np.log10(np.sqrt(2) * 2.0 ** -17 * 2 ** 6)
        # the ADC rounding of the tone passes the notch as noise of 1/6 LSB^2
        floor = 10 * np.log10(amplitude ** 2 * 6)
        assert depth > min(bound, floor) - 3, (freq, depth)
        assert 20 * np.log10(amplitude / tone) > bound, freq


def test_blanked_samples_do_not_open_the_notch():
    count = 30000
    freq = -1.3e6
    signal = 1500 * np.exp(2j * np.pi * freq / sig.SAMPLE_RATE * np.arange(count))
    adc_i, adc_q = complex_band0(signal)
    model = notch_only()
    band = model.bands[0]
    model.run(np.zeros((0, 3)), np.zeros((0, 3)))
    samples = [(int(i) << 3, int(q) << 3, 0) for i, q in zip(adc_i[:, 0], adc_q[:, 0])]
    for start in range(20000, 30000, 500):
        for j in range(start, start + 40):
            samples[j] = (0, 0, 1)
    out, _ = band.stage_notch(0, samples, model.active[0], 0, [], [0, 0, 0])
    y = np.asarray([s[0] + 1j * s[1] for s in out]) / 8
    flags = np.asarray([s[2] for s in samples])
    quiet = (flags == 0) & (np.arange(count) >= 20000)
    # forty predicted samples leave a few LSB of the 1500 LSB tone, where zeros would release all of it
    assert np.max(np.abs(y[quiet])) < 15
    assert band.sections[0].en


def test_engage_event_index():
    count = 20000
    signal = 600 * np.exp(2j * np.pi * 2e6 / sig.SAMPLE_RATE * np.arange(count))
    model = notch_only()
    result = model.run(*complex_band0(signal))
    first = result.events[0]
    assert first.engage and first.section == 0 and first.band == 0 and first.count == 1
    sample = first.frame - am.NOTCH_LAG
    assert first.index == sample + 1 + LATENCY
    assert result.engaged[first.frame - 1, 0] == 0 and result.engaged[first.frame, 0] == 1
    assert model.event_words(0, 0)[0x00] & 3 == 3


def test_section_waits_for_the_section_before():
    count = 3000
    signal = 600 * np.exp(2j * np.pi * 2e6 / sig.SAMPLE_RATE * np.arange(count))
    adc_i, adc_q = complex_band0(signal)
    model = notch_only()
    band = model.bands[0]
    section = band.sections[0]
    model.run(np.zeros((0, 3)), np.zeros((0, 3)))
    samples = [(int(i) << 3, int(q) << 3, 0) for i, q in zip(adc_i[:, 0], adc_q[:, 0])]

    # held back, the section adapts but neither engages nor counts its dwell
    events = []
    band.stage_notch(0, samples[:2000], model.active[0], 0, events, [0, 0, 0], [0] * 2000)
    assert events == [] and not section.en and section.dwell == 0
    held = section.zi, section.zq
    assert held != (0, 0)

    # a blanked sample holds the dwell even behind a disengaged section
    section.dwell = 5
    band.stage_notch(0, [(0, 0, 1)], model.active[0], 2000, events, [0, 0, 0], [0])
    assert section.dwell == 5
    section.dwell = 0

    # released, it engages once its dwell reaches min_dwell = 64
    band.stage_notch(0, samples[2001:], model.active[0], 2001, events, [0, 0, 0], [1] * (count - 2001))
    assert [(e.engage, e.frame) for e in events] == [(True, 2001 + 64)]


def test_cascade_takes_two_tones():
    count = 60000
    n = np.arange(count)
    signal = (900 * np.exp(2j * np.pi * 3e6 / sig.SAMPLE_RATE * n)
              + 300 * np.exp(-2j * np.pi * 7e6 / sig.SAMPLE_RATE * n)
              + sig.thermal_noise(count, 4.0, seed=9))
    model = block(gain=160, notch_en=7, min_dwell=64)
    model.run(*complex_band0(signal))
    zeros = [am.z0_from_register(s.zi + 1j * s.zq) for s in model.bands[0].sections[:2]]
    angles = sorted(np.angle(z) / (2 * np.pi) * sig.SAMPLE_RATE for z in zeros)
    assert abs(angles[0] + 7e6) < 20e3 and abs(angles[1] - 3e6) < 20e3


# notch at the reset settings

# 4 LSB of noise per component leaves a CW at J/N 50 dB (1,789 LSB) under full scale
RESET_SIGMA = 4.0
RESET_BOUND = 1 + 2.0 ** -(am.BAND_FIELDS["m"][3] + 1)


def run_at_reset(signal, trace_from):
    """Band 0 at the reset settings; returns the run, the notch output by sample and the zeros.

    zeros[k] holds the z register of section k after each frame from trace_from on.
    """
    model = Block(bands=(0,))
    band = model.bands[0]
    notch = []
    zeros = [[] for _ in range(am.NUM_SECTIONS)]
    quant = band.stage_quant
    section_stage = band.stage_notch

    def quant_probe(samples, cfg):
        notch.extend(complex(i, q) / 8 for i, q, _ in samples)
        return quant(samples, cfg)

    def notch_probe(k, samples, cfg, frame0, events, event_count, prev_en):
        head = max(0, min(len(samples), trace_from - frame0))
        out, engaged = section_stage(k, samples[:head], cfg, frame0, events, event_count, prev_en[:head])
        section = band.sections[k]
        for j in range(head, len(samples)):
            one, en = section_stage(k, samples[j:j + 1], cfg, frame0 + j, events, event_count, prev_en[j:j + 1])
            out += one
            engaged += en
            zeros[k].append(complex(section.zi, section.zq) / 2 ** 24)
        return out, engaged

    band.stage_quant = quant_probe
    band.stage_notch = notch_probe
    result = model.run(*complex_band0(signal))
    return result, np.asarray(notch[LATENCY:]), [np.asarray(z) for z in zeros]


@lru_cache(maxsize=None)
def cw_at_reset(jn_db, freq):
    count = 20000
    settled = slice(10000, count)
    noise = sig.thermal_noise(count, RESET_SIGMA, seed=31)
    signal = sig.cw(count, jn_db, freq, RESET_SIGMA, phase=1.0) + noise
    result, notch, zeros = run_at_reset(signal, 0)
    tone = np.exp(2j * np.pi * freq / sig.SAMPLE_RATE)
    zero_error = np.max(np.abs(zeros[0][settled] - tone))
    noise_i, noise_q = sig.quantize(noise)
    span = slice(settled.start, notch.size)
    noise_power = np.mean(noise_i[span] ** 2 + noise_q[span] ** 2)
    excess = 10 * np.log10(np.mean(np.abs(notch[span]) ** 2) / noise_power)
    engaged = bool(np.all(result.engaged[settled, 0] & 1))
    largest = max(float(np.max(np.abs(z))) for z in zeros)
    return zero_error, excess, engaged, largest


JAMMERS = [(jn, freq) for jn in (20, 35, 50) for freq in (0.5e6, -18e6)]


def jammer_id(jammer):
    return "noise" if jammer is None else f"{jammer[0]}dB_{jammer[1] / 1e6:g}MHz"


WEAK_JAMMER = pytest.mark.xfail(strict=True, reason="at J/N 20 dB the gradient noise of mu_shift 10 moves the "
                                "zero up to 5.1e-3 from the tone, though the output stays within 0.5 dB of the noise")
OUTSIDE_BOUND = pytest.mark.xfail(strict=True, reason="every section overshoots to |z0| = 1.04 to 1.06 while it "
                                  "acquires the tone, and sections 1 and 2 stay at 1.02 to 1.03 on the output of "
                                  "section 0")
LINGERING_ENVELOPE = pytest.mark.xfail(strict=True, reason="at J/N 50 dB the ain of section 1 still holds the "
                                       "removed tone when its dwell ends (ain / aout = 5.7 after 4,096 samples at "
                                       "pow_shift 10), so it engages 4,098 samples after section 0 and releases "
                                       "4,097 samples later")


@pytest.mark.parametrize("jammer", [pytest.param(j, marks=WEAK_JAMMER) if j[0] == 20 else j for j in JAMMERS],
                         ids=jammer_id)
def test_cw_zero_converges_at_reset(jammer):
    zero_error, _, _, _ = cw_at_reset(*jammer)
    assert zero_error <= 1e-3, zero_error


@pytest.mark.parametrize("jammer", JAMMERS, ids=jammer_id)
def test_cw_notch_output_at_noise_level_at_reset(jammer):
    _, excess, engaged, _ = cw_at_reset(*jammer)
    assert engaged
    assert abs(excess) <= 1.0, excess


@lru_cache(maxsize=None)
def noise_at_reset():
    result, _, zeros = run_at_reset(sig.thermal_noise(100000, RESET_SIGMA, seed=32), 0)
    return result, max(float(np.max(np.abs(z))) for z in zeros)


def test_noise_engages_no_section():
    result, _ = noise_at_reset()
    assert result.events == []
    assert not result.engaged.any()


@pytest.mark.parametrize("jammer", [None] + [pytest.param(j, marks=OUTSIDE_BOUND) for j in JAMMERS], ids=jammer_id)
def test_zero_stays_inside_bound_at_reset(jammer):
    largest = noise_at_reset()[1] if jammer is None else cw_at_reset(*jammer)[3]
    assert largest <= RESET_BOUND, largest


@lru_cache(maxsize=None)
def one_cw_cascade_at_reset(jn_db, freq):
    count = 50000
    signal = sig.cw(count, jn_db, freq, RESET_SIGMA, phase=1.0) + sig.thermal_noise(count, RESET_SIGMA, seed=33)
    return Block(bands=(0,)).run(*complex_band0(signal))


@pytest.mark.parametrize("jammer", [pytest.param(j, marks=LINGERING_ENVELOPE) if j[0] == 50 else j for j in JAMMERS],
                         ids=jammer_id)
def test_one_cw_engages_section_0_only_at_reset(jammer):
    result = one_cw_cascade_at_reset(*jammer)
    assert [(e.section, e.engage) for e in result.events] == [(0, True)]
    assert not (result.engaged[:, 0] & 6).any()
    assert result.engaged[-1, 0] == 1


def test_disabled_section_lets_the_next_engage():
    count = 6000
    min_dwell = am.BAND_FIELDS["min_dwell"][3]
    signal = sig.cw(count, 50, 0.5e6, RESET_SIGMA, phase=1.0) + sig.thermal_noise(count, RESET_SIGMA, seed=34)
    model = Block(bands=(0,))
    model.configure(0, notch_en=6)
    model.commit(1)
    events = model.run(*complex_band0(signal)).events

    # section 1 engages one frame after section 0 would have, and section 2 still waits behind it
    assert [(e.section, e.engage, e.frame) for e in events] == [(1, True, min_dwell + 1)]


# gain loop

def test_gain_loop_holds_target_fraction():
    count = 1 << 18
    noise = sig.thermal_noise(count, 60.0, seed=11)
    model = block(gain=100, gain_loop=1, gw=10, mag_threshold=4, target=41)
    result = model.run(*complex_band0(noise))
    tail = slice(count // 2, None)
    components = np.concatenate([result.out_i[tail, 0], result.out_q[tail, 0]])
    fraction = np.mean(np.abs(components) >= 4) * 256
    # the loop stops between 7/8 and 9/8 of the target, and one code step moves the fraction by
    # less than a tenth of it here
    assert 41 * 7 / 8 * 0.9 < fraction < 41 * 9 / 8 * 1.1
    assert np.ptp(result.gain[count // 2:, 0]) <= 3


def test_gain_loop_off_holds_code():
    model = block(gain=77)
    result = model.run(*complex_band0(sig.thermal_noise(5000, 300.0, seed=12)))
    assert (result.gain[:, 0] == 77).all()


# statistics

def test_statistics_window_sums():
    count = 1 << 11
    noise = sig.thermal_noise(count, 400.0, seed=13)
    adc_i, adc_q = complex_band0(noise)
    adc_i[100:110, 0] = 2047
    model = block(gain=120, blank_en=1, fixed_mode=1, fixed_threshold=1800, clip_blank=1, pre=1, post=2)
    model.write(am.GLOBAL_REGS["STATS_WINDOW"][0], 9)
    result = model.run(adc_i, adc_q)
    assert [s.frame for s in result.stats] == [511, 1023, 1535, 2047]
    assert [s.seq for s in result.stats] == [1, 2, 3, 4]
    for k, stats in enumerate(result.stats):
        frames = slice(512 * k, 512 * (k + 1))
        band = stats.bands[0]
        power = np.sum(adc_i[frames, 0] ** 2 + adc_q[frames, 0] ** 2)
        assert band.in_power == power >> 9
        clipped = np.sum((np.abs(adc_i[frames, 0] + 0.5) == 2047.5) | (np.abs(adc_q[frames, 0] + 0.5) == 2047.5))
        assert band.clipped == clipped
        out = result.out_i[frames, 0].astype(np.int64) ** 2 + result.out_q[frames, 0].astype(np.int64) ** 2
        assert band.out_power == np.sum(out) >> 1
        assert band.gain_state == 120
    assert result.stats[0].bands[0].blanked >= 12


def test_window_restart():
    model = Block(bands=(0,))
    model.write(am.GLOBAL_REGS["STATS_WINDOW"][0], 8)
    first = model.run(np.zeros((300, 3)), np.zeros((300, 3)))
    model.write(am.GLOBAL_REGS["STATS_WINDOW"][0], 3)
    second = model.run(np.zeros((300, 3)), np.zeros((300, 3)))
    assert [s.frame for s in first.stats] == [255]
    assert [s.frame for s in second.stats] == [555]
    assert model.read(am.GLOBAL_REGS["STATS_WINDOW"][0]) == (3, False)


# registers

def test_register_resets_and_errors():
    model = Block()
    assert model.read(0x000) == (0xC9A7010F, False)
    assert model.read(0x100) == (0xFB, False)
    assert model.read(0x108) == (0x0807D038, False)
    assert model.read(0x10C) == (0x04002808, False)
    assert model.read(0x110) == (0x2030AA06, False)
    assert model.read(0x11C) == (0x294A, False)
    assert model.read(0x160) == (160 << 8, False)
    assert model.read(0x02C) == (0, True)
    assert model.read(0x124) == (0, True)
    assert model.write(0x000, 1) is True
    assert model.write(0x200, 1) is True
    assert model.read(0x00C) == (0, False)


def test_notch_shift_symmetry():
    plus = am.notch_shift([(0.95 * np.exp(2j * np.pi * 0.5e6 / 40e6), 6)], sig.CA_CHIP_RATE)
    minus = am.notch_shift([(0.95 * np.exp(-2j * np.pi * 0.5e6 / 40e6), 6)], sig.CA_CHIP_RATE)
    assert abs(plus[0] - minus[0]) < 1e-6
    assert abs(plus[1] + minus[1]) < 1e-6
    assert abs(plus[1]) > 0.01
    none = am.notch_shift([], sig.CA_CHIP_RATE)
    assert abs(none[0]) < 1e-6 and abs(none[1]) < 1e-9


def test_notch_shift_of_a_narrow_notch_near_the_ca_peak():
    # one section engaged on a tone 0.5 MHz from the L1 center at m = 6 delays C/A by about 64 ns and
    # turns its carrier by about -12 degrees at 1-chip spacing
    z0 = np.exp(2j * np.pi * 0.5e6 / 40e6)
    tau0, theta = am.notch_shift([(z0, 6)], sig.CA_CHIP_RATE, spacing=1.0)
    assert abs(tau0 / sig.CA_CHIP_RATE * 1e9 - 64) < 3
    assert abs(np.degrees(theta) + 12) < 1
