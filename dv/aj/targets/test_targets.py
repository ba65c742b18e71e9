import numpy as np
import pytest

import target_cases as cases
import aj_fast
import aj_model as am
import aj_scene as sc
import aj_signals as sg
from aj_scene import L1, L5

MATCH_FRAMES = sc.MATCH_FRAMES
SHORT_FRAMES = 120000
QUIET_LOSS_DB = 0.2
QUIET_BLANKED = 1e-4
ONE_CW_LOSS_DB = 1.5
FORMULA_TOLERANCE_DB = 1.0
FORMULA_LARGE_DB = 11.0
FORMULA_FLOOR_DB = 10.0
THREE_CW_LOSS_DB = 2.5
SWITCH_SAMPLES = 10000
SWITCH_POWER_DB = 1.0
POWER_WINDOW = 8192
SWEPT_LOSS_DB = 3.0
PULSE_EXCESS_DB = 0.5
PULSE_LOSS_DB = 1.5
CW_PULSE_LOSS_DB = 2.5
SHIFT_FRACTION = 0.1
SHIFT_FLOOR_S = 1e-9
CARRIER_HZ = {L1: 1575.42e6, L5: 1176.45e6}
CHIP_RATE = {L1: sg.CA_CHIP_RATE, L5: sg.L5_CHIP_RATE}

# Noise moves the envelope of a pulse sample by at most this many sigma, except in about one sample in
# 3,000. Only the few samples at each pulse edge depend on it, so the bound on the total holds.
NOISE_REACH_SIGMAS = 4.0
ENV_OVER_MAGNITUDE = 1.118


@pytest.fixture(scope="module")
def scenes():
    built = {}

    def get(band):
        if band not in built:
            scene = sc.Scene(band)
            scene.measure_reference()
            print(f"\nreference {'L1 C/A' if band == L1 else 'L5'}: C/N0 through the block with every mitigation "
                  f"off {' '.join(f'{x:.2f}' for x in scene.cn0())} dB-Hz")
            built[band] = scene
        return built[band]
    return get


# known failures, each in the known-issues table of the README
REQUANTIZED = "the 4-bit requantization adds 1.4 to 3.4 dB to the formula with the mitigation off"
KNOWN = {
    "cw_50db_500khz": "the adapting zero leaves about 2 dB of loss at 0.5 MHz and J/N 50 dB",
    "off_cw_20db_2000khz": REQUANTIZED,
    "off_cw_20db_18000khz": REQUANTIZED,
    "swept_cw": "the zero lags the sweep and leaves about 3.3 dB",
    "shift_ca_500khz": "the adapting zero changes the response, and the shift is 40% above the prediction",
}


def cases_of(group):
    return [pytest.param(case, id=case.name, marks=pytest.mark.xfail(strict=True, raises=AssertionError,
                                                                  reason=KNOWN[case.name]))
            if case.name in KNOWN else pytest.param(case, id=case.name) for case in group]


def figure(name, text):
    print(f"\n{name}: {text}")


def measured(scene, case, zero_log=0):
    return cases.run(scene, case, MATCH_FRAMES, zero_log)


def settled(scene, run):
    """Engaged masks over the measured dumps, by frame."""
    return run.engaged[scene.settle + am.LATENCY:]


@pytest.mark.parametrize("case", cases_of(cases.QUIET))
def test_no_interference(scenes, case):
    """Every mitigation on at the reset values, on noise and satellites only."""
    scene = scenes(case.band)
    run, _, _ = measured(scene, case)
    loss = scene.loss(run)
    blanked = np.count_nonzero(run.blank) / run.blank.size
    figure(case.name, f"loss {loss}, blanked fraction {blanked:.2e}, engaged frames "
           f"{np.count_nonzero(run.engaged)}")
    assert loss.db <= QUIET_LOSS_DB and not loss.floor
    assert not run.engaged.any()
    assert blanked <= QUIET_BLANKED


@pytest.mark.parametrize("case", cases_of(cases.ONE_CW))
def test_one_cw(scenes, case):
    scene = scenes(case.band)
    run, _, _ = measured(scene, case)
    loss = scene.loss(run)
    engaged = settled(scene, run)
    figure(case.name, f"loss {loss}, engaged over the dumps {np.mean(engaged > 0):.3f}, events {len(run.events)}")
    assert (engaged > 0).all(), "no section engaged through the measured dumps"
    assert loss.db <= ONE_CW_LOSS_DB and not loss.floor


@pytest.mark.parametrize("case", cases_of(cases.OFF_CW))
def test_one_cw_mitigation_off(scenes, case):
    scene = scenes(case.band)
    run, _, _ = measured(scene, case)
    loss = scene.loss(run)
    jn_db, freq_hz, _ = case.tones[0]
    formula = sc.formula_loss_db(jn_db, freq_hz, sg.CA_CHIP_RATE)
    figure(case.name, f"loss {loss}, formula {formula:.2f} dB")
    if formula > FORMULA_LARGE_DB:
        assert loss.db >= FORMULA_FLOOR_DB
    else:
        assert not loss.floor and abs(loss.db - formula) <= FORMULA_TOLERANCE_DB


@pytest.mark.parametrize("case", cases_of(cases.THREE_CW))
def test_three_cw(scenes, case):
    scene = scenes(case.band)
    run, _, _ = measured(scene, case)
    loss = scene.loss(run)
    masks = np.bincount(settled(scene, run), minlength=8)
    figure(case.name, f"loss {loss}, engaged masks over the dumps {masks.tolist()}")
    assert loss.db <= THREE_CW_LOSS_DB and not loss.floor


def switch_runs(case):
    scene = case.scene(SHORT_FRAMES)
    adc_i, adc_q = scene.interfered(case.interference(scene.count))
    problems, _ = sc.model_match(adc_i, adc_q, case.band, case.fields, am.RESET_GAIN, MATCH_FRAMES)
    if problems:
        raise sc.ModelMismatch(f"{case.name}: compiled model against aj_model: {problems}")
    quiet_i, quiet_q = scene.interfered(None)
    return aj_fast.run_band(adc_i, adc_q, case.cfg), aj_fast.run_band(quiet_i, quiet_q, case.cfg)


def notch_power(run, first, count):
    """Mean power after the notches of non-blanked samples first to first + count - 1."""
    frames = slice(first + am.LATENCY, first + am.LATENCY + count)
    keep = ~run.notch_blank[frames]
    power = run.notch_i[frames].astype(np.float64) ** 2 + run.notch_q[frames].astype(np.float64) ** 2
    return power[keep].mean() / 64.0, np.count_nonzero(keep)


@pytest.mark.parametrize("case", cases_of(cases.SWITCH_ON))
def test_cw_switch_on(case):
    """Blanker on at its reset values: the run bound ends blanking and a section takes the CW."""
    run, quiet = switch_runs(case)
    first = cases.SWITCH_ON_SAMPLE + SWITCH_SAMPLES
    power, kept = notch_power(run, first, POWER_WINDOW)
    reference, _ = notch_power(quiet, first, POWER_WINDOW)
    excess = 10 * np.log10(power / reference)
    engaged = run.engaged[first + am.LATENCY:]
    engage_frames = [e[0] for e in run.events if e[2]]
    figure(case.name, f"power after the notches {excess:+.2f} dB against no interference, "
           f"{kept} of {POWER_WINDOW} samples kept, first engage at sample "
           f"{engage_frames[0] - am.NOTCH_LAG if engage_frames else None}, blanker runs ended at "
           f"{(run.continuous - am.ENTRY_LAG).tolist()}")
    assert (engaged > 0).all(), f"not engaged from {SWITCH_SAMPLES} samples after switch-on"
    assert abs(excess) <= SWITCH_POWER_DB


@pytest.mark.parametrize("case", cases_of(cases.LONG_RUN))
def test_long_run_bound(case):
    """A run longer than max_run blanks max_run - 1 hits widened by pre and post, and sets CONTINUOUS."""
    run, quiet = switch_runs(case)
    cfg = case.cfg
    expected = cfg.max_run - 1 + cfg.pre + cfg.post
    blanked = int(np.count_nonzero(run.blank))
    figure(case.name, f"blanked {blanked} (expected {expected}), runs reaching max_run at "
           f"{(run.continuous - am.ENTRY_LAG).tolist()}, quiet run blanked {np.count_nonzero(quiet.blank)}")
    assert np.count_nonzero(quiet.blank) == 0
    assert blanked == expected
    assert run.continuous.size == 1 and run.continuous[0] - am.ENTRY_LAG == cases.SWITCH_ON_SAMPLE + cfg.max_run - 1


@pytest.mark.parametrize("case", cases_of(cases.SWEPT))
def test_swept_cw(scenes, case):
    scene = scenes(case.band)
    run, _, _ = measured(scene, case)
    loss = scene.loss(run)
    engaged = settled(scene, run)
    figure(case.name, f"loss {loss} over {scene.dumps} ms of sweep, engaged {np.mean(engaged > 0):.3f}, "
           f"events {len(run.events)}")
    assert loss.db <= SWEPT_LOSS_DB and not loss.floor


def pulse_bounds(scene, case, run, adc_i, adc_q):
    """Blanked-sample bounds from the pulse envelope, the model's floor and threshold, pre and post."""
    _, envelope, first = case.pulses(scene.count)
    amplitude = sg.jammer_amplitude(case.pulse_jn_db, scene.sigma) * envelope
    reach = NOISE_REACH_SIGMAS * scene.sigma
    cfg = case.cfg
    # the entry stage compares sample m in frame m + 1
    floor = run.floor[am.ENTRY_LAG:].astype(np.float64)
    threshold = floor * cfg.factor / 4096.0
    count = floor.size
    clipped = ((np.abs(adc_i[:count] + 0.5) == 2047.5) | (np.abs(adc_q[:count] + 0.5) == 2047.5)) & bool(cfg.clip_blank)
    sure = ((amplitude[:count] - ENV_OVER_MAGNITUDE * reach) > threshold) | clipped
    possible = (ENV_OVER_MAGNITUDE * (amplitude[:count] + reach) > threshold) | clipped
    pre = am.clamp(cfg.pre, 0, am.MAX_PRE)
    return cases.dilate(sure, pre, cfg.post), cases.dilate(possible, pre, cfg.post), first


@pytest.mark.parametrize("case", cases_of(cases.PULSES))
def test_pulse_pairs(scenes, case):
    """Pulse pairs on L5 at the reset values."""
    scene = scenes(case.band)
    run, adc_i, adc_q = measured(scene, case)
    loss = scene.loss(run)

    # blanked samples by sample index, over the measured dumps
    blank = run.blank[am.DECISION_LAG:]
    window = slice(scene.settle, scene.settle + scene.dumps * sc.DUMP_SAMPLES)
    duty = np.mean(blank[window])
    allowance = 10 * np.log10(1 / (1 - duty))
    lower, upper, first = pulse_bounds(scene, case, run, adc_i, adc_q)
    count = int(np.count_nonzero(blank[window]))
    low = int(np.count_nonzero(lower[window]))
    high = int(np.count_nonzero(upper[window]))

    # every count of the window goes to the nearest pulse, and each pulse must have exactly one
    half = sg.DME_SPACING_S * sg.SAMPLE_RATE / 2
    centers = np.sort(np.concatenate([first, first + 2 * half]))
    started = np.nonzero(run.pulse[am.ENTRY_LAG:])[0]
    started = started[(started >= window.start + half) & (started < window.stop - half)]
    nearest = np.clip(np.searchsorted(centers, started), 1, centers.size - 1)
    nearest -= (started - centers[nearest - 1]) < (centers[nearest] - started)
    near = np.abs(started - centers[nearest]) < half
    # counts away from every pulse are noise crossings, which the no-interference target bounds
    stray = int(np.count_nonzero(~near))
    inside = np.nonzero((centers >= window.start + 2 * half) & (centers < window.stop - 2 * half))[0]
    per_pulse = np.bincount(nearest[near], minlength=centers.size)[inside]
    figure(case.name, f"loss {loss}, duty {duty:.4f} allows {allowance:.2f} dB, blanked {count} within "
           f"[{low}, {high}], pulses {inside.size} counted {int(per_pulse.sum())} "
           f"(not once: {int(np.count_nonzero(per_pulse != 1))}, away from any pulse: {stray})")
    assert not loss.floor
    assert loss.db <= allowance + PULSE_EXCESS_DB
    assert loss.db <= PULSE_LOSS_DB
    assert low <= count <= high
    assert (per_pulse == 1).all()


@pytest.mark.parametrize("case", cases_of(cases.CW_AND_PULSES))
def test_cw_and_pulses(scenes, case):
    scene = scenes(case.band)
    run, _, _ = measured(scene, case)
    loss = scene.loss(run)
    engaged = settled(scene, run)
    blank = run.blank[scene.settle + am.DECISION_LAG:]
    late = [e for e in run.events if e[0] >= scene.settle]
    figure(case.name, f"loss {loss}, blanked {np.mean(blank):.4f}, engaged masks {np.unique(engaged).tolist()}, "
           f"events after settling {len(late)}")
    assert (engaged > 0).all() and np.unique(engaged).size == 1, "engaged sections changed through the blanks"
    assert not late
    assert loss.db <= CW_PULSE_LOSS_DB and not loss.floor


def cross_spectrum(scene, run):
    """Output against the first replica, summed over the measured dumps, by frequency bin."""
    return np.sum(scene.output_spectrum(run.out_i, run.out_q) * scene.replicas[0].spectrum, axis=0)


def balance_point(spectrum, spacing):
    """Delay in samples where early and late powers at +-spacing/2 are equal, and the prompt there."""
    freq = np.fft.fftfreq(spectrum.size)

    def corr(tau):
        return np.sum(spectrum * np.exp(2j * np.pi * freq * tau)) / spectrum.size

    def balance(tau):
        return abs(corr(tau - spacing / 2)) ** 2 - abs(corr(tau + spacing / 2)) ** 2

    low, high = -spacing / 4, spacing / 4
    assert balance(low) * balance(high) < 0
    for _ in range(60):
        mid = 0.5 * (low + high)
        if np.sign(balance(mid)) == np.sign(balance(low)):
            low = mid
        else:
            high = mid
    tau = 0.5 * (low + high)
    return tau, corr(tau)


@pytest.mark.parametrize("case", cases_of(cases.SHIFT))
def test_notch_shift_model(case):
    """Code and carrier shift of an engaged section, from the output's correlation, against the
    specification's prediction. The engine's own measurement is in the system test."""
    scene = case.scene()
    run, _, _ = measured(scene, case, zero_log=4000)
    reference = cases.run(scene, cases.Case("reference", case.band, sc.MITIGATION_OFF), MATCH_FRAMES)[0]
    engaged = settled(scene, run)
    assert (engaged == engaged[0]).all() and engaged[0], "engaged sections changed in the window"
    sections = []
    for k in range(am.NUM_SECTIONS):
        if engaged[0] >> k & 1:
            zeros = [complex(zi, zq) for frame, section, zi, zq in run.zeros
                     if section == k and frame >= scene.settle]
            sections.append((am.z0_from_register(np.mean(zeros)), case.cfg.m))
    chip_rate = CHIP_RATE[case.band]
    tau_pred, theta_pred = am.notch_shift(sections, chip_rate, spacing=1.0)

    spacing = sg.SAMPLE_RATE / chip_rate
    tau_on, prompt_on = balance_point(cross_spectrum(scene, run), spacing)
    tau_off, prompt_off = balance_point(cross_spectrum(scene, reference), spacing)
    shift_s = (tau_on - tau_off) / sg.SAMPLE_RATE
    theta = float(np.angle(prompt_on / prompt_off))
    pred_s = tau_pred / chip_rate
    code_limit = max(SHIFT_FRACTION * abs(pred_s), SHIFT_FLOOR_S)
    carrier_limit = max(SHIFT_FRACTION * abs(theta_pred), 2 * np.pi * CARRIER_HZ[case.band] * SHIFT_FLOOR_S)
    figure(case.name, f"code shift {shift_s * 1e9:.2f} ns, predicted {pred_s * 1e9:.2f} ns; carrier shift "
           f"{np.degrees(theta):.2f} deg, predicted {np.degrees(theta_pred):.2f} deg; zeros "
           f"{[f'{abs(z):.5f} at {np.angle(z) / 2 / np.pi * sg.SAMPLE_RATE / 1e6:.4f} MHz' for z, _ in sections]}")
    assert abs(shift_s - pred_s) <= code_limit
    assert abs(theta - theta_pred) <= carrier_limit
