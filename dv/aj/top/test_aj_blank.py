from dataclasses import dataclass

import cocotb
import numpy as np

import aj_model as am
import aj_signals as sig
from aj_bench import REG, Bench, check, place, traced_block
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
    await bench.arm(run)
    await bench.finish(run)
    expected = bench.expect(run)

    mismatches = []
    bench.check_commands(run.commands, mismatches)
    bench.check_outputs(run, expected, mismatches)
    check_stats(run, expected, mismatches)
    check_live_reads(run, expected, mismatches)
    bench.check_tb(mismatches)
    problems = recovery_problems(expected, fields_by_band, quiet_i, quiet_q, pulses_by_band, engaged_always,
                                 bench.log)
    for problem in mismatches[:20]:
        bench.log.error(problem)
    if mismatches:
        raise RtlMismatch(f"{len(mismatches)} problems, first: {mismatches[0]}")
    return problems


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
