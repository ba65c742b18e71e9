from dataclasses import dataclass

import cocotb
import numpy as np

import aj_model as am
import aj_signals as sig
from aj_bench import REG, Bench, Command, band_reg, check, place, stats_reg, traced_block
from aj_cases import OFF
from test_aj_random import status_problems
from test_aj_stream import (check_live_reads, check_stats, configure, latch_cycles, reads_after_events,
                            stats_commands)

SIGMA = 4.0
CW_JN_DB = 25
PULSE_JN_DB = 30
# envelopes fast enough that dense pulse edges release and engage section 0
EDGE_NOTCH = dict(pow_shift=6, min_dwell=256)
PULSE_SPACING = sig.DME_SPACING_S * sig.SAMPLE_RATE
PULSE_ALPHA = 4.0 * np.log(2.0) / (sig.DME_WIDTH_S * sig.SAMPLE_RATE) ** 2


class RtlMismatch(Exception):
    """The RTL differs from the model, which must fail a test even where its target is a known failure."""


@dataclass
class Pulse:
    """Samples first to last, outside which the pulse adds less than one LSB."""
    first: int
    last: int


def gaussian_pulses(count, firsts, jn_db, seed):
    """DME-shaped pulse pairs from the given first-pulse positions, each pulse with its own phase."""
    amplitude = sig.jammer_amplitude(jn_db, SIGMA)
    centers = np.sort(np.concatenate([firsts, firsts + PULSE_SPACING]))
    rng = np.random.default_rng(seed)
    n = np.arange(count, dtype=np.float64)
    signal = np.zeros(count, dtype=complex)
    reach = np.sqrt(np.log(amplitude) / PULSE_ALPHA)
    pulses = []
    for center in centers:
        signal += amplitude * np.exp(-PULSE_ALPHA * (n - center) ** 2 + 1j * rng.uniform(0, 2 * np.pi))
        pulses.append(Pulse(int(np.ceil(center - reach)), int(np.floor(center + reach))))
    return signal, pulses


def square_pulses(count, starts, lengths, jn_db, freq_hz, seed):
    amplitude = sig.jammer_amplitude(jn_db, SIGMA)
    rng = np.random.default_rng(seed)
    n = np.arange(count)
    signal = np.zeros(count, dtype=complex)
    pulses = []
    for start, length in zip(starts, lengths):
        on = slice(start, start + length)
        phase = rng.uniform(0, 2 * np.pi)
        signal[on] = amplitude * np.exp(1j * (2 * np.pi * freq_hz / sig.SAMPLE_RATE * n[on] + phase))
        pulses.append(Pulse(int(start), int(start) + length - 1))
    return signal, pulses


def by_sample(values, lag):
    """A per-frame model trace of one band indexed by the sample its stage processed."""
    return np.asarray(values)[lag:]


def reference_blank(fields_by_band, adc_i, adc_q):
    """Model blank flags by sample of the same configuration on the input without pulses."""
    model = traced_block()
    for band, fields in enumerate(fields_by_band):
        model.configure(band, **fields)
    model.commit(7, load_gain=True)
    model.run(adc_i, adc_q)
    return [by_sample(b.trace["blank"], am.DECISION_LAG) for b in model.bands]


@dataclass
class Recovery:
    """Blanking after the pulses of one band against the same input without them."""
    checked: int = 0
    samples: int = 0
    excess: int = 0
    longest: int = 0
    late: list = None


def recovery(expected, band, pulses, reference, bound, pre):
    """After each pulse's first raw sample plus bound, blanking must be back at the reference level.

    A raw sample is known from the model where it is a hit or resets the quiet count with no post
    extension running. Every episode starts with a hit, so a pulse without a known raw sample starts
    none, and the check of a pulse runs up to the next pulse's first known raw sample.
    """
    blank = by_sample(expected.blank[:, band], am.DECISION_LAG)
    hit = by_sample(expected.entry["hit"][:, band], am.ENTRY_LAG)
    quiet = by_sample(expected.entry["quiet"][:, band], am.ENTRY_LAG)
    post = by_sample(expected.entry["post"][:, band], am.ENTRY_LAG)
    count = min(blank.size, hit.size, reference.size)
    raw = (hit[:count] != 0) | ((quiet[:count] == 0) & (post[:count] == 0))

    firsts = []
    for pulse in pulses:
        known = np.nonzero(raw[pulse.first:min(pulse.last + 1, count)])[0]
        firsts.append(pulse.first + int(known[0]) if known.size else None)
    starts = [(pulse, first) for pulse, first in zip(pulses, firsts) if first is not None]
    result = Recovery(late=[])
    for k, (pulse, first) in enumerate(starts):
        end = min(starts[k + 1][1] - pre, count) if k + 1 < len(starts) else count
        blanked = np.nonzero(blank[first:end])[0]
        if blanked.size:
            result.longest = max(result.longest, int(blanked[-1]) + 1)
        begin = first + bound
        if end <= begin:
            continue
        seen = int(np.count_nonzero(blank[begin:end]))
        quiet_level = int(np.count_nonzero(reference[begin:end]))
        result.checked += 1
        result.samples += end - begin
        if seen > quiet_level:
            result.excess += seen - quiet_level
            result.late.append((pulse.first, first, begin, seen, quiet_level))
    return result


def engaged_zero(expected, band, pulses):
    """Pulses that find section 0 engaged, and the smallest |z0| the entry sees at a pulse's first sample."""
    engaged = by_sample(expected.engaged[:, band], am.NOTCH_LAG)
    zero = by_sample(expected.entry["zero"][:, band], am.ENTRY_LAG)
    starts = [p.first for p in pulses if p.first < min(engaged.size, zero.size)]
    return (engaged[starts] & 1).astype(bool), float(np.min(np.abs(zero[starts])))


async def blank_run(bench, fields_by_band, signals, quiet_signals, pulses_by_band, engaged_always):
    """Play the bands with statistics and event reads and check them against the model; returns the
    problems of the recovery after the pulses."""
    await configure(bench, fields_by_band)
    await bench.write(REG["STATS_WINDOW"], 10)
    adc_i, adc_q = sig.adc_bands(signals)
    quiet_i, quiet_q = sig.adc_bands(quiet_signals)
    count = adc_i.shape[0]
    gaps = np.where(np.arange(count) % 5 == 0, 10, 9)
    start = bench.now() + 60
    planned = bench.preview(bench.prepare(adc_i, adc_q, gaps, start))
    run = bench.prepare(adc_i, adc_q, gaps, start,
                        place(stats_commands(latch_cycles(planned)), reads_after_events(planned)))
    expected = await play_and_match(bench, run)
    return recovery_problems(expected, fields_by_band, quiet_i, quiet_q, pulses_by_band, engaged_always,
                             bench.log)


async def play_and_match(bench, run, *checks):
    """Play the run and match outputs, statistics, live reads, the given checks and the testbench
    assertions with the model; returns the model's results."""
    mismatches = []
    expected = await bench.play_and_check(run, mismatches)
    check_stats(run, expected, mismatches)
    check_live_reads(run, expected, mismatches)
    for check in checks:
        check(run, expected, mismatches)
    for problem in mismatches[:20]:
        bench.log.error(problem)
    if mismatches:
        raise RtlMismatch(f"{len(mismatches)} problems, first: {mismatches[0]}")
    return expected


def recovery_problems(expected, fields_by_band, quiet_i, quiet_q, pulses_by_band, engaged_always, log):
    problems = []
    reference = reference_blank(fields_by_band, quiet_i, quiet_q)
    for band, fields in enumerate(fields_by_band):
        cfg = am.BandConfig.from_words(am.band_words(**fields))
        pre = am.clamp(cfg.pre, 0, am.MAX_PRE)
        bound = am.clamp(cfg.max_run, 2, 65535) + pre + cfg.post
        pulses = pulses_by_band[band]
        engaged, smallest = engaged_zero(expected, band, pulses)
        if not engaged[0] or (engaged_always and not engaged.all()) or smallest <= 0.99:
            problems.append(f"band {band}: section 0 engaged at {np.count_nonzero(engaged)} of {engaged.size} "
                            f"pulses and at the first {bool(engaged[0])}, smallest |z0| {smallest:.5f}")
        result = recovery(expected, band, pulses, reference[band], bound, pre)
        trips = sum(1 for _, n in expected.continuous if n == band)
        log.info(f"band {band} (pre {pre}, post {cfg.post}): {len(pulses)} pulses, {np.count_nonzero(engaged)} on "
                 f"an engaged section 0, {result.checked} followed by {result.samples} samples to check; blanking "
                 f"ended at most {result.longest} samples after a pulse's first raw sample (bound {bound}), "
                 f"smallest |z0| {smallest:.5f}, {trips} trips")
        if result.excess:
            problems.append(f"band {band}: {result.excess} samples blanked over the no-interference level later "
                            f"than {bound} samples after a pulse's first raw sample, first (pulse, first raw, "
                            f"from, blanked, reference) {result.late[0]}")
        if not result.checked:
            problems.append(f"band {band}: no pulse is followed by samples to check")
    return problems


def pulse_pairs_on_cw():
    """Dense pairs first, then pairs far enough apart that blanking must recover between them."""
    count = 30000
    fields = [dict(EDGE_NOTCH, gain=150)] * 3
    signals, quiet_signals, pulses_by_band = [], [], []
    for band in range(3):
        dense = sig.dme_pulse_times(10000, 60 + band, pair_rate=40000, start=4000)
        sparse = np.arange(15000, count - 1500, 2600) + 300.0 * band
        pulses, found = gaussian_pulses(count, np.concatenate([dense, sparse]), PULSE_JN_DB, 70 + band)
        quiet = (sig.cw(count, CW_JN_DB, 2e6, SIGMA, phase=1.0 + band)
                 + sig.thermal_noise(count, SIGMA, 80 + band))
        signals.append(quiet + pulses)
        quiet_signals.append(quiet)
        pulses_by_band.append(found)
    return fields, signals, quiet_signals, pulses_by_band


def long_pulses(part):
    """Square pulses of 1 to 2,000 samples on three CWs, pre and post at their limits across the bands."""
    lengths = [1, 2, 5, 40, 300, 1000, 1100, 2000]
    limits = [(0, 0), (8, 255), (0, 255), (8, 0), (8, 255), (0, 0)]
    tones = [2e6, -5.3e6, 0.7e6]
    offsets = [0.0, 1.1e6, -0.4e6]
    fields, orders, starts = [], [], []
    for band in range(3):
        pre, post = limits[3 * part + band]
        fields.append(dict(EDGE_NOTCH, pre=pre, post=post, gain=150))
        gap = am.BAND_FIELDS["max_run"][3] + pre + post + 600
        order = lengths if (part + band) % 2 == 0 else lengths[::-1]
        orders.append(order)
        starts.append(3000 + np.concatenate([[0], np.cumsum([length + gap for length in order[:-1]])]))
    count = max(int(first[-1]) + order[-1] + 1900 for first, order in zip(starts, orders))
    signals, quiet_signals, pulses_by_band = [], [], []
    for band in range(3):
        quiet = (sig.cw(count, CW_JN_DB, tones[band], SIGMA, phase=0.4 + band)
                 + sig.thermal_noise(count, SIGMA, 90 + 3 * part + band))
        pulses, found = square_pulses(count, starts[band], orders[band], PULSE_JN_DB, offsets[band],
                                      95 + 3 * part + band)
        signals.append(quiet + pulses)
        quiet_signals.append(quiet)
        pulses_by_band.append(found)
    return fields, signals, quiet_signals, pulses_by_band


@cocotb.test()
async def test_blank_ends_after_pulse_on_cw(dut):
    """Pulse pairs on a CW that section 0 has taken, first dense and then apart: each pulse's blanking
    ends within max_run + pre + post samples of its first raw sample."""
    bench = Bench(dut, seed=30)
    await bench.start()
    check(await blank_run(bench, *pulse_pairs_on_cw(), engaged_always=False), bench.log)


# Known failure: a blank of a few hundred samples or more turns the section's prediction by the zero's
# angle error times its length, the zero steps off the CW once it adapts again, and the blanker's
# prediction error starts a new episode within 32 samples of the end of the pulse's episode, which
# blanks up to its trip (see the README's known issues). A mismatch with the model still fails it.
@cocotb.test(expect_fail=True)
async def test_long_pulses_engaged_zero(dut):
    """Square pulses of 1 to 2,000 samples on an engaged zero, with pre and post at their limits."""
    bench = Bench(dut, seed=31)
    problems = []
    for part in range(2):
        await bench.start()
        problems += await blank_run(bench, *long_pulses(part), engaged_always=True)
    check(problems, bench.log)


# episodes, commits and the unit-gain hold

STATUS_ALL = 0x3F
HOLD_SIGMA = 2.0


def strobe_plan(bench, count):
    gaps = np.where(np.arange(count) % 5 == 0, 10, 9)
    start = bench.now() + 60
    return gaps, start, start + np.concatenate([[0], np.cumsum(gaps[:-1])])


async def setup_bands(bench, fields_by_band):
    await configure(bench, fields_by_band)
    await bench.write(REG["STATS_WINDOW"], 9)
    await bench.write(REG["IRQ_ENABLE"], 1 << am.ST_CONTINUOUS)
    await bench.write(REG["STATUS"], STATUS_ALL)


async def checked_play(bench, adc_i, adc_q, gaps, start, fixed=(), status_every=0):
    """Play with the fixed accesses and with statistics, event and STATUS reads placed around them, and
    match every RTL result with the model; returns the run and the model's results."""
    planned = bench.preview(bench.prepare(adc_i, adc_q, gaps, start, fixed))
    flexible = stats_commands(latch_cycles(planned)) + reads_after_events(planned)
    if status_every:
        for frame in range(status_every, len(planned.frames), status_every):
            at = int(planned.frame_cycles[frame])
            flexible += [Command(at, REG["STATUS"], write=False), Command(at, REG["STATUS"], STATUS_ALL)]
    run = bench.prepare(adc_i, adc_q, gaps, start, place(list(fixed), flexible))
    expected = await play_and_match(
        bench, run, lambda run, expected, problems: status_problems(run, expected, 1 << am.ST_CONTINUOUS, problems))
    return run, expected


def trips_of(expected, band):
    return [int(frame - expected.frames[0]) for frame, n in expected.continuous if n == band]


def fading_tones(cycles, freq, seed, gap=1400):
    """Per cycle a tone that rises from 20 LSB to its level, holds it, ramps geometrically at the given
    ratio and stops at the end of a clipped pulse; returns the signal and the pulses."""
    envelope, pulsed, pulses = [], [], []
    for level, ratio, ramp, length in cycles:
        rise = list(20.0 * (level / 20.0) ** (np.arange(1, 251) / 250)) + [level] * 600
        rise += list(level * ratio ** np.arange(1, ramp + 1))
        first = len(envelope) + len(rise)
        pulses.append(Pulse(first, first + length - 1))
        envelope += rise + [rise[-1]] * length + [0.0] * gap
        pulsed += [0.0] * len(rise) + [1.0] * length + [0.0] * gap
    n = np.arange(len(envelope))
    rng = np.random.default_rng(seed)
    tone = np.asarray(envelope) * np.exp(1j * (2 * np.pi * freq / sig.SAMPLE_RATE * n + rng.uniform(0, 2 * np.pi)))
    pulse = 5000.0 * np.asarray(pulsed) * np.exp(1j * (2 * np.pi * -3.1e6 / sig.SAMPLE_RATE * n
                                                       + rng.uniform(0, 2 * np.pi)))
    return tone + pulse + sig.thermal_noise(len(n), HOLD_SIGMA, seed), pulses


# m, tone level, ramp ratio and length, pulse lengths, threshold over the level at the pulse, |z0| range
HOLD_CASES = [
    (1, 1500.0, 0.95, 22, (300, 600), 0.92, (0.9, 0.955)),
    (1, 450.0, 1.035, 35, (500, 800), 1.03, (1.02, 1.07)),
    (2, 450.0, 1.026, 47, (500, 800), 1.025, (1.02, 1.04)),
]


@cocotb.test()
async def test_hold_far_from_the_unit_circle(dut):
    """Clipped pulses held at unit gain by zeros at about 0.95 and beyond 1.02 (m = 1 and 2), with the tone
    ending at each pulse's end, so that the held predictions decide the output and the episode after it."""
    bench = Bench(dut, seed=32)
    await bench.start()
    fields, signals, pulses = [], [], []
    for band, (m, level, ratio, ramp, lengths, over, _) in enumerate(HOLD_CASES):
        # the fixed threshold sits a few percent from the tone's level at the pulse, so the gain of the
        # held prediction decides whether the episode goes on once the tone has stopped
        threshold = int(round(level * ratio ** ramp * over))
        fields.append(dict(OFF, blank_en=1, clip_blank=1, fixed_mode=1, fixed_threshold=threshold, pre=2, post=4,
                           max_run=1000, notch_en=1, m=m, mu_shift=4, pow_shift=4, min_dwell=64, engage_ratio=0,
                           release_ratio=0, gain=224))
        signal, found = fading_tones([(level, ratio, ramp, length) for length in lengths], (1.5e6, -2.2e6, 0.8e6)[band],
                                     40 + band)
        signals.append(signal)
        pulses.append(found)
    count = max(len(s) for s in signals)
    signals = [np.concatenate([s, sig.thermal_noise(count - len(s), HOLD_SIGMA, 9)]) for s in signals]
    await setup_bands(bench, fields)
    adc_i, adc_q = sig.adc_bands(signals)
    gaps, start, _ = strobe_plan(bench, count)
    _, expected = await checked_play(bench, adc_i, adc_q, gaps, start)

    problems = []
    for band, (m, *_, (low, high)) in enumerate(HOLD_CASES):
        zero = np.abs(by_sample(expected.entry["zero"][:, band], am.ENTRY_LAG))
        engaged = by_sample(expected.engaged[:, band], am.NOTCH_LAG) & 1
        hit = by_sample(expected.entry["hit"][:, band], am.ENTRY_LAG)
        for pulse in pulses[band]:
            # the entry sees section 0 eleven samples late, so take the zero once the blank holds it
            held = float(zero[pulse.first + 20])
            after = np.nonzero(hit[pulse.last + 1:] == 0)[0]
            bench.log.info(f"band {band} (m {m}): pulse at {pulse.first}, {pulse.last - pulse.first + 1} samples, "
                           f"|z0| {held:.4f}, hits for {int(after[0]) if after.size else 'all'} samples after it")
            if not engaged[pulse.first] or not low <= held <= high:
                problems.append(f"band {band}: pulse at {pulse.first} finds section 0 engaged {engaged[pulse.first]} "
                                f"with |z0| {held:.4f}, expected within {low} to {high}")
            if not hit[pulse.first + 2:pulse.last + 1].all():
                problems.append(f"band {band}: the clipped pulse at {pulse.first} is not a hit throughout")
    check(problems, bench.log)


def offset_pulses(count, firsts, length, amplitude, offset, freq, seed):
    """Square pulses that carry a DC term of their own, on noise with a DC offset."""
    n = np.arange(count)
    rng = np.random.default_rng(seed)
    signal = sig.thermal_noise(count, SIGMA, seed) + complex(35, -20)
    pulses = []
    for first in firsts:
        on = slice(first, first + length)
        signal[on] += amplitude * np.exp(1j * (2 * np.pi * freq / sig.SAMPLE_RATE * n[on] + rng.uniform(0, 2 * np.pi)))
        signal[on] += offset
        pulses.append(Pulse(int(first), int(first) + length - 1))
    return signal, pulses


@cocotb.test()
async def test_dc_hold_after_a_hit_without_post(dut):
    """With post 0 the DC estimate holds through a pulse only on the hit of the entry's previous frame:
    a clipped pulse, a strong one and one over the fixed threshold, each with a DC term."""
    bench = Bench(dut, seed=33)
    await bench.start()
    count = 6000
    firsts = np.arange(800, count - 600, 900)
    common = dict(OFF, dc_en=1, dc_shift=8, blank_en=1, pre=2, post=0, gain=210)
    fields = [dict(common, clip_blank=1), dict(common, factor=0x30, floor_shift=6),
              dict(common, fixed_mode=1, fixed_threshold=200)]
    cases = [(firsts, 120, 4000.0, complex(900, -500), 1.3e6), (firsts + 300, 150, 1200.0, complex(300, 250), -2.1e6),
             (firsts + 150, 80, 700.0, complex(-250, 180), 0.6e6)]
    signals, pulses = [], []
    for band, (starts, length, amplitude, offset, freq) in enumerate(cases):
        signal, found = offset_pulses(count, starts, length, amplitude, offset, freq, 1 + band)
        signals.append(signal)
        pulses.append(found)
    await setup_bands(bench, fields)
    adc_i, adc_q = sig.adc_bands(signals)
    gaps, start, _ = strobe_plan(bench, count)
    _, expected = await checked_play(bench, adc_i, adc_q, gaps, start)

    problems = []
    for band in range(am.NUM_BANDS):
        hit = by_sample(expected.entry["hit"][:, band], am.ENTRY_LAG)
        post = by_sample(expected.entry["post"][:, band], am.ENTRY_LAG)
        if post.any():
            problems.append(f"band {band}: the post extension ran with post 0")
        for pulse in pulses[band]:
            hits = int(np.count_nonzero(hit[pulse.first:pulse.last + 1]))
            if hits < pulse.last - pulse.first - 3:
                problems.append(f"band {band}: {hits} hits in the pulse at {pulse.first}, expected it held throughout")
    check(problems, bench.log)


def episodes(run_count):
    """(first, end) frame ranges over which the run counter is above zero."""
    active = np.concatenate([[0], (np.asarray(run_count) > 0).astype(np.int8), [0]])
    edges = np.diff(active)
    return list(zip(np.nonzero(edges == 1)[0], np.nonzero(edges == -1)[0]))


@cocotb.test()
async def test_quiet_tail_never_trips(dut):
    """DME-like pairs at 60 dB with post 255: a tail that takes the run to max_run - 1 ends without a trip,
    at the reset max_run and below it, and only a raw sample that comes after such a tail trips."""
    bench = Bench(dut, seed=34)
    count = 8200
    problems = []
    plays = [([{}, dict(max_run=1000), dict(max_run=950, pre=4)], (11, 12, 13), False),
             ([dict(max_run=430), dict(max_run=450), dict(max_run=470)], (21, 22, 23), True)]
    for changes, seeds, tripping in plays:
        await bench.start()
        fields = [dict(change, post=255, gain=150) for change in changes]
        signals, pulses = [], []
        for band in range(am.NUM_BANDS):
            pairs, found = gaussian_pulses(count, np.array([1000.0, 3500.0, 6000.0]) + 170 * band, 60,
                                           70 + seeds[band])
            signals.append(pairs + sig.thermal_noise(count, SIGMA, 80 + seeds[band]))
            pulses.append(found)
        await setup_bands(bench, fields)
        adc_i, adc_q = sig.adc_bands(signals)
        gaps, start, _ = strobe_plan(bench, count)
        run, expected = await checked_play(bench, adc_i, adc_q, gaps, start, status_every=100)
        status = await bench.read(REG["STATUS"])

        for band, change in enumerate(changes):
            max_run = change.get("max_run", am.BAND_FIELDS["max_run"][3])
            run_count = expected.entry["run"][:, band]
            tripped = trips_of(expected, band)
            tails = [int(run_count[first:end].max()) for first, end in episodes(run_count)]
            bench.log.info(f"play {int(tripping)} band {band} (max_run {max_run}): episodes reach {tails}, "
                           f"trips at frames {tripped}")
            if not tripping:
                if tripped or status >> am.ST_CONTINUOUS & 1:
                    problems.append(f"band {band}: trips at {tripped}, STATUS {status:#x}, expected no trip")
                if "max_run" in change and tails != [max_run - 1] * (len(pulses[band]) // 2):
                    problems.append(f"band {band}: episodes reach {tails}, expected each tail at {max_run - 1}")
                clipped = (np.abs(adc_i[:, band]) >= 2047) | (np.abs(adc_q[:, band]) >= 2047)
                blank = by_sample(expected.blank[:, band], am.DECISION_LAG)
                out = (run.out_words[am.LATENCY:] >> 8 * band) & 0xFF
                for pulse in pulses[band]:
                    body = pulse.first + np.nonzero(clipped[pulse.first:pulse.last + 1])[0]
                    if not body.size or not blank[body].all() or out[body].any():
                        problems.append(f"band {band}: the clipped body of the pulse at {pulse.first} is not "
                                        f"blanked throughout")
            else:
                if len(tripped) != len(pulses[band]) // 2:
                    problems.append(f"band {band}: trips at {tripped}, expected one in each pair")
                for frame in tripped:
                    if list(run_count[frame - 2:frame]) != [max_run - 1] * 2:
                        problems.append(f"band {band}: the trip at frame {frame} follows the run "
                                        f"{list(run_count[frame - 2:frame])}, expected {max_run - 1} held over "
                                        f"a sample that is not raw")
    check(problems, bench.log)


def tone_bursts(count, spans, freq, seed, amplitude=800.0):
    n = np.arange(count)
    rng = np.random.default_rng(seed)
    signal = sig.thermal_noise(count, SIGMA, seed)
    for first, end in spans:
        on = slice(first, end)
        signal[on] += amplitude * np.exp(1j * (2 * np.pi * freq / sig.SAMPLE_RATE * n[on] + rng.uniform(0, 2 * np.pi)))
    return signal


def commit_at(cycles, frame, band, fields):
    """Staging writes of CTRL and BLANK_EXTEND and a commit of the band that lands at the given frame."""
    words = am.band_words(**fields)
    before = int(cycles[frame - 1])
    return [Command(before - 8, band_reg(band, "CTRL"), words[am.BAND_REGS["CTRL"]]),
            Command(before - 6, band_reg(band, "BLANK_EXTEND"), words[am.BAND_REGS["BLANK_EXTEND"]]),
            Command(before + 2, REG["COMMIT"], 1 << band, tag=("commit", band, frame))]


EPISODE_BASE = dict(OFF, blank_en=1, fixed_mode=1, fixed_threshold=300, pre=3, post=20, max_run=400, gain=150)
EPISODE_SPANS = [[(300, 3300)], [(300, 1800), (2600, 4600)], [(300, 600), (860, 890), (1500, 2600), (3400, 3700)]]


def episode_commits(run_so_far):
    """(band, frame, fields, effect, trips): effect is "ends", "keeps", "off" or "on"; trips tells whether the
    episode that a commit starts inside a burst trips at max_run."""
    tail = dict(EPISODE_BASE, post=255)
    return [
        (0, 1000, dict(EPISODE_BASE, post=21), "ends", True),
        (0, 1600, dict(EPISODE_BASE, post=21), "keeps", False),
        # pre 3, 9 and 10 all differ as written, though 9 and 10 both clamp to 8
        (0, 2200, dict(EPISODE_BASE, post=21, pre=9), "ends", True),
        (0, 2800, dict(EPISODE_BASE, post=21, pre=10), "ends", True),
        (1, 600, dict(EPISODE_BASE, max_run=run_so_far), "ends", True),
        (1, 3300, dict(EPISODE_BASE, max_run=run_so_far), "keeps", False),
        (1, 3500, dict(EPISODE_BASE, max_run=700), "ends", True),
        (2, 800, dict(tail, post=200), "ends", False),
        (2, 1700, dict(tail, post=200, blank_en=0), "off", False),
        (2, 1900, dict(tail, post=200), "on", True),
        (2, 3550, dict(tail, post=200, blank_en=0), "off", False),
        (2, 3560, dict(tail, post=200), "on", False),
    ]


@cocotb.test()
async def test_commit_inside_an_episode(dut):
    """Commits of post, pre and max_run inside an episode end it, max_run written equal to the run so far
    and raised after a trip among them, a commit of the same values keeps it, and the blanker turned off
    and on inside one holds and then clears it."""
    bench = Bench(dut, seed=35)
    await bench.start()
    count = 5000
    signals = [tone_bursts(count, spans, (1.1e6, -2.3e6, 3.7e6)[band], 50 + band)
               for band, spans in enumerate(EPISODE_SPANS)]
    await setup_bands(bench, [EPISODE_BASE, EPISODE_BASE, dict(EPISODE_BASE, post=255)])
    adc_i, adc_q = sig.adc_bands(signals)
    gaps, start, cycles = strobe_plan(bench, count)

    def accesses(commits):
        return [cmd for band, frame, fields, *_ in commits for cmd in commit_at(cycles, frame, band, fields)]

    # the run so far comes from the model, and the staged max_run does not change it before the commit
    planned = bench.preview(bench.prepare(adc_i, adc_q, gaps, start, accesses(episode_commits(2))))
    run_so_far = int(planned.entry["run"][599, 1])
    commits = episode_commits(run_so_far)
    run, expected = await checked_play(bench, adc_i, adc_q, gaps, start, accesses(commits), status_every=50)

    problems = []
    landed = {cmd.tag: expected.frames_before(cmd.done + 1) for cmd in run.commands
              if isinstance(cmd.tag, tuple) and cmd.tag[0] == "commit"}
    landed = [landed[("commit", band, frame)] for band, frame, *_ in commits]
    for (band, frame, fields, effect, trips), at in zip(commits, landed):
        run_count = expected.entry["run"][:, band]
        hit = expected.entry["hit"][:, band]
        tripped = trips_of(expected, band)
        before, after = int(run_count[at - 1]), int(run_count[at])
        bench.log.info(f"band {band} commit at frame {at} ({effect}): run {before} before, {after} after")
        if at != frame:
            problems.append(f"band {band}: the commit planned for frame {frame} landed at frame {at}")
        if effect in ("ends", "on") and not (before > 0 and after <= 1):
            problems.append(f"band {band}: run {before} before and {after} after the commit at frame {at}, "
                            f"expected an open episode that ends there")
        if (band, frame) == (1, 600) and before != run_so_far:
            problems.append(f"band 1: max_run written as {run_so_far} meets the run at {before}")
        if effect == "keeps" and after < before:
            problems.append(f"band {band}: the commit of unchanged values at frame {at} moved the run from "
                            f"{before} to {after}")
        following = [later for (other, *_), later in zip(commits, landed) if other == band and later > at]
        end = min(following, default=len(run_count))
        inside = [t for t in tripped if at <= t < end]
        if trips:
            max_run = am.clamp(fields["max_run"], 2, 65535)
            if inside[:1] != [at + max_run - 1]:
                problems.append(f"band {band}: trips {inside} after the commit at frame {at}, expected the first at "
                                f"{at + max_run - 1}")
        elif inside:
            problems.append(f"band {band}: trips {inside} after the commit at frame {at}, expected none")
        if effect == "off" and (hit[at:end].any() or run_count[end - 1] != before):
            problems.append(f"band {band}: with the blanker off from frame {at}, hits {int(hit[at:end].sum())} "
                            f"and the run went from {before} to {int(run_count[end - 1])}")
    burst = by_sample(expected.blank[:, 2], am.DECISION_LAG)[860:890]
    if not burst.all():
        problems.append(f"band 2: the burst after the commit in the tail has {int(burst.sum())} of 30 samples blanked")
    check(problems, bench.log)


# hits right after reset

GAIN_WINDOW = 1 << am.BAND_FIELDS["gw"][3]
# the gain loop counts samples -15 to -1 and, after the blank, samples 44 on
FIRST_GAIN_END = GAIN_WINDOW - am.QUANT_LAG + 44 - 1


@cocotb.test()
async def test_hits_in_the_first_samples(dut):
    """Full-scale samples 0 to 3 at the reset values blank samples 0 to 43 and none before sample 0, so the
    first window counts 44 blanked samples and every gain window closes on its own sample."""
    bench = Bench(dut, seed=36)
    await bench.start()
    count = 6000
    adc_i, adc_q = sig.adc_bands([sig.thermal_noise(count, 60.0, 60 + band) for band in range(am.NUM_BANDS)])
    adc_i[:4] = 2047
    await bench.write(REG["STATS_WINDOW"], 8)
    gaps, start, cycles = strobe_plan(bench, count)

    # STATE four frames after each window's end, where a window that closed late still shows the old code
    ends = FIRST_GAIN_END + GAIN_WINDOW * np.arange(5)
    reads = [Command(int(cycles[end + am.QUANT_LAG + 4]) + 2 * band, band_reg(band, "STATE"), write=False,
                     tag=("state", band)) for end in ends for band in range(am.NUM_BANDS)]
    run, expected = await checked_play(bench, adc_i, adc_q, gaps, start, reads)

    problems = []
    for band in range(am.NUM_BANDS):
        read = [cmd.rdata for cmd in run.commands if cmd.tag == ("stats", 0, stats_reg(band, "BLANKED"))]
        modeled = expected.stats[0].bands[band].blanked
        if read != [44] or modeled != 44:
            problems.append(f"band {band}: BLANKED of the first window read {read}, modeled {modeled}, expected 44")
        gain = expected.gain[:, band].astype(np.int64)
        steps = np.nonzero(np.diff(gain))[0] + 1 - am.QUANT_LAG
        bench.log.info(f"band {band}: BLANKED {read}, gain steps after samples {steps.tolist()}")
        if steps.tolist() != ends.tolist():
            problems.append(f"band {band}: gain steps after samples {steps.tolist()}, expected {ends.tolist()}")
    check(problems, bench.log)
