import math
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

import cph_loopcoef as lc
import loop_model as lm
import loop_records as rec
from cph_bench import within

NUM_CH = 36
PERIOD_NS = 2
BUILD = os.environ["LOOP_BUILD_DIR"]
NOISE_FILE = os.path.join(BUILD, "noise.mem")
RESULT_FILE = os.path.join(BUILD, "result.txt")

# Noise of one complex sum over 1 ms at the correlator, per component, for
# 4-bit samples with sigma 2 LSB at the quantizer input: the 3-bit sin/cos
# has |(2,1)|^2 = 5, so sigma = sqrt(5 * 40000 * 4.05) = 900 LSB.
SIGMA = 900.0
SETTLE = 500
BURST_LIMIT = 20000
# The testbench ends a run when the loop is not idle within IDLE_CYCLES of a burst of dumps. An epoch
# adds its nine slot cycles and the quiet time to that.
IDLE_CYCLES = 2 * BURST_LIMIT
EPOCH_CYCLES = IDLE_CYCLES + 64
JITTER_POINTS = (35, 38, 41, 44, 47, 50)
PLL_BN = 15.0
FLL_BN = 5.0
DLL_BN = 1.0
TOLERANCE = 0.15
NOISE_DEPTH = 1 << 21  # words of the testbench noise memory


def amplitude(cn0):
    """Prompt amplitude at the sums for C/N0 in dB-Hz over 1 ms."""
    return SIGMA * math.sqrt(2.0 * 10 ** (cn0 / 10.0) * 1e-3)


def write_noise(seed, epochs, spacing=1.0, channels=NUM_CH, groups=1, sigma=SIGMA):
    """groups is 2 for L5 with its data component, whose six words follow the pilot's."""
    if epochs * channels * groups * 6 > NOISE_DEPTH:
        raise ValueError(f"{epochs} epochs of {channels} channels would reuse noise")
    rng = np.random.default_rng(seed)
    half = spacing / 2.0
    near = max(0.0, 1.0 - half)
    far = max(0.0, 1.0 - 2.0 * half)
    cov = np.array([[1.0, near, far], [near, 1.0, near], [far, near, 1.0]])
    chol = np.linalg.cholesky(cov)
    white = rng.standard_normal((epochs, channels, groups, 2, 3))
    epl = white @ chol.T * sigma
    # order per dump: early I, early Q, prompt I, prompt Q, late I, late Q
    words = np.rint(epl.transpose(0, 1, 2, 4, 3)).astype(np.int64).reshape(-1)
    words = np.clip(words, -32767, 32767) & 0xFFFF
    with open(NOISE_FILE, "w") as handle:
        handle.write("\n".join(f"{w:04x}" for w in words))
        handle.write("\n")


def theory_pll(cn0, costas, bn=PLL_BN, period=1e-3):
    ratio = 10 ** (cn0 / 10.0)
    var = bn / ratio
    if costas:
        var *= 1.0 + 1.0 / (2.0 * period * ratio)
    return math.degrees(math.sqrt(var))


def theory_dll(cn0, bn=DLL_BN, spacing=1.0, period=1e-3):
    ratio = 10 ** (cn0 / 10.0)
    return math.sqrt(bn / (2.0 * ratio) * spacing * (1.0 + 2.0 / ((2.0 - spacing) * period * ratio)))


def status_fields(dut, ch):
    return decode_status((int(dut.status.value) >> (32 * ch)) & 0xFFFFFFFF)


def decode_status(word):
    return {
        "cn0": (word & 0xFFFF) / 256.0,
        "phase_lock": (word >> 16) & 1,
        "code_lock": (word >> 17) & 1,
        "bit_sync": (word >> 18) & 1,
        "sec_sync": (word >> 19) & 1,
        "fll_on": (word >> 20) & 1,
        "bit_phase": (word >> 21) & 0x1F,
        "pilot_inv": (word >> 26) & 1,
        "raw": word,
    }


async def reset(dut):
    dut.rst_n.value = 0
    dut.start.value = 0
    dut.load_noise.value = 0
    dut.py_cfg_valid.value = 0
    dut.py_cfg_chan.value = 0
    dut.py_cfg.value = 0
    dut.py_steer_valid.value = 0
    dut.py_steer_chan.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


def settings(dut, data_seed, **kw):
    """Testbench settings. data_seed starts the generator of the data bits and symbols."""
    defaults = dict(data_seed=data_seed, epochs=2000, channels=NUM_CH, sig_mode=0, amplitude_milli=0,
                    cn0_groups=1, cn0_step_centi=0,
                    dopp_start_mhz=-3000000, dopp_offset_mhz=0, dopp_fine_nhz=0,
                    dopp_rate_mhz=0, code_offset_milli=0, phase_offset_milli=0, data_on=0,
                    l5_data_on=0, nh_on=0, nh_base=0, bit_base=0, steer_on=0,
                    steer_carr_delta=0, steer_code_delta=0, steer_coh=0, hook_kind=0, hook_ch=0,
                    hook_epoch=0, hook_delay=0, hook_steer_delta=0, hook_steer_coh=-1, record_on=0,
                    stress_ch=-1, stress_period=1, skip_period=0, skip_long=0,
                    idle_limit=IDLE_CYCLES, port_free=0)
    defaults.update(kw)
    for name, value in defaults.items():
        getattr(dut, name).value = value
    per_channel(dut)


# per-channel post holds (epochs), gap windows of dumps hidden from the loops and lost posts
GAP_NONE, GAP_EPOCH, GAP_LONG_POST, GAP_SEC_POST = range(4)
LOSE_NONE, LOSE_SEED, LOSE_FIRST_LONG, LOSE_RANDOM = range(4)


def per_channel(dut, channels=range(NUM_CH), hold=(0, 0), gap=GAP_NONE, start=0, length=0, step=0.0,
                lose=LOSE_NONE, lose_from=0, replace=False, odd=False, lose_rate=0.0,
                skip_rate=0.0, sec=-1):
    """Posts of the channels wait hold[0] to hold[1] epochs before they become pending. Their
    dumps are hidden from the loops for `length` epochs from `start`, counted from epoch 0
    (GAP_EPOCH) or from the epoch at which the first post of the long length (GAP_LONG_POST) or
    of a secondary phase (GAP_SEC_POST) becomes pending. `step` cycles are added to the true
    carrier phase at the first epoch of the window. The seed post (LOSE_SEED), the first post
    of the long length (LOSE_FIRST_LONG) or any post with a chance of `lose_rate` (LOSE_RANDOM)
    from epoch `lose_from` on is lost, dropped or replaced by the channel's next post, and with
    `odd` the posts of the long length stay lost until one would land at an odd secondary index.
    A lost post does not start a gap window. Each dump after the seed is also hidden with a
    chance of `skip_rate`. The STEER at the start loads the secondary index `sec`, none when
    negative."""
    for ch in channels:
        dut.hold_min[ch].value = hold[0]
        dut.hold_max[ch].value = hold[1]
        dut.gap_kind[ch].value = gap
        dut.gap_from[ch].value = start
        dut.gap_len[ch].value = length
        dut.gap_step_milli[ch].value = round(step * 1000)
        dut.lose_kind[ch].value = lose
        dut.lose_from[ch].value = lose_from
        dut.lose_replace[ch].value = int(replace)
        dut.lose_odd[ch].value = int(odd)
        dut.lose_permille[ch].value = round(lose_rate * 1000)
        dut.skip_permille[ch].value = round(skip_rate * 1000)
        dut.steer_sec[ch].value = sec


async def load_noise(dut):
    await FallingEdge(dut.clk)
    dut.load_noise.value = 1
    await FallingEdge(dut.clk)
    dut.load_noise.value = 0


async def loops_on(dut, sig, channels=range(NUM_CH), pll_bn=PLL_BN, fll_bn=FLL_BN,
                   dll_bn=DLL_BN, coh_ms=1, **ctrl):
    ctrl_word, coefs = lc.loops(pll_bn, fll_bn, dll_bn, coh_ms, sig=sig, **ctrl)
    await configure(dut, channels, ctrl_word, coefs)
    return ctrl_word, coefs


async def configure(dut, channels, ctrl_word, coefs):
    value = lc.pack_cfg(ctrl_word, coefs)
    await FallingEdge(dut.clk)
    for ch in channels:
        dut.py_cfg_valid.value = 1
        dut.py_cfg_chan.value = ch
        dut.py_cfg.value = value
        await FallingEdge(dut.clk)
    dut.py_cfg_valid.value = 0


async def run(dut):
    epochs = int(dut.epochs.value)
    await FallingEdge(dut.clk)
    dut.start.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.start.value = 0
    await within(RisingEdge(dut.done), epochs * EPOCH_CYCLES, f"end of the run of {epochs} epochs", PERIOD_NS)
    await RisingEdge(dut.clk)
    stalled = int(dut.stalled_epoch.value)
    assert not stalled, f"no idle loop within {IDLE_CYCLES} cycles of the dumps of epoch {stalled}"


def read_results(epochs):
    data = np.loadtxt(RESULT_FILE)
    phase = np.zeros((epochs, NUM_CH))
    code = np.zeros((epochs, NUM_CH))
    k = data[:, 0].astype(int) - 1
    ch = data[:, 1].astype(int)
    phase[k, ch] = data[:, 2]
    code[k, ch] = data[:, 3]
    return phase, code


def phase_stats(phase, ambiguity, start=SETTLE):
    """RMS phase error in degrees about each channel's mean, and slips."""
    steps = np.rint(phase / ambiguity)
    slips = int(np.sum(np.abs(np.diff(steps[start:], axis=0)) > 0))
    residual = phase[start:] - steps[start:] * ambiguity
    residual -= residual.mean(axis=0)
    return float(np.sqrt(np.mean(residual ** 2))) * 360.0, slips


def code_stats(code, start=SETTLE):
    """RMS code error about the true delay; a 1 Hz DLL wanders over a few
    hundred dumps, so removing each channel's mean would hide part of it."""
    return float(np.sqrt(np.mean(code[start:] ** 2)))


def check_harness(dut, log):
    problems = []
    for name in ("missing_posts", "extra_posts", "bad_takes", "bad_coh", "held_lost"):
        value = int(getattr(dut, name).value)
        if value:
            problems.append(f"{name}={value}")
    if problems:
        log.error("harness: " + " ".join(problems))
    return not problems


async def jitter_sweep(dut, sig, costas, seed):
    await reset(dut)
    rows = []
    ok = True
    burst = 0
    epochs = 2000
    for index, cn0 in enumerate(JITTER_POINTS):
        write_noise(seed + index, epochs)
        settings(dut, seed + index, epochs=epochs, sig_mode=sig,
                 amplitude_milli=int(amplitude(cn0) * 1000),
                 data_on=1 if sig == lc.SIG_CA else 0, bit_base=index, record_on=1)
        await load_noise(dut)
        await loops_on(dut, sig)
        await run(dut)
        ok &= check_harness(dut, dut._log)
        phase, code = read_results(epochs)
        pll, slips = phase_stats(phase, 0.5 if costas else 1.0)
        dll = code_stats(code)
        pll_th = theory_pll(cn0, costas)
        dll_th = theory_dll(cn0)
        cn0_est = [status_fields(dut, ch)["cn0"] for ch in range(NUM_CH)]
        burst = max(burst, int(dut.burst_max.value))
        row = (cn0, pll, pll_th, pll / pll_th - 1, dll, dll_th, dll / dll_th - 1, slips,
               float(np.mean(cn0_est)), float(np.std(cn0_est)))
        rows.append(row)
        point_ok = (abs(row[3]) <= TOLERANCE and abs(row[6]) <= TOLERANCE
                    and (slips == 0 or cn0 <= 35) and abs(row[8] - cn0) <= 1.0)
        ok &= point_ok
    name = "C/A Costas (data prompt)" if costas else "L5 pilot PLL (Q5 prompt)"
    dut._log.info(f"{name}: PLL {PLL_BN} Hz, DLL {DLL_BN} Hz, 1 ms, 1-chip spacing, "
                  f"36 channels x {epochs} dumps")
    dut._log.info(" C/N0 | PLL deg | theory | diff   | DLL chip | theory  | diff   | slips | "
                  "C/N0 est (mean, std)")
    for r in rows:
        dut._log.info(f" {r[0]:4d} | {r[1]:7.3f} | {r[2]:6.3f} | {r[3]:+6.1%} | {r[4]:8.5f} | "
                      f"{r[5]:7.5f} | {r[6]:+6.1%} | {r[7]:5d} | {r[8]:5.2f} {r[9]:4.2f}")
    dut._log.info(f"largest 36-dump burst: {burst} cycles (limit {BURST_LIMIT})")
    assert burst <= BURST_LIMIT, f"burst of 36 dumps took {burst} cycles"
    assert ok, "jitter, slip, C/N0 or harness check failed"


@cocotb.test()
async def test_jitter_ca(dut):
    """C/A data channels, Costas PLL, six C/N0 points."""
    await jitter_sweep(dut, lc.SIG_CA, True, 100)


@cocotb.test()
async def test_jitter_l5(dut):
    """L5 pilot channels, pure PLL, six C/N0 points."""
    await jitter_sweep(dut, lc.SIG_L5, False, 200)


@cocotb.test()
async def test_pull_in(dut):
    """FLL pulls a 60 Hz Doppler error in, then releases on phase lock."""
    await reset(dut)
    epochs = 1500
    write_noise(300, epochs)
    settings(dut, 300, epochs=epochs, sig_mode=lc.SIG_CA, amplitude_milli=int(amplitude(45) * 1000),
             dopp_offset_mhz=60000, data_on=1, record_on=1)
    await load_noise(dut)
    await loops_on(dut, lc.SIG_CA, pll_bn=15.0, fll_bn=10.0)
    await run(dut)
    assert check_harness(dut, dut._log)
    phase, _ = read_results(epochs)
    freq = np.diff(phase[-200:], axis=0).mean(axis=0) / 1e-3
    status = [status_fields(dut, ch) for ch in range(NUM_CH)]
    locked = sum(s["phase_lock"] for s in status)
    released = sum(1 - s["fll_on"] for s in status)
    _, slips = phase_stats(phase, 0.5, start=epochs - 500)
    dut._log.info(f"pull-in from 60 Hz: {locked}/36 phase locked, FLL released on {released}, "
                  f"worst residual {np.max(np.abs(freq)):.3f} Hz, slips in last 500 ms {slips}")
    assert locked == NUM_CH and released == NUM_CH
    assert np.max(np.abs(freq)) < 0.5
    assert slips == 0


@cocotb.test()
async def test_bit_sync(dut):
    """C/A bit sync against the true bit edges; dump edges aligned to them."""
    await reset(dut)
    epochs = 1500
    write_noise(400, epochs)
    settings(dut, 400, epochs=epochs, sig_mode=lc.SIG_CA, amplitude_milli=int(amplitude(38) * 1000),
             data_on=1, bit_base=3)
    await load_noise(dut)
    await loops_on(dut, lc.SIG_CA, sync=True)
    await run(dut)
    assert check_harness(dut, dut._log)
    wrong = []
    for ch in range(NUM_CH):
        s = status_fields(dut, ch)
        truth = (ch + 3) % 20
        j = int(dut.j_of[ch].value)
        if not s["bit_sync"] or s["bit_phase"] != truth or j != (epochs - truth) % 20:
            wrong.append((ch, s["bit_sync"], s["bit_phase"], truth, j))
    dut._log.info(f"bit sync: {NUM_CH - len(wrong)}/36 correct, wrong: {wrong}")
    assert not wrong


@cocotb.test()
async def test_nh_sync(dut):
    """L5 opened with unknown NH20 phase, every one of the 20 phases."""
    await reset(dut)
    epochs = 1000
    write_noise(500, epochs)
    settings(dut, 500, epochs=epochs, sig_mode=lc.SIG_L5, amplitude_milli=int(amplitude(38) * 1000),
             nh_on=1, nh_base=0, record_on=1)
    await load_noise(dut)
    await loops_on(dut, lc.SIG_L5, sync=True)
    await run(dut)
    assert check_harness(dut, dut._log)
    phase, _ = read_results(epochs)
    synced = sum(status_fields(dut, ch)["sec_sync"] for ch in range(NUM_CH))
    aligned = int(dut.sec_aligned.value)
    pll, slips = phase_stats(phase, 1.0, start=epochs - 400)
    dut._log.info(f"NH20 sync from phases 0..19: {synced}/36 synced, {aligned}/36 aligned, "
                  f"PLL {pll:.2f} deg (pure theory {theory_pll(38, False):.2f}), "
                  f"slips in last 400 ms {slips}")
    assert synced == NUM_CH and aligned == NUM_CH
    assert slips == 0
    assert pll < 1.3 * theory_pll(38, False)


@cocotb.test()
async def test_seed_from_next(dut):
    """STEER then LOOPS before the epoch: the loop starts from the *_next FCWs."""
    await reset(dut)
    epochs = 200
    write_noise(600, epochs)
    settings(dut, 600, epochs=epochs, sig_mode=lc.SIG_CA, amplitude_milli=int(amplitude(45) * 1000),
             steer_on=1, steer_carr_delta=161061, steer_code_delta=105)
    await load_noise(dut)
    await loops_on(dut, lc.SIG_CA)
    await run(dut)
    assert check_harness(dut, dut._log)
    good, bad = int(dut.seed_ok.value), int(dut.seed_bad.value)
    locked = sum(status_fields(dut, ch)["phase_lock"] for ch in range(NUM_CH))
    dut._log.info(f"seed: {good} posts equal to *_next, {bad} not, {locked}/36 locked")
    assert good == NUM_CH and bad == 0 and locked == NUM_CH


async def hook_case(dut, kind, delay):
    await reset(dut)
    epochs = 120
    write_noise(700 + kind, epochs)
    settings(dut, 700 + kind, epochs=epochs, sig_mode=lc.SIG_CA, amplitude_milli=int(amplitude(45) * 1000),
             hook_kind=kind, hook_ch=13, hook_epoch=60, hook_delay=delay,
             hook_steer_delta=53687)
    await load_noise(dut)
    await loops_on(dut, lc.SIG_CA)
    await run(dut)
    return {name: int(getattr(dut, name).value) for name in
            ("hook_seen", "hook_posted", "hook_state_same", "hook_seed_ok", "missing_posts",
             "extra_posts", "bad_takes")}


@cocotb.test()
async def test_stale_generation(dut):
    """A generation change during processing discards the post and the write-back."""
    r = await hook_case(dut, 1, 15)
    dut._log.info(f"stale generation: {r}")
    assert r["hook_seen"] and not r["hook_posted"] and r["hook_state_same"]
    assert r["missing_posts"] == 0 and r["extra_posts"] == 0 and r["bad_takes"] == 0


@cocotb.test()
async def test_loops_off_mid(dut):
    """LOOPS off while the channel is in process leaves loop mode at once."""
    r = await hook_case(dut, 2, 25)
    s = status_fields(dut, 13)
    dut._log.info(f"loops off mid-processing: {r}, status {s['raw']:#x}")
    assert r["hook_seen"] and not r["hook_posted"] and r["hook_state_same"]
    assert s["raw"] == 0 and r["missing_posts"] == 0 and r["bad_takes"] == 0


@cocotb.test()
async def test_off_steer_on(dut):
    """LOOPS off, STEER, LOOPS on inside the processing window."""
    r = await hook_case(dut, 3, 10)
    dut._log.info(f"off/steer/on mid-processing: {r}")
    assert r["hook_seen"] and not r["hook_posted"] and r["hook_state_same"]
    assert r["hook_seed_ok"] and r["missing_posts"] == 0 and r["bad_takes"] == 0


@cocotb.test()
async def test_loops_meet_processing(dut):
    """LOOPS writes for a channel without dumps meet the configuration read, the state read
    and the write-back of the channels in process, which wait for the port."""
    await reset(dut)
    epochs = 200
    channels = 16
    write_noise(750, epochs, channels=channels)
    settings(dut, 750, epochs=epochs, channels=channels, sig_mode=lc.SIG_CA,
             amplitude_milli=int(amplitude(45) * 1000), data_on=1, hook_epoch=40, stress_ch=35,
             stress_period=3)
    await load_noise(dut)
    await loops_on(dut, lc.SIG_CA, channels=range(channels))
    await run(dut)
    waits = int(dut.port_waits.value)
    locked = sum(status_fields(dut, ch)["phase_lock"] for ch in range(channels))
    dut._log.info(f"LOOPS writes meeting the loop's own accesses: {waits}, {locked}/{channels} locked")
    assert check_harness(dut, dut._log)
    assert waits > 0 and locked == channels


ROUNDING_EPOCHS = 9000
# the integrator removes the lag of a half-LSB code rate error with a time constant of about 2^s
# dumps, and the z-domain model leaves below 1e-6 chip of it in the mean after 4000 dumps
ROUNDING_SETTLE = 4000
CODE_BIAS_LIMIT = 1e-5
# one LSB of freq (2^-8 carrier FCW) as a rate, in cycles per second
FREQ_LSB = lc.SAMPLE_RATE / 2.0 ** 40


async def handover_point(dut, fraction):
    """One noise-free C/A channel handed over at a Doppler whose code FCW lies `fraction` of an
    LSB above an integer, with the FCWs that a STEER would carry. Returns the Doppler, the
    handover Doppler and the true frequency in hertz, and the records."""
    doppler = rec.code_fraction_doppler(1000.0, fraction)
    start_mhz = rec.handover_doppler_mhz(doppler)
    offset_mhz, fine_nhz = divmod(round((doppler - start_mhz / 1000.0) * 1e9), 1000000)
    write_noise(0, ROUNDING_EPOCHS, channels=1, sigma=0.0)
    settings(dut, 0, epochs=ROUNDING_EPOCHS, channels=1, sig_mode=lc.SIG_CA,
             amplitude_milli=int(amplitude(50) * 1000), dopp_start_mhz=start_mhz,
             dopp_offset_mhz=offset_mhz, dopp_fine_nhz=fine_nhz, data_on=1, record_on=1)
    await load_noise(dut)
    await loops_on(dut, lc.SIG_CA, channels=range(1))
    await run(dut)
    truth = start_mhz / 1000.0 + offset_mhz / 1000.0 + fine_nhz * 1e-9
    records = rec.read_records(RESULT_FILE, ROUNDING_EPOCHS, 1)[:, 0]
    return doppler, start_mhz / 1000.0, truth, records


async def rounding_point(dut, fraction):
    doppler, _, _, records = await handover_point(dut, fraction)
    harness = check_harness(dut, dut._log)
    carrier_error = records[0, rec.CARRIER_FCW] - rec.carrier_fcw(doppler)
    code_error = records[0, rec.CODE_FCW] - rec.code_fcw(doppler)
    settled = records[ROUNDING_SETTLE:]

    code_mean = float(settled[:, rec.DELAY].mean())
    seconds = np.arange(len(settled)) * 1e-3
    drift = float(np.polyfit(seconds, settled[:, rec.PHASE], 1)[0])
    code_drift = float(np.polyfit(seconds, settled[:, rec.DELAY], 1)[0])
    phase_mean = float(settled[:, rec.PHASE].mean())
    locked = status_fields(dut, 0)["phase_lock"]
    log = dut._log
    log.info(f"Doppler {doppler:.6f} Hz: code FCW {rec.code_fcw(doppler):.6f}, carrier FCW "
             f"{rec.carrier_fcw(doppler):.4f}, carrier FCW / 64 {rec.carrier_fcw(doppler) / 64:.4f}, "
             f"handover {records[0, rec.CARRIER_FCW]:.0f} / {records[0, rec.CODE_FCW]:.0f} "
             f"({carrier_error:+.4f} / {code_error:+.4f} LSB)")
    log.info(f"  dumps {ROUNDING_SETTLE} to {ROUNDING_EPOCHS}: mean code error {code_mean:+.3e} chip "
             f"(slope {code_drift:+.2e} chip/s), mean carrier phase error {phase_mean:+.3e} cycle, "
             f"drift {drift:+.3e} cycle/s, phase lock {locked}")
    problems = []
    if abs(carrier_error) > 0.5 + 1e-6 or abs(code_error) > 0.5 + 1e-6:
        problems.append(f"code FCW fraction {fraction}: handover FCWs not rounded from the Doppler")
    if not harness or not locked:
        problems.append(f"code FCW fraction {fraction}: harness {harness}, phase lock {locked}")
    if abs(code_mean) >= CODE_BIAS_LIMIT:
        problems.append(f"code FCW fraction {fraction}: mean code error {code_mean:.3e} chip")
    if abs(drift) >= FREQ_LSB:
        problems.append(f"code FCW fraction {fraction}: carrier phase drifts {drift:.3e} cycle/s")
    return problems


# Known failure: the DLL integrator's increment is rounded without error feedback, so a rate
# error of half an LSB is never integrated (see the README's known issues).
@cocotb.test(expect_fail=True)
async def test_rounding_bias(dut):
    """Noise-free C/A with the code FCW between two values: no code lag, no phase drift."""
    # Half an LSB above an integer is where the handover code FCW is wrong by the most. At 1/32
    # of an LSB a code_fcw rounding without error feedback would stay on one value.
    await reset(dut)
    problems = []
    for fraction in (1.0 / 32.0, 0.5):
        problems += await rounding_point(dut, fraction)
    dut._log.info(f"limits: mean code error below {CODE_BIAS_LIMIT:.0e} chip, carrier phase drift "
                  f"below {FREQ_LSB:.2e} cycle/s (one LSB of freq)")
    for problem in problems:
        dut._log.error(problem)
    assert not problems


# the loop arithmetic adds at most this to the code error of a floating-point loop
FLOAT_CODE_LIMIT = 5e-6


@cocotb.test()
async def test_code_bias_float(dut):
    """Noise-free handover points: the code error equals that of a floating-point loop."""
    # Both loops see integer sums, so the code error that remains in the floating-point loop
    # comes from the correlator and what the loops add to it comes from their own arithmetic.
    await reset(dut)
    problems = []
    ctrl, coefs = lc.loops(PLL_BN, FLL_BN, DLL_BN, sig=lc.SIG_CA)
    amp = int(amplitude(50) * 1000) / 1000.0
    for fraction in (1.0 / 32.0, 0.5):
        _, start, truth, records = await handover_point(dut, fraction)
        if not check_harness(dut, dut._log) or not status_fields(dut, 0)["phase_lock"]:
            problems.append(f"code FCW fraction {fraction}: harness or phase lock")
        loops_mean = float(records[ROUNDING_SETTLE:, rec.DELAY].mean())
        float_mean = lm.float_code_error(ctrl, coefs, amp, start, truth, ROUNDING_EPOCHS,
                                         ROUNDING_SETTLE)
        dut._log.info(f"code FCW fraction {fraction}: mean code error over dumps {ROUNDING_SETTLE} "
                      f"to {ROUNDING_EPOCHS} {loops_mean:+.3e} chip, floating-point loop "
                      f"{float_mean:+.3e} chip, difference {loops_mean - float_mean:+.2e} chip")
        if abs(loops_mean - float_mean) > FLOAT_CODE_LIMIT:
            problems.append(f"code FCW fraction {fraction}: the loops add "
                            f"{loops_mean - float_mean:+.2e} chip to the floating-point loop")
    for problem in problems:
        dut._log.error(problem)
    assert not problems


COHERENT_CN0 = 40
LONG_DUMPS = 200
FIRST_DUMPS = 20
WIDE_SETTLE = 100
L5_WIDE_DUMPS = 1000
# the early-late power discriminator is linear out to half the spacing
CODE_LOCK = 0.5


def long_length_change(ch, rows, coh_code, status, problems):
    """Epoch at which the long length takes effect, with the dumps up to it and those after it, or
    None when it never does."""
    changed = np.flatnonzero(rows[:, rec.APPLIED_COH] == coh_code)
    if not changed.size:
        problems.append(f"ch {ch}: length never changed, status {status['raw']:#x}")
        return None
    change = changed[0]
    dumps = np.flatnonzero(rows[:, rec.DUMP] == 1)
    return change, dumps[dumps <= change], dumps[dumps > change]


def long_dump_errors(ch, rows, change, epochs_after, status, problems):
    """Phase and code error of each long dump from the change on, with slips and lost lock noted."""
    ends = np.concatenate(([change + 1], epochs_after))
    phase = rec.interval_means(rows[:, rec.PHASE], ends)
    delay = rec.interval_means(rows[:, rec.DELAY], ends)
    slipped = rec.slips(phase)
    if slipped or not status["phase_lock"] or not status["code_lock"]:
        problems.append(f"ch {ch}: {slipped} slips, phase lock {status['phase_lock']}, "
                        f"code lock {status['code_lock']}")
    worst = int(np.argmax(np.abs(delay)))
    if abs(delay[worst]) >= CODE_LOCK:
        problems.append(f"ch {ch}: code error {delay[worst]:+.3f} chip at long dump {worst}")
    return phase, delay


async def coherent_case(dut, sig, coh_ms, channels, epochs, seed):
    """Sync at 1 ms, then the long length, at the bandwidth limits for that length. The long
    jitter is taken over every full-length dump from the first."""
    period = coh_ms * 1e-3
    pll_bn, fll_bn, dll_bn = 0.2 / period, 0.1 / period, 0.05 / period
    costas = sig == lc.SIG_CA
    bit_base = 5
    nh_base = 7
    coh_code = lc.COH_CODES[coh_ms]
    log = dut._log

    await reset(dut)
    write_noise(seed, epochs, channels=channels, groups=1 if costas else 2)
    settings(dut, seed, epochs=epochs, channels=channels, sig_mode=sig,
             amplitude_milli=int(amplitude(COHERENT_CN0) * 1000), data_on=int(costas),
             l5_data_on=int(not costas), nh_on=int(not costas), bit_base=bit_base,
             nh_base=nh_base, record_on=1)
    await load_noise(dut)
    words = await loops_on(dut, sig, channels=range(channels), pll_bn=pll_bn, fll_bn=fll_bn,
                           dll_bn=dll_bn, coh_ms=coh_ms, sync=True, block_shift=5)
    await run(dut)
    ok = check_harness(dut, log)
    records = rec.read_records(RESULT_FILE, epochs, channels)

    problems = []
    long_phase, long_code, wide_phase, wide_code, first = [], [], [], [], []
    for ch in range(channels):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        found = long_length_change(ch, rows, coh_code, status, problems)
        if found is None:
            continue
        change, before, after = found
        epochs_after = after + 1

        # dump epochs and lengths
        if costas:
            aligned = (epochs_after - (ch + bit_base) % 20) % coh_ms == 0
        else:
            aligned = rows[after, rec.TRUE_INDEX] % coh_ms == 0
        if len(before) != change + 1 or np.any(rows[before, rec.LENGTH] != 1):
            problems.append(f"ch {ch}: 1 ms dumps missing before the change at epoch {change + 1}")
        if not after.size or after[0] - change > coh_ms:
            problems.append(f"ch {ch}: first long dump late after the change at epoch {change + 1}")
        if not np.all(aligned) or np.any(np.diff(epochs_after) != coh_ms):
            problems.append(f"ch {ch}: dumps after epoch {change + 1} at {epochs_after[:6]}...")
        if np.any(rows[after, rec.LENGTH] != coh_ms):
            problems.append(f"ch {ch}: dump lengths {sorted(set(rows[after, rec.LENGTH]))}")
        if len(after) - 1 < LONG_DUMPS:
            problems.append(f"ch {ch}: only {len(after) - 1} full-length dumps")
        posted = int(dut.coh_posted[ch].value)
        in_effect = int(dut.coh_now[ch].value)
        if posted != coh_code or in_effect != coh_code:
            problems.append(f"ch {ch}: posted length code {posted}, in effect {in_effect}, "
                            f"configured {coh_code}")

        # lock over the full-length dumps, the first one included
        phase, delay = long_dump_errors(ch, rows, change, epochs_after, status, problems)
        long_phase.append(phase - phase.mean())
        long_code.append(delay)
        first.append((np.max(np.abs(phase[:FIRST_DUMPS] - phase.mean())),
                      np.max(np.abs(delay[:FIRST_DUMPS]))))

        # synchronization
        if costas:
            truth = (ch + bit_base) % 20
            if not status["bit_sync"] or status["bit_phase"] != truth:
                problems.append(f"ch {ch}: bit sync {status['bit_sync']} phase "
                                f"{status['bit_phase']}, true {truth}")
        elif not status["sec_sync"]:
            problems.append(f"ch {ch}: no NH20 sync")

        # The 1 ms loop, which L5 runs with the pure PLL from NH20 sync on. The L5 window is the
        # last second before the change, after most of an FLL step at the start has rung out.
        wide = slice(WIDE_SETTLE if costas else change + 1 - L5_WIDE_DUMPS, change + 1)
        if change + 1 - WIDE_SETTLE < 200:
            problems.append(f"ch {ch}: only {change + 1 - WIDE_SETTLE} settled 1 ms dumps")
        wide_phase.append(rows[wide, rec.PHASE] - rows[wide, rec.PHASE].mean())
        wide_code.append(rows[wide, rec.DELAY])
    if not costas and int(dut.sec_aligned.value) != channels:
        problems.append(f"NH20 wipe-off aligned on {int(dut.sec_aligned.value)}/{channels}")

    name = f"{'C/A' if costas else 'L5'} {coh_ms} ms"
    log.info(f"{name}: {channels} channels, {COHERENT_CN0} dB-Hz, PLL {pll_bn:g} Hz, "
             f"FLL {fll_bn:g} Hz, DLL {dll_bn:g} Hz, {epochs} epochs")
    cn0 = [status_fields(dut, ch)["cn0"] for ch in range(channels)]
    if long_phase:
        gains = lc.word_gains(*words, coh_ms)
        response = lc.loop_response(lc.pll_filter(*gains["pll"]), 4000)
        sizes = [len(p) for p in long_phase]
        kept = sum(n * rec.mean_removed_fraction(response, n) for n in sizes) / sum(sizes)
        pll = np.sqrt(np.mean(np.concatenate(long_phase) ** 2)) * 360.0
        dll = np.sqrt(np.mean(np.concatenate(long_code) ** 2))
        pll_th = theory_pll(COHERENT_CN0, costas, pll_bn, period) * math.sqrt(kept)
        dll_th = theory_dll(COHERENT_CN0, dll_bn, 1.0, period)

        # relative spread of an RMS taken over D seconds of a loop of noise bandwidth Bn
        seconds = sum(sizes) * period
        spread = [0.5 / math.sqrt(2.0 * bn * seconds) for bn in (pll_bn, dll_bn)]
        phase_step, delay_step = np.max(first, axis=0)
        log.info(f"{name} long length, first {FIRST_DUMPS} dumps: phase within {phase_step:.3f} "
                 f"cycle of the mean, code error within {delay_step:.3f} chip")
        log.info(f"{name} long length, {sum(sizes)} dumps: PLL {pll:.3f} deg (theory {pll_th:.3f}, {pll / pll_th - 1:+.1%}, "
                 f"spread {spread[0]:.1%}), DLL {dll:.5f} chip (theory {dll_th:.5f}, "
                 f"{dll / dll_th - 1:+.1%}, spread {spread[1]:.1%}), C/N0 estimate "
                 f"{np.mean(cn0):.2f} dB-Hz")
        if abs(pll / pll_th - 1) > TOLERANCE or abs(dll / dll_th - 1) > TOLERANCE:
            problems.append(f"{coh_ms} ms jitter is not that of the programmed loop")
    if wide_phase:
        # The 1 ms loop before the change runs the programmed words with the pre-long factors, at
        # the programmed bandwidths. Its phase error is taken about each channel's mean over a few
        # hundred dumps, which also removes the slow part of the error of a loop of a few hertz.
        presync = lc.presync_gains(*words)
        pll_bn_1ms, _, dll_bn_1ms = lc.realized(*words, gains=presync)
        response = lc.loop_response(lc.pll_filter(*presync["pll"]), 4000)
        sizes = [len(p) for p in wide_phase]
        kept = sum(n * rec.mean_removed_fraction(response, n) for n in sizes) / sum(sizes)
        pll = np.sqrt(np.mean(np.concatenate(wide_phase) ** 2)) * 360.0
        dll = np.sqrt(np.mean(np.concatenate(wide_code) ** 2))
        pll_th = theory_pll(COHERENT_CN0, costas, pll_bn, 1e-3) * math.sqrt(kept)
        dll_th = theory_dll(COHERENT_CN0, dll_bn, 1.0, 1e-3)
        seconds = sum(sizes) * 1e-3
        spread = [0.5 / math.sqrt(2.0 * bn * seconds) for bn in (pll_bn, dll_bn)]
        log.info(f"{name} at 1 ms before the change, {sum(sizes)} dumps, z-domain bandwidths of the "
                 f"scaled words {pll_bn_1ms:.2f} Hz (PLL) and {dll_bn_1ms:.2f} Hz (DLL): PLL "
                 f"{pll:.3f} deg (theory at {pll_bn:g} Hz about the mean of each channel "
                 f"{pll_th:.3f}, {pll / pll_th - 1:+.1%}, spread {spread[0]:.1%}), DLL {dll:.5f} "
                 f"chip (theory at {dll_bn:g} Hz {dll_th:.5f}, {dll / dll_th - 1:+.1%}, spread "
                 f"{spread[1]:.1%})")
        # An FLL step at the start of an L5 channel can still ring in that window (see the known
        # issues), so only C/A is held to the limit there.
        if costas and (abs(pll / pll_th - 1) > TOLERANCE or abs(dll / dll_th - 1) > TOLERANCE):
            problems.append("1 ms jitter before the change is not that of the programmed loop")
    for problem in problems:
        log.error(problem)
    assert ok and not problems


@cocotb.test()
async def test_coherent_ca_20ms(dut):
    """C/A bit sync, then 20 ms dumps on the bit edges."""
    await coherent_case(dut, lc.SIG_CA, 20, channels=NUM_CH, epochs=5300, seed=800)


@cocotb.test()
async def test_coherent_ca_5ms(dut):
    """C/A bit sync, then 5 ms dumps aligned to the bit edges."""
    await coherent_case(dut, lc.SIG_CA, 5, channels=NUM_CH, epochs=2300, seed=810)


@cocotb.test()
async def test_coherent_l5_10ms(dut):
    """L5 NH20 sync, then 10 ms dumps on the NH10 periods."""
    await coherent_case(dut, lc.SIG_L5, 10, channels=8, epochs=3700, seed=820)


@cocotb.test()
async def test_coherent_l5_20ms(dut):
    """L5 NH20 sync, then 20 ms dumps on the NH20 periods."""
    await coherent_case(dut, lc.SIG_L5, 20, channels=8, epochs=5700, seed=830)


async def skipped_case(dut, skip_period, skip_long, seed):
    """C/A bit sync, then 20 ms dumps, with dumps that the loops skip. The skips hit the dumps
    whose epoch plus three times the channel is a multiple of skip_period, only those at 20 ms
    when skip_long is set."""
    channels = 12
    epochs = 2600
    coh_ms = 20
    bit_base = 5
    coh_code = lc.COH_CODES[coh_ms]
    log = dut._log

    await reset(dut)
    write_noise(seed, epochs, channels=channels)
    settings(dut, seed, epochs=epochs, channels=channels, sig_mode=lc.SIG_CA,
             amplitude_milli=int(amplitude(COHERENT_CN0) * 1000), data_on=1, bit_base=bit_base,
             record_on=1, skip_period=skip_period, skip_long=skip_long)
    await load_noise(dut)
    await loops_on(dut, lc.SIG_CA, channels=range(channels), pll_bn=10.0, fll_bn=5.0, dll_bn=2.5,
                   coh_ms=coh_ms, sync=True, block_shift=5)
    await run(dut)
    ok = check_harness(dut, log)
    records = rec.read_records(RESULT_FILE, epochs, channels)

    problems = []
    long_skips = 0
    for ch in range(channels):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        truth = (ch + bit_base) % 20
        if not status["bit_sync"] or status["bit_phase"] != truth:
            problems.append(f"ch {ch}: bit sync {status['bit_sync']} phase {status['bit_phase']}, "
                            f"true {truth}")
        found = long_length_change(ch, rows, coh_code, status, problems)
        if found is None:
            continue
        change, _, after = found
        epochs_after = after + 1
        if not np.all((epochs_after - truth) % coh_ms == 0) or np.any(np.diff(epochs_after) != coh_ms):
            problems.append(f"ch {ch}: dumps after epoch {change + 1} at {epochs_after[:6]}...")
        skips = [k for k in epochs_after if (k + 3 * ch) % skip_period == 0]
        long_skips += len(skips)
        if len(after) < 40:
            problems.append(f"ch {ch}: only {len(after)} dumps at {coh_ms} ms")
        long_dump_errors(ch, rows, change, epochs_after, status, problems)
        if status["cn0"] == 0:
            problems.append(f"ch {ch}: no C/N0 block at {coh_ms} ms")
        if int(dut.coh_now[ch].value) != coh_code:
            problems.append(f"ch {ch}: length code {int(dut.coh_now[ch].value)} in effect")
    skipped = int(dut.skipped.value)
    cn0 = np.mean([status_fields(dut, ch)["cn0"] for ch in range(channels)])
    log.info(f"skipped dumps: {skipped} in all, {long_skips} at {coh_ms} ms, C/N0 {cn0:.2f} dB-Hz")
    # one or two blocks of 32 dumps a channel, which read about 1 dB low without skips as well
    if abs(cn0 - COHERENT_CN0) > 1.5:
        problems.append(f"mean C/N0 {cn0:.2f} dB-Hz")
    if long_skips < channels:
        problems.append(f"only {long_skips} dumps skipped at {coh_ms} ms")
    for problem in problems:
        log.error(problem)
    assert ok and not problems


@cocotb.test()
async def test_skipped_dumps(dut):
    """Skipped dumps at 1 ms and at 20 ms keep the bit sync, the epoch count modulo 20, the dump
    alignment and the C/N0 blocks."""
    await skipped_case(dut, 23, 0, 850)


@cocotb.test()
async def test_skipped_long_dumps(dut):
    """Every third dump at 20 ms skipped, which leaves intervals of 40 epochs."""
    await skipped_case(dut, 3, 1, 860)


# Late posts and gaps. The posts of a held channel become pending some epochs after the dump that
# they were formed from, and a gap window hides a channel's dumps from the loops.
LATE_CN0 = 40
NO_GAP = -1000000


def processed(rows):
    """Epoch counts of the dumps that the loops took."""
    return np.flatnonzero((rows[:, rec.DUMP] == 1) & (rows[:, rec.SKIPPED] == 0)) + 1


def state_around(rows, epoch, column):
    """A loop state field before and after the dump of an epoch."""
    return int(rows[epoch - 1, column]), int(rows[epoch, column])


def bit_edges_kept(ch, rows, coh_ms, coh_code, truth, status, problems, least):
    """From the landing of the long length on, every dump ends on a bit edge at the long length."""
    found = long_length_change(ch, rows, coh_code, status, problems)
    if found is None:
        return None
    change, _, after = found
    epochs_after = after + 1
    if not np.all((epochs_after - truth) % coh_ms == 0) or np.any(np.diff(epochs_after) != coh_ms):
        problems.append(f"ch {ch}: dumps after epoch {change + 1} at {epochs_after[:6]}...")
    if np.any(rows[after, rec.LENGTH] != coh_ms):
        problems.append(f"ch {ch}: dump lengths {sorted(set(rows[after, rec.LENGTH]))}")
    if len(after) < least:
        problems.append(f"ch {ch}: only {len(after)} dumps at {coh_ms} ms")
    long_dump_errors(ch, rows, change, epochs_after, status, problems)
    return change, epochs_after


# bit edges of sync_run channel k at epoch counts k + 5 modulo 20
SYNC_BIT_BASE = 5


def sync_bit_phase(ch):
    """Epoch count modulo 20 of the bit edges of a sync_run channel."""
    return (ch + SYNC_BIT_BASE) % 20


def check_bit_phase(ch, status, problems):
    """Bit sync at the true bit phase, which is returned."""
    truth = sync_bit_phase(ch)
    if not status["bit_sync"] or status["bit_phase"] != truth:
        problems.append(f"ch {ch}: bit sync {status['bit_sync']} phase {status['bit_phase']}, "
                        f"true {truth}")
    return truth


async def finish_run(dut, epochs, channels):
    """Run to the end, then the harness check and the records of every epoch."""
    await run(dut)
    return check_harness(dut, dut._log), rec.read_records(RESULT_FILE, epochs, channels)


async def sync_run(dut, seed, epochs, channels, holds, gaps=(), sig=lc.SIG_CA, coh_ms=20, bn_t=0.1):
    """Channels with sync at one long length, with the holds and gap windows given as
    (channels, per_channel keywords). Returns the loop words."""
    period = coh_ms * 1e-3
    costas = sig == lc.SIG_CA
    await reset(dut)
    write_noise(seed, epochs, channels=channels, groups=1 if costas else 2)
    settings(dut, seed, epochs=epochs, channels=channels, sig_mode=sig,
             amplitude_milli=int(amplitude(LATE_CN0) * 1000), data_on=int(costas),
             l5_data_on=int(not costas), nh_on=int(not costas), bit_base=SYNC_BIT_BASE, nh_base=7,
             record_on=1)
    for group, kw in list(holds) + list(gaps):
        per_channel(dut, group, **kw)
    await load_noise(dut)
    words = await loops_on(dut, sig, channels=range(channels), pll_bn=bn_t / period,
                           fll_bn=bn_t / 2 / period, dll_bn=bn_t / 4 / period, coh_ms=coh_ms,
                           sync=True, block_shift=5)
    return words


@cocotb.test()
async def test_late_posts_keep_bit_edges(dut):
    """C/A bit sync with posts that land one to five epochs late, some replaced before they land:
    every 20 ms dump ends on a bit edge."""
    channels = 12
    epochs = 1800
    coh_ms = 20
    coh_code = lc.COH_CODES[coh_ms]
    random_hold = range(0, 6)
    holds = ((random_hold, dict(hold=(1, 4))), (range(6, 10), dict(hold=(2, 2))),
             (range(10, 12), dict(hold=(5, 5))))
    await sync_run(dut, 870, epochs, channels, holds)
    ok, records = await finish_run(dut, epochs, channels)

    problems = []
    replaced = [int(dut.replaced_of[ch].value) for ch in range(channels)]
    for ch in range(channels):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        truth = check_bit_phase(ch, status, problems)
        bit_edges_kept(ch, rows, coh_ms, coh_code, truth, status, problems, 20)
        long_rows = np.flatnonzero((rows[:, rec.DUMP] == 1) & (rows[:, rec.LENGTH] == coh_ms))
        off_edge = [k + 1 for k in long_rows if (k + 1 - truth) % 20]
        if off_edge:
            problems.append(f"ch {ch}: 20 ms dumps off the bit edges at {off_edge[:6]}")
        j = int(dut.j_of[ch].value)
        if j != (epochs - truth) % 20:
            problems.append(f"ch {ch}: index {j} at the last epoch, true {(epochs - truth) % 20}")
        if int(dut.coh_now[ch].value) != coh_code:
            problems.append(f"ch {ch}: length code {int(dut.coh_now[ch].value)} in effect")
        if ch in random_hold and not replaced[ch]:
            problems.append(f"ch {ch}: no post replaced before it landed")
    dut._log.info(f"late posts: replaced before landing per channel {replaced}")
    for problem in problems:
        dut._log.error(problem)
    assert ok and not problems


@cocotb.test()
async def test_long_gap_alias(dut):
    """Gaps of 257 to 300 epochs between two processed dumps are not taken as one epoch, at 1 ms
    before bit sync and at 20 ms after it."""
    channels = 12
    epochs = 2200
    coh_ms = 20
    coh_code = lc.COH_CODES[coh_ms]
    start = 150
    sync_short = range(0, 4)
    fll_only = range(4, 8)
    sync_long = range(8, 12)
    gaps = ((range(0, 2), dict(gap=GAP_EPOCH, start=start, length=256)),
            (range(2, 4), dict(gap=GAP_EPOCH, start=start, length=260)),
            (range(4, 6), dict(gap=GAP_EPOCH, start=start, length=256, step=0.15)),
            (range(6, 7), dict(gap=GAP_EPOCH, start=start, length=260, step=0.15)),
            (range(7, 8), dict(gap=GAP_EPOCH, start=start, length=0, step=0.15)),
            (sync_long, dict(gap=GAP_LONG_POST, start=100, length=270)))
    await sync_run(dut, 880, epochs, channels, (), gaps)

    # The FLL alone moves the carrier on these channels, with no PLL terms and no FLL integrator,
    # so freq changes only by the FLL error.
    ctrl, coefs = lc.loops(PLL_BN, FLL_BN, DLL_BN, sig=lc.SIG_CA, keep_fll=True)
    for k in range(4):
        coefs[k] = 0
    await configure(dut, fll_only, ctrl, coefs)
    ok, records = await finish_run(dut, epochs, channels)

    problems = []
    crossed = 0
    for ch in range(channels):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        truth = sync_bit_phase(ch)
        taken = processed(rows)
        if ch in sync_long:
            skipped = np.flatnonzero(rows[:, rec.SKIPPED] == 1) + 1
            if not skipped.size:
                problems.append(f"ch {ch}: no dump hidden after the long length")
                continue
            gap_end = taken[taken > skipped[-1]]
            before = taken[taken < skipped[0]][-1]
        else:
            end = start + int(dut.gap_len[ch].value)
            gap_end = taken[taken >= end]
            before = taken[taken < start][-1]
        if not gap_end.size or gap_end[0] >= epochs:
            problems.append(f"ch {ch}: no dump taken after the gap")
            continue
        dump = int(gap_end[0])
        bin_after = state_around(rows, dump, rec.BIN)[1]
        if bin_after != dump % 20:
            problems.append(f"ch {ch}: epoch count {bin_after} modulo 20 after the dump of epoch "
                            f"{dump}")
        sign_change = np.sign(rows[dump - 1, rec.PROMPT_I]) != np.sign(rows[before - 1, rec.PROMPT_I])

        if ch in sync_short:
            hist = state_around(rows, dump, rec.HIST)
            crossed += int(sign_change)
            if hist[1] > hist[0]:
                problems.append(f"ch {ch}: bit sync count from epoch {before} to {dump} "
                                f"(histogram {hist[0]} to {hist[1]})")
        if ch in fll_only:
            freq = state_around(rows, dump, rec.FREQ)
            step = (freq[1] - freq[0]) * lc.SAMPLE_RATE / 2.0 ** 40
            dut._log.info(f"ch {ch}: dumps of epochs {before} and {dump}, carrier frequency step "
                          f"{step:+.3f} Hz")
            if dump - before > 1 and freq[1] != freq[0]:
                problems.append(f"ch {ch}: FLL error across epochs {before} to {dump} "
                                f"({step:+.3f} Hz)")
            if dump - before == 1 and abs(step) < 0.5:
                problems.append(f"ch {ch}: phase step at epoch {dump} moved the FLL by only "
                                f"{step:+.3f} Hz")
            continue

        check_bit_phase(ch, status, problems)
        found = bit_edges_kept(ch, rows, coh_ms, coh_code, truth, status, problems, 10)
        if ch in sync_long and found is not None and dump - before <= 256:
            problems.append(f"ch {ch}: gap of only {dump - before} epochs")
        if ch in sync_long and found is not None and np.count_nonzero(found[1] > dump) < 8:
            problems.append(f"ch {ch}: only {np.count_nonzero(found[1] > dump)} long dumps after "
                            f"the gap")
        if int(dut.j_of[ch].value) != (epochs - truth) % 20:
            problems.append(f"ch {ch}: index {int(dut.j_of[ch].value)} at the last epoch")
    dut._log.info(f"prompt sign changed across the gap on {crossed} of {len(sync_short)} channels "
                  f"before bit sync")
    if not crossed:
        problems.append("no prompt sign change across a gap before bit sync")
    for problem in problems:
        dut._log.error(problem)
    assert ok and not problems


@cocotb.test()
async def test_skip_before_first_long(dut):
    """A 1 ms dump skipped between the post of the long length and its landing is not the first
    long dump: the amplitude is rescaled at the first real long dump."""
    channels = 12
    epochs = 1800
    coh_ms = 20
    coh_code = lc.COH_CODES[coh_ms]
    holds = ((range(0, 4), dict(hold=(2, 2), gap=GAP_LONG_POST, start=-1, length=1)),
             (range(4, 8), dict(hold=(3, 3), gap=GAP_LONG_POST, start=-2, length=2)),
             (range(8, 12), dict(hold=(1, 3), gap=GAP_LONG_POST, start=-1, length=1)))
    await sync_run(dut, 890, epochs, channels, holds)
    ok, records = await finish_run(dut, epochs, channels)

    problems = []
    for ch in range(channels):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        truth = check_bit_phase(ch, status, problems)
        found = bit_edges_kept(ch, rows, coh_ms, coh_code, truth, status, problems, 20)
        if found is None:
            continue
        landing = found[0] + 1
        if rows[landing - 2, rec.SKIPPED] != 1:
            problems.append(f"ch {ch}: the dump before the landing at epoch {landing} was taken")

        # the dumps taken from the landing on, up to the first that spans more than an epoch at
        # the long length
        taken = processed(rows)
        previous = taken[taken < landing][-1]
        first = None
        for epoch in taken[taken >= landing]:
            if epoch >= epochs:
                break
            amp = state_around(rows, epoch, rec.AMP)
            ratio = amp[1] / max(amp[0], 1)
            if rows[epoch - 1, rec.LENGTH] == coh_ms and epoch - previous > 1:
                first = epoch
                if ratio < coh_ms / 2:
                    problems.append(f"ch {ch}: amplitude {amp[0]} to {amp[1]} at the first long "
                                    f"dump, epoch {epoch}")
                break
            if ratio > 1.5:
                problems.append(f"ch {ch}: amplitude {amp[0]} to {amp[1]} at the dump of epoch "
                                f"{epoch} (interval {epoch - previous}, 1 ms)")
            previous = epoch
        dut._log.info(f"ch {ch}: long length landed at epoch {landing} after a hidden 1 ms dump, "
                      f"first long dump at epoch {first}")
        if first is None:
            problems.append(f"ch {ch}: no long dump after the landing at epoch {landing}")
        if status["cn0"] == 0 or abs(status["cn0"] - LATE_CN0) > 2.0:
            problems.append(f"ch {ch}: C/N0 {status['cn0']:.2f} dB-Hz")
    for problem in problems:
        dut._log.error(problem)
    assert ok and not problems


@cocotb.test()
async def test_skipped_nh_phase_dump(dut):
    """L5 NH20 sync with the dump at which the phase lands hidden from the loops or the phase
    post landing late: the index is right from then on, with the pure forms and the long length."""
    channels = 8
    epochs = 2000
    coh_ms = 10
    coh_code = lc.COH_CODES[coh_ms]
    gap_channels = range(2, 8)
    holds = ((range(0, 2), dict(hold=(2, 2))),
             (range(2, 4), dict(gap=GAP_SEC_POST, start=0, length=1)),
             (range(4, 6), dict(gap=GAP_SEC_POST, start=1, length=1)),
             (range(6, 8), dict(hold=(1, 3), gap=GAP_SEC_POST, start=-1, length=3)))
    await sync_run(dut, 895, epochs, channels, holds, sig=lc.SIG_L5, coh_ms=coh_ms)
    ok, records = await finish_run(dut, epochs, channels)

    problems = []
    for ch in range(channels):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        landed = np.flatnonzero(rows[:, rec.APPLIED_SEC] >= 0)
        if not status["sec_sync"] or not landed.size:
            problems.append(f"ch {ch}: sec_sync {status['sec_sync']}, {landed.size} phase landings")
            continue
        wrong = [k + 1 for k in landed if rows[k, rec.APPLIED_SEC] != rows[k, rec.TRUE_INDEX]]
        if wrong:
            problems.append(f"ch {ch}: secondary index wrong after the landings at epochs {wrong}")
        after = slice(landed[0] + 1, epochs)
        if np.any(rows[after, rec.INDEX] != rows[after, rec.TRUE_INDEX]):
            problems.append(f"ch {ch}: wipe-off off the NH20 code after epoch {landed[0] + 1}")
        if ch in gap_channels and int(dut.gap_base[ch].value) == NO_GAP:
            problems.append(f"ch {ch}: no secondary phase posted")
        if ch in gap_channels and not np.any(rows[:, rec.SKIPPED] == 1):
            problems.append(f"ch {ch}: no dump hidden around the phase landing")

        # pure forms: the pilot is held on the side that pilot_inv reports, without a slip
        held = float(rows[-100:, rec.PHASE].mean() % 1.0)
        expected = int(abs(held - 0.5) < 0.25)
        slipped = rec.slips(rows[landed[0] + 100:, rec.PHASE])
        if status["pilot_inv"] != expected or slipped:
            problems.append(f"ch {ch}: held phase {held:.3f}, pilot_inv {status['pilot_inv']}, "
                            f"{slipped} slips after the landing")

        found = long_length_change(ch, rows, coh_code, status, problems)
        if found is None:
            continue
        change, _, after_change = found
        epochs_after = after_change + 1
        if (np.any(rows[after_change, rec.TRUE_INDEX] % coh_ms != 0)
                or np.any(np.diff(epochs_after) != coh_ms)):
            problems.append(f"ch {ch}: dumps after epoch {change + 1} at {epochs_after[:6]}...")
        if len(after_change) < 20:
            problems.append(f"ch {ch}: only {len(after_change)} dumps at {coh_ms} ms")
        long_dump_errors(ch, rows, change, epochs_after, status, problems)
        dut._log.info(f"ch {ch}: phase landed at epochs {[k + 1 for k in landed]}, long length at "
                      f"epoch {change + 1}, pilot_inv {status['pilot_inv']}")
    if int(dut.sec_aligned.value) != channels:
        problems.append(f"NH20 wipe-off aligned on {int(dut.sec_aligned.value)}/{channels}")
    for problem in problems:
        dut._log.error(problem)
    assert ok and not problems


@cocotb.test()
async def test_first_long_one_epoch(dut):
    """C/A at 2 ms whose first long post is lost and whose repost lands at an odd index behind a
    hidden 1 ms dump: the one-epoch dump that follows is neither rescaled nor taken into the C/N0
    block, and the rescale comes at the first dump that spans two epochs."""
    channels = 12
    epochs = 1600
    coh_ms = 2
    coh_code = lc.COH_CODES[coh_ms]
    replaced = range(6, 12)
    lost = dict(gap=GAP_LONG_POST, start=0, length=1, lose=LOSE_FIRST_LONG, odd=True)
    holds = ((range(0, 6), lost), (replaced, dict(lost, replace=True)))
    ctrl, _ = await sync_run(dut, 900, epochs, channels, holds, coh_ms=coh_ms, bn_t=0.04)
    ok, records = await finish_run(dut, epochs, channels)

    problems = []
    for ch in range(channels):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        truth = check_bit_phase(ch, status, problems)
        lost_at = int(dut.lost_at[ch].value)
        if not lost_at or (ch in replaced and not int(dut.replaced_of[ch].value)):
            problems.append(f"ch {ch}: first long post lost at epoch {lost_at}, "
                            f"{int(dut.replaced_of[ch].value)} posts replaced")
        found = bit_edges_kept(ch, rows, coh_ms, coh_code, truth, status, problems, 100)
        if found is None:
            continue
        landing = found[0] + 1
        index = int(rows[landing - 1, rec.APPLIED_SEC])
        if index % 2 == 0 or rows[landing - 1, rec.SKIPPED] != 1:
            problems.append(f"ch {ch}: long length landed at epoch {landing} with index {index}, "
                            f"hidden {int(rows[landing - 1, rec.SKIPPED])}")
            continue

        # the dump one epoch after the landing, then the first dump of two epochs
        taken = processed(rows)
        short, first = taken[taken > landing][:2]
        if short != landing + 1 or first != landing + 3:
            problems.append(f"ch {ch}: dumps taken at epochs {short} and {first} after the "
                            f"landing at epoch {landing}")
            continue
        amp = state_around(rows, short, rec.AMP)
        if amp[1] / max(amp[0], 1) > 1.5:
            problems.append(f"ch {ch}: amplitude {amp[0]} to {amp[1]} at the one-epoch dump of "
                            f"epoch {short}")
        amp = state_around(rows, first, rec.AMP)
        if amp[1] / max(amp[0], 1) < 1.5:
            problems.append(f"ch {ch}: amplitude {amp[0]} to {amp[1]} at the first long dump, "
                            f"epoch {first}")

        # every block at 2 ms starts from the first long dump and matches the estimator's model
        blocks = [b for b in cn0_blocks(rows, ctrl) if b[0] == coh_ms]
        if len(blocks) < 2:
            problems.append(f"ch {ch}: {len(blocks)} complete C/N0 blocks at {coh_ms} ms")
        for _, last, model, reported in blocks:
            if abs(reported - model) > CN0_MODEL_LIMIT:
                problems.append(f"ch {ch}: block ending at epoch {last + 1} reads {reported:.2f} "
                                f"dB-Hz, model {model:.2f}")
        dut._log.info(f"ch {ch}: first long post lost at epoch {lost_at}, length landed at epoch "
                      f"{landing} with index {index}, first long dump at epoch {first}, "
                      f"C/N0 {status['cn0']:.2f} dB-Hz")
    for problem in problems:
        dut._log.error(problem)
    assert ok and not problems


# least number of channels on which each case of the first long dump must arise
FIRST_LONG_LEAST = 4


@cocotb.test()
async def test_partial_first_long_block(dut):
    """C/A at 4 ms with the 1 ms dumps before the landing hidden, so that the first long dump can
    span 2 or 3 epochs and yet come exactly 4 epochs after the last dump the loops took, or span 4
    epochs and come later: the C/N0 block restarts at that dump, which enters it only if it spans
    4 epochs."""
    channels = NUM_CH
    epochs = 1500
    coh_ms = 4
    coh_code = lc.COH_CODES[coh_ms]

    # The hold of 1 to 4 epochs sets where the landing falls on the 4-epoch grid. Even channels
    # hide the dump at the landing and odd channels that one and the one before it.
    holds = []
    for ch in range(channels):
        hold = 1 + (ch // 2) % 4
        holds.append(([ch], dict(hold=(hold, hold), gap=GAP_LONG_POST, start=-(ch % 2),
                                 length=1 + ch % 2)))
    ctrl, _ = await sync_run(dut, 940, epochs, channels, holds, coh_ms=coh_ms, bn_t=0.04)
    ok, records = await finish_run(dut, epochs, channels)
    block = 1 << min(7, (ctrl >> 12) & 0xF)

    problems = []
    partial, late = [], []
    for ch in range(channels):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        truth = check_bit_phase(ch, status, problems)
        found = bit_edges_kept(ch, rows, coh_ms, coh_code, truth, status, problems, 100)
        if found is None:
            continue
        landing = found[0] + 1

        # own span of every dump, hidden or taken, and the first taken dump at the long length
        # that spans more than an epoch
        dumps = np.flatnonzero(rows[:, rec.DUMP] == 1) + 1
        span = dict(zip(dumps, np.diff(dumps, prepend=0)))
        taken = processed(rows)
        long_taken = [k for k in taken[taken > landing] if rows[k - 1, rec.LENGTH] == coh_ms]
        longer = [k for k in long_taken if span[k] > 1]
        if not longer:
            problems.append(f"ch {ch}: no dump of more than an epoch after the landing at "
                            f"epoch {landing}")
            continue
        first = longer[0]
        gap = first - taken[taken < first][-1]
        if span[first] < coh_ms and gap == coh_ms:
            partial.append(ch)
        if span[first] == coh_ms and gap > coh_ms:
            late.append(ch)

        # The status may change only after the last dump of a block, and then reads the model's
        # estimate on the block's own sums.
        cn0 = rows[:, rec.STATUS].astype(np.int64) & 0xFFFF
        prompt = scaled_prompts(rows, ctrl)
        members = [k for k in long_taken if k >= first and span[k] == coh_ms]
        ends = members[block - 1::block]
        complete = 0
        for k in long_taken:
            if k < first or k >= epochs:
                continue
            if k not in ends:
                if cn0[k] != cn0[k - 1]:
                    position = members.index(k) % block + 1 if k in members else 0
                    problems.append(f"ch {ch}: C/N0 from {cn0[k - 1] / 256:.2f} to "
                                    f"{cn0[k] / 256:.2f} dB-Hz after the dump of epoch {k} "
                                    f"(span {span[k]}, dump {position} of its block)")
                continue
            start = members.index(k) - block + 1
            model = lm.cn0_estimate(prompt[np.array(members[start:start + block]) - 1],
                                    coh_ms * 1e-3)
            if abs(cn0[k] / 256 - model) > CN0_MODEL_LIMIT:
                problems.append(f"ch {ch}: block ending at epoch {k} reads {cn0[k] / 256:.2f} "
                                f"dB-Hz, model {model:.2f}")
            complete += 1
        if not complete:
            problems.append(f"ch {ch}: no complete C/N0 block at {coh_ms} ms")
        dut._log.info(f"ch {ch}: hold {int(dut.hold_min[ch].value)}, length landed at epoch "
                      f"{landing}, first long dump at epoch {first} spans {span[first]} epochs, "
                      f"{gap} epochs after the last taken dump, {complete} blocks at {coh_ms} ms")
    dut._log.info(f"first long dump shorter than {coh_ms} epochs and {coh_ms} epochs after the "
                  f"last taken dump on channels {partial}, of {coh_ms} epochs and later on "
                  f"channels {late}")
    if min(len(partial), len(late)) < FIRST_LONG_LEAST:
        problems.append(f"cases built on {len(partial)} and {len(late)} channels, at least "
                        f"{FIRST_LONG_LEAST} each needed")
    for problem in problems:
        dut._log.error(problem)
    assert ok and not problems


SEED_LOST_CN0 = 45
SEED_LOST_DOPPLER = 3.0
HANDOVER_EPOCH = 1415


async def unsynced_seed_lost(dut, sig, coh_ms, seed):
    """Channels without sync at a long length whose seed post, the first to carry the length, is
    dropped (0 to 3) or replaced (4 to 7), with a 3 Hz error at the handover."""
    channels = 8
    epochs = 1000
    coh_code = lc.COH_CODES[coh_ms]
    replaced = range(4, 8)
    period = coh_ms * 1e-3
    await reset(dut)
    write_noise(seed, epochs, channels=channels)
    settings(dut, seed, epochs=epochs, channels=channels, sig_mode=sig,
             amplitude_milli=int(amplitude(SEED_LOST_CN0) * 1000),
             dopp_offset_mhz=round(SEED_LOST_DOPPLER * 1000), record_on=1)
    per_channel(dut, range(0, 4), lose=LOSE_SEED)
    per_channel(dut, replaced, lose=LOSE_SEED, replace=True)
    await load_noise(dut)
    await loops_on(dut, sig, channels=range(channels), pll_bn=0.2 / period, fll_bn=0.1 / period,
                   dll_bn=0.05 / period, coh_ms=coh_ms, block_shift=5)
    await run(dut)
    problems = [] if check_harness(dut, dut._log) else ["harness"]
    records = rec.read_records(RESULT_FILE, epochs, channels)

    name = "C/A" if sig == lc.SIG_CA else "L5"
    for ch in range(channels):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        lost_at = int(dut.lost_at[ch].value)
        if not lost_at or (ch in replaced and not int(dut.replaced_of[ch].value)):
            problems.append(f"ch {ch}: seed post lost at epoch {lost_at}, "
                            f"{int(dut.replaced_of[ch].value)} posts replaced")
        found = long_length_change(ch, rows, coh_code, status, problems)
        if found is None:
            problems.append(f"ch {ch}: phase error {rows[-1, rec.PHASE]:+.2f} cycle at the "
                            f"end, length code {int(dut.coh_now[ch].value)} in effect")
            continue
        change, _, after = found
        epochs_after = after + 1
        if change + 1 > lost_at + 3 or np.any(np.diff(epochs_after) != coh_ms):
            problems.append(f"ch {ch}: length landed at epoch {change + 1}, dumps after "
                            f"it at {epochs_after[:6]}...")
        ends = np.concatenate(([change + 1], epochs_after))
        slipped = rec.slips(rec.interval_means(rows[:, rec.PHASE], ends))
        delay = np.abs(rec.interval_means(rows[:, rec.DELAY], ends)).max()
        if slipped or not status["phase_lock"] or delay >= CODE_LOCK:
            problems.append(f"ch {ch}: {slipped} slips, phase lock {status['phase_lock']}, code "
                            f"error up to {delay:.3f} chip")
        dut._log.info(f"ch {ch}: seed post lost at epoch {lost_at}, {coh_ms} ms landed at "
                      f"epoch {change + 1}, phase error {rows[-1, rec.PHASE]:+.3f} cycle at the "
                      f"end, phase lock {status['phase_lock']}, C/N0 {status['cn0']:.2f} dB-Hz")
    return [f"{name} at {coh_ms} ms, {problem}" for problem in problems]


async def wait_epoch(dut, epoch):
    while int(dut.epoch_now.value) < epoch:
        await FallingEdge(dut.clk)


async def wait_run_epoch(dut, epoch):
    """Wait for an epoch of the run about to start. The epoch count holds the end of the run
    before until this run starts, so the wait first lets it start again."""
    while int(dut.epoch_now.value) >= epoch:
        await FallingEdge(dut.clk)
    await wait_epoch(dut, epoch)


async def loops_off_on(dut, epoch, channels, ctrl, coefs):
    """LOOPS off and on again for the channels once the run reaches the epoch."""
    await wait_epoch(dut, epoch)
    await configure(dut, channels, ctrl & ~1, coefs)
    await configure(dut, channels, ctrl, coefs)


async def handover_seed_lost(dut, seed):
    """C/A channels with sync that are handed over again at 20 ms (LOOPS off and on) and whose
    seed post, which takes the length back to one epoch, is dropped (0 to 3) or replaced (4 to
    7)."""
    channels = 8
    epochs = 2800
    coh_ms = 20
    coh_code = lc.COH_CODES[coh_ms]
    handover = HANDOVER_EPOCH
    replaced = range(4, 8)
    lost = dict(lose=LOSE_SEED, lose_from=handover)
    holds = ((range(0, 4), lost), (replaced, dict(lost, replace=True)))
    ctrl, coefs = await sync_run(dut, seed, epochs, channels, holds)
    cocotb.start_soon(loops_off_on(dut, handover, range(channels), ctrl, coefs))
    await run(dut)
    problems = [] if check_harness(dut, dut._log) else ["harness"]
    records = rec.read_records(RESULT_FILE, epochs, channels)

    for ch in range(channels):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        truth = sync_bit_phase(ch)
        lost_at = int(dut.lost_at[ch].value)
        if rows[handover - 1, rec.LENGTH] != coh_ms:
            problems.append(f"ch {ch}: length {int(rows[handover - 1, rec.LENGTH])} at the "
                            f"handover")
            continue
        if lost_at < handover or (ch in replaced and not int(dut.replaced_of[ch].value)):
            problems.append(f"ch {ch}: seed post lost at epoch {lost_at}, "
                            f"{int(dut.replaced_of[ch].value)} posts replaced")
        short = np.flatnonzero(rows[handover:, rec.APPLIED_COH] == lc.COH_CODES[1])
        if not short.size:
            problems.append(f"ch {ch}: length not back to 1 ms after the handover, length "
                            f"code {int(dut.coh_now[ch].value)} in effect")
            continue
        check_bit_phase(ch, status, problems)

        # from a multiple of 20 epochs, so that the bit edges keep their epochs modulo 20
        base = handover - handover % 20
        found = bit_edges_kept(ch, rows[base:], coh_ms, coh_code, truth, status, problems, 10)
        back = handover + short[0] + 1
        again = base + found[0] + 1 if found is not None else None
        dut._log.info(f"ch {ch}: seed post lost at epoch {lost_at}, 1 ms from epoch {back}, "
                      f"{coh_ms} ms again from epoch {again}, C/N0 {status['cn0']:.2f} dB-Hz")
    return [f"handover, {problem}" for problem in problems]


@cocotb.test()
async def test_length_post_lost(dut):
    """Seed posts lost before they land: channels without sync still reach their long length and
    lock, and a channel with sync handed over at 20 ms goes back to 1 ms and reaches bit sync."""
    problems = []
    problems += await unsynced_seed_lost(dut, lc.SIG_CA, 20, 910)
    problems += await unsynced_seed_lost(dut, lc.SIG_L5, 10, 920)
    problems += await handover_seed_lost(dut, 930)
    for problem in problems:
        dut._log.error(problem)
    assert not problems


# Handover again at the long length. A channel without ctrl[4] is seeded from a dump that already
# spans 20 ms, so its smoothed amplitude, prompt power and noise already hold 20 ms values. The
# same holds for a channel that a STEER put at 20 ms before its first LOOPS.
REHANDOVER_SEED = 960
REHANDOVER_EPOCHS = 3000
REHANDOVER_CHANNELS = 8
REHANDOVER_COH_MS = 20
# limits of the run handed over again, against the control run on the same noise without it
AMP_FACTOR = 1.5
CN0_FROM_CONTROL = 1.5
PHASE_FACTOR = 1.5
# mean C/N0 of the control run against the truth
CONTROL_CN0_LIMIT = 1.5
# seeded amplitude against the magnitude of the scaled prompt of the seed dump
SEED_AMP_TOLERANCE = 0.01


def rehandover_figures(dut, rows, ch, handover, ctrl, steered=False):
    """Figures of one channel around the handover epoch: the amplitude after the first dump taken
    after it and the magnitude of that dump's scaled prompt (16.8), the epochs that dump spans and
    the dump lengths from there on, the amplitudes after the later dumps against a reference, the
    C/N0 reported by the blocks that end after the handover, and the phase rms (degrees, about the
    mean) and slips of the dumps after it. The reference is the amplitude after the last dump taken
    before the handover, or with `steered`, for a channel that was not in loop mode before it, the
    amplitude after the first dump taken after it."""
    status = status_fields(dut, ch)

    # the state after the dump of epoch k is recorded with epoch k + 1
    taken = processed(rows)
    taken = taken[taken < len(rows)]
    later = taken[taken > handover]
    first = later[0]
    if steered:
        before, later = rows[first, rec.AMP], later[1:]
    else:
        before = rows[taken[taken < handover][-1], rec.AMP]
    after = rows[later, rec.AMP]
    prompt = 256.0 * abs(scaled_prompts(rows[first - 1:first], ctrl)[0])

    # a block report is a change of the status C/N0 to a value other than zero
    cn0 = np.append((rows[handover:, rec.STATUS].astype(np.int64) & 0xFFFF) / 256.0, status["cn0"])
    changed = np.flatnonzero(np.diff(cn0)) + 1
    reports = [value for value in cn0[changed] if value > 0]

    dumps = np.flatnonzero(rows[:, rec.DUMP] == 1) + 1
    ends = dumps[np.searchsorted(dumps, handover, side="right") - 1:]
    phase = rec.interval_means(rows[:, rec.PHASE], ends)
    rms = float(np.sqrt(np.mean((phase - phase.mean()) ** 2))) * 360.0
    return dict(before=before, amps=after, low=after.min() / before, high=after.max() / before,
                first=rows[first, rec.AMP], prompt=prompt,
                span=int(first - dumps[dumps < first][-1]),
                lengths=sorted(set(rows[first - 1:, rec.LENGTH].astype(int))),
                reports=reports, rms=rms, dumps=len(phase), slips=rec.slips(phase),
                lock=status["phase_lock"])


async def rehandover_run(dut, mode):
    """Eight C/A channels without ctrl[4] at 20 ms and 45 dB-Hz, in loop mode from the start
    ("control"), with LOOPS off and on at the handover epoch ("handover"), or put at 20 ms by a
    STEER at the start and handed to the loops by LOOPS at the handover epoch ("steer"). Returns
    the harness result, the figures of each channel and the loop words."""
    channels = REHANDOVER_CHANNELS
    period = REHANDOVER_COH_MS * 1e-3
    steered = mode == "steer"
    await reset(dut)
    write_noise(REHANDOVER_SEED, REHANDOVER_EPOCHS, channels=channels)
    settings(dut, REHANDOVER_SEED, epochs=REHANDOVER_EPOCHS, channels=channels, sig_mode=lc.SIG_CA,
             amplitude_milli=int(amplitude(SEED_LOST_CN0) * 1000), record_on=1,
             steer_on=int(steered), steer_coh=lc.COH_CODES[REHANDOVER_COH_MS] if steered else 0)
    await load_noise(dut)
    words = lc.loops(0.2 / period, 0.1 / period, 0.05 / period, REHANDOVER_COH_MS, sig=lc.SIG_CA,
                     block_shift=5)
    if not steered:
        await configure(dut, range(channels), *words)

    async def handover():
        await wait_run_epoch(dut, HANDOVER_EPOCH)
        if steered:
            await configure(dut, range(channels), *words)
        else:
            await loops_off_on(dut, HANDOVER_EPOCH, range(channels), *words)

    if mode != "control":
        cocotb.start_soon(handover())
    ok, records = await finish_run(dut, REHANDOVER_EPOCHS, channels)
    figures = [rehandover_figures(dut, records[:, ch], ch, HANDOVER_EPOCH, words[0], steered)
               for ch in range(channels)]
    reference = "after the seed" if steered else "before"
    for ch, f in enumerate(figures):
        reports = ", ".join(f"{value:.2f}" for value in f["reports"])
        dut._log.info(f"{mode} ch {ch}: A {f['before'] / 256:.0f} {reference}, {f['low']:.3f} to "
                      f"{f['high']:.3f} of it after, C/N0 blocks {reports} dB-Hz, phase rms "
                      f"{f['rms']:.2f} deg over {f['dumps']} dumps, {f['slips']} slips, "
                      f"phase lock {f['lock']}")
    return ok, figures, words


def mean_cn0(figures):
    return float(np.mean([value for f in figures for value in f["reports"]]))


async def rehandover_control(dut):
    """Control run without a handover, which must keep its amplitude, lock without a slip and read
    the true C/N0. Returns its figures and its mean C/N0."""
    log = dut._log
    handover = HANDOVER_EPOCH
    ok, control, words = await rehandover_run(dut, "control")
    control_cn0 = mean_cn0(control)
    gains = lc.word_gains(*words, REHANDOVER_COH_MS)
    response = lc.loop_response(lc.pll_filter(*gains["pll"]), 4000)
    period = REHANDOVER_COH_MS * 1e-3
    theory = theory_pll(SEED_LOST_CN0, True, 0.2 / period, period) * math.sqrt(
        rec.mean_removed_fraction(response, control[0]["dumps"]))
    rms = [f["rms"] for f in control]
    log.info(f"control: mean C/N0 after epoch {handover} {control_cn0:.2f} dB-Hz (truth "
             f"{SEED_LOST_CN0}), phase rms {min(rms):.2f} to {max(rms):.2f} deg (theory about the "
             f"mean {theory:.2f} deg)")
    faults = [] if ok else ["harness"]
    for ch, f in enumerate(control):
        if f["low"] < 1 / AMP_FACTOR or f["high"] > AMP_FACTOR or f["slips"] or not f["lock"]:
            faults.append(f"ch {ch}: A {f['low']:.3f} to {f['high']:.3f} of its value before "
                          f"epoch {handover}, {f['slips']} slips, phase lock {f['lock']}")
    if not abs(control_cn0 - SEED_LOST_CN0) <= CONTROL_CN0_LIMIT:
        faults.append(f"mean C/N0 {control_cn0:.2f} dB-Hz")
    if faults:
        raise RuntimeError("control run: " + "; ".join(faults))
    return control, control_cn0


def jitter_faults(figures, phase_limit, phase_floor=0.0):
    return [f"ch {ch}: phase rms {f['rms']:.2f} deg, {f['slips']} slips, phase lock {f['lock']}"
            for ch, f in enumerate(figures)
            if not phase_floor <= f["rms"] <= phase_limit or f["slips"] or not f["lock"]]


@cocotb.test()
async def test_rehandover_at_long_length(dut):
    """C/A channels without ctrl[4] handed over again (LOOPS off and on) while they dump at 20 ms
    keep their amplitude, C/N0 and phase jitter, against a control run without the handover."""
    log = dut._log
    control, control_cn0 = await rehandover_control(dut)

    # LOOPS off and on at the handover epoch, on the same noise
    ok, again, _ = await rehandover_run(dut, "handover")
    if not ok:
        raise RuntimeError("harness of the run handed over again")
    phase_limit = PHASE_FACTOR * max(f["rms"] for f in control)
    again_cn0 = mean_cn0(again)
    log.info(f"limits: A within {1 / AMP_FACTOR:.3f} to {AMP_FACTOR} of its value before the "
             f"handover, mean C/N0 within {CN0_FROM_CONTROL} dB of the control's {control_cn0:.2f} "
             f"dB-Hz, phase rms at most {phase_limit:.2f} deg ({PHASE_FACTOR} times the control's "
             f"largest), no slip and phase lock")
    problems = []
    for ch, f in enumerate(again):
        if f["low"] < 1 / AMP_FACTOR or f["high"] > AMP_FACTOR:
            problems.append(f"ch {ch}: A {f['low']:.3f} to {f['high']:.3f} of its value before "
                            f"the handover")
    problems += jitter_faults(again, phase_limit)
    if not abs(again_cn0 - control_cn0) <= CN0_FROM_CONTROL:
        problems.append(f"mean C/N0 {again_cn0:.2f} dB-Hz after the handover, control "
                        f"{control_cn0:.2f} dB-Hz")
    for problem in problems:
        log.error(problem)
    assert not problems


@cocotb.test()
async def test_seed_after_long_steer(dut):
    """C/A channels without ctrl[4] that a STEER put at 20 ms before their first LOOPS keep the
    amplitude seeded from a 20 ms dump, and read the C/N0 and phase jitter of a control run on the
    same noise."""
    log = dut._log
    coh_ms = REHANDOVER_COH_MS
    control, control_cn0 = await rehandover_control(dut)

    # STEER to 20 ms at the start, first LOOPS at the handover epoch, on the same noise
    ok, steered, _ = await rehandover_run(dut, "steer")
    if not ok:
        raise RuntimeError("harness of the steered run")
    # An amplitude raised by L a second time lowers the PLL gain by L, which at a static Doppler
    # shows as too little jitter rather than a slip, so the rms has a floor as well.
    phase_limit = PHASE_FACTOR * max(f["rms"] for f in control)
    phase_floor = min(f["rms"] for f in control) / PHASE_FACTOR
    steered_cn0 = mean_cn0(steered)
    seeded = [f["first"] / f["prompt"] for f in steered]
    against = [f["first"] / c["first"] for f, c in zip(steered, control)]
    log.info(f"steer: seeded A {min(seeded):.4f} to {max(seeded):.4f} of the seed prompt "
             f"magnitude, {min(against):.3f} to {max(against):.3f} of the control's A, then "
             f"{min(f['low'] for f in steered):.3f} to {max(f['high'] for f in steered):.3f} of "
             f"the seeded A, mean C/N0 {steered_cn0:.2f} dB-Hz (control {control_cn0:.2f}, truth "
             f"{SEED_LOST_CN0}), phase rms {min(f['rms'] for f in steered):.2f} to "
             f"{max(f['rms'] for f in steered):.2f} deg")
    log.info(f"limits: seeded A within {SEED_AMP_TOLERANCE:.0%} of the seed prompt magnitude and "
             f"within {1 / AMP_FACTOR:.3f} to {AMP_FACTOR} of the control's A, later A within "
             f"{1 / AMP_FACTOR:.3f} to {AMP_FACTOR} of the seeded A, mean C/N0 within "
             f"{CN0_FROM_CONTROL} dB of the control and {CONTROL_CN0_LIMIT} dB of the truth, phase "
             f"rms {phase_floor:.2f} to {phase_limit:.2f} deg (the control's smallest over "
             f"{PHASE_FACTOR} to its largest times {PHASE_FACTOR}), no slip and phase lock")
    problems = []
    for ch, f in enumerate(steered):
        if f["span"] != coh_ms or f["lengths"] != [coh_ms]:
            problems.append(f"ch {ch}: seed dump spans {f['span']} epochs, lengths {f['lengths']} "
                            f"from it on")
        if (abs(seeded[ch] - 1) > SEED_AMP_TOLERANCE
                or not 1 / AMP_FACTOR <= against[ch] <= AMP_FACTOR):
            problems.append(f"ch {ch}: seeded A {f['first'] / 256:.1f}, prompt magnitude "
                            f"{f['prompt'] / 256:.1f}, control {control[ch]['first'] / 256:.1f}")
        if f["low"] < 1 / AMP_FACTOR or f["high"] > AMP_FACTOR:
            problems.append(f"ch {ch}: A {f['low']:.3f} to {f['high']:.3f} of its seeded value")
    problems += jitter_faults(steered, phase_limit, phase_floor)
    if (not abs(steered_cn0 - control_cn0) <= CN0_FROM_CONTROL
            or not abs(steered_cn0 - SEED_LOST_CN0) <= CONTROL_CN0_LIMIT):
        problems.append(f"mean C/N0 {steered_cn0:.2f} dB-Hz after the seed, control "
                        f"{control_cn0:.2f} dB-Hz, truth {SEED_LOST_CN0}")
    for problem in problems:
        log.error(problem)
    assert not problems


# Seeds from a dump of another length than the seed post sets. A seed from a dump of k epochs is
# scaled to the length that its own post sets, and a dump whose span differs from the length that
# the smoothed values hold is held out, unless it is a dump at the long length after that length
# was posted. Eight C/A channels at 45 dB-Hz are put at a length by a STEER at the start and handed
# to the loops by LOOPS a few epochs later, or handed over again by LOOPS off, a STEER and LOOPS on.
SEED_CHANNELS = 8
SEED_CN0 = 45
SEED_LOOPS_EPOCH = 5
SEED_POWER_TOLERANCE = 0.02
SHORT_SEED_EPOCHS = 2000
OTHER_SEED_EPOCHS = 400
ONE_EPOCH_SEED_EPOCHS = 600
SYNC_SEED_EPOCHS = 1100
LONG_SEED_EPOCHS = 1400
LONG_SEED_HANDOVER = 810
# the first 20 ms dumps after a seed from a 10 ms dump, against their own prompt magnitude
OTHER_SEED_DUMPS = 5
# carrier step of the STEER at the handover, 0.2 Hz
LONG_SEED_STEER = 21


def seed_words(coh_ms, **ctrl):
    """Loop words of 5 Hz (PLL), 2 Hz (FLL) and 1 Hz (DLL), Bn T 0.1, 0.04 and 0.02 at 20 ms."""
    return lc.loops(5.0, 2.0, 1.0, coh_ms, sig=lc.SIG_CA, block_shift=5, **ctrl)


async def configure_at(dut, epoch, channels, ctrl, coefs):
    await wait_run_epoch(dut, epoch)
    await configure(dut, channels, ctrl, coefs)


async def steer(dut, channels):
    """A STEER of the host for each channel, with the carrier step and length of the hook's."""
    await FallingEdge(dut.clk)
    for ch in channels:
        dut.py_steer_valid.value = 1
        dut.py_steer_chan.value = ch
        await FallingEdge(dut.clk)
    dut.py_steer_valid.value = 0


async def loops_off_steer_on(dut, epoch, channels, ctrl, coefs):
    """LOOPS off, a STEER and LOOPS on again for the channels once the run reaches the epoch."""
    await wait_run_epoch(dut, epoch)
    await configure(dut, channels, ctrl & ~1, coefs)
    await steer(dut, channels)
    await configure(dut, channels, ctrl, coefs)


async def seed_run(dut, seed, epochs, words, steer_ms=0, loops_at=0, handover=0, groups=(), **kw):
    """Seed channels with the loop words, put at steer_ms by a STEER at the start when it is
    given. LOOPS comes at the epoch loops_at, or before the run when it is zero, and LOOPS off, a
    STEER with the hook's settings and LOOPS on come at the epoch `handover` when it is given.
    groups are (channels, per_channel keywords). Returns the harness result and the records."""
    channels = SEED_CHANNELS
    await reset(dut)
    write_noise(seed, epochs, channels=channels)
    settings(dut, seed, epochs=epochs, channels=channels, sig_mode=lc.SIG_CA,
             amplitude_milli=int(amplitude(SEED_CN0) * 1000), record_on=1,
             steer_on=int(steer_ms > 0), steer_coh=lc.COH_CODES[steer_ms] if steer_ms else 0, **kw)
    for group, options in groups:
        per_channel(dut, group, **options)
    await load_noise(dut)
    if loops_at:
        cocotb.start_soon(configure_at(dut, loops_at, range(channels), *words))
    else:
        await configure(dut, range(channels), *words)
    if handover:
        cocotb.start_soon(loops_off_steer_on(dut, handover, range(channels), *words))
    ok, records = await finish_run(dut, epochs, channels)
    good, bad = int(dut.seed_ok.value), int(dut.seed_bad.value)
    expected = channels * (2 if handover else 1)
    if good != expected or bad:
        dut._log.error(f"seed posts: {good} equal to *_next, {bad} not, {expected} expected")
        ok = False
    return ok, records


def seed_figures(rows, loops_epoch, ctrl, post_ms, hold=0):
    """Figures of the seed of one channel after LOOPS at an epoch, for a seed post that sets
    post_ms. They hold the seed dump's epoch and span, A (16.8) and P after it with the values
    that the seed prompt gives when scaled to post_ms, the dumps taken after the seed up to the
    landing of its post that do not span post_ms (held out) with A and P after each, and the
    epochs at which the FCWs in effect differ from the seed's before the post formed from the first
    dump used after the seed lands. `hold` is the post hold of the channel in epochs."""
    dumps = np.flatnonzero(rows[:, rec.DUMP] == 1) + 1
    taken = processed(rows)
    taken = taken[taken < len(rows)]
    seed = taken[taken > loops_epoch][0]
    span = int(seed - dumps[dumps < seed][-1])
    prompt = abs(scaled_prompts(rows[seed - 1:seed], ctrl)[0])
    scale = post_ms / span
    landed = np.flatnonzero(rows[seed:, rec.APPLIED_COH] == lc.COH_CODES[post_ms])
    f = dict(seed=int(seed), span=span, length=int(rows[seed - 1, rec.LENGTH]),
             amp=int(rows[seed, rec.AMP]), expected=256.0 * prompt * scale,
             power=int(rows[seed, rec.POWER]), expected_power=(prompt * scale) ** 2,
             landing=None, held=[], used=None, lands=None, moved=[])
    if not landed.size:
        return f
    landing = seed + 1 + landed[0]
    after = taken[taken > seed]
    spans = after - dumps[np.searchsorted(dumps, after) - 1]
    out = (after <= landing) & (spans != post_ms)
    held = after[out]
    used = after[after > held[-1]][0] if held.size else after[0]
    lands = dumps[dumps >= used + 1 + hold]
    f.update(landing=int(landing), used=int(used),
             held=[(int(e), int(s), int(rows[e, rec.AMP]), int(rows[e, rec.POWER]))
                   for e, s in zip(held, spans[out])])
    if lands.size and lands[0] < len(rows):
        f["lands"] = int(lands[0])
        window = rows[seed:f["lands"]]
        moved = ((window[:, rec.CARRIER_FCW] != rows[seed, rec.CARRIER_FCW])
                 | (window[:, rec.CODE_FCW] != rows[seed, rec.CODE_FCW]))
        f["moved"] = [int(seed + 1 + k) for k in np.flatnonzero(moved)]
    return f


def seed_faults(ch, f, span, held_count):
    """Seed checks of one channel's seed figures: the span of the seed dump, A and P after it,
    the number of dumps held out with A and P unchanged exactly across them, and the FCWs in
    effect up to the landing of the first post formed from a dump that the loops use."""
    faults = []
    if f["span"] != span:
        faults.append(f"ch {ch}: seed dump at epoch {f['seed']} spans {f['span']} epochs, "
                      f"{span} intended")
    if abs(f["amp"] / f["expected"] - 1) > SEED_AMP_TOLERANCE:
        faults.append(f"ch {ch}: A {f['amp'] / 256:.1f} after the seed at epoch {f['seed']}, "
                      f"{f['expected'] / 256:.1f} expected")
    if abs(f["power"] / f["expected_power"] - 1) > SEED_POWER_TOLERANCE:
        faults.append(f"ch {ch}: P {f['power']} after the seed at epoch {f['seed']}, "
                      f"{f['expected_power']:.0f} expected")
    if f["landing"] is None or f["lands"] is None:
        faults.append(f"ch {ch}: seed post landed at epoch {f['landing']}, the post of the first "
                      f"dump used after it at epoch {f['lands']}")
        return faults
    if len(f["held"]) != held_count:
        faults.append(f"ch {ch}: dumps held out at epochs {[h[0] for h in f['held']]}, "
                      f"{held_count} expected up to the landing at epoch {f['landing']}")
    moved = [(epoch, amp, power) for epoch, _, amp, power in f["held"]
             if amp != f["amp"] or power != f["power"]]
    if moved:
        faults.append(f"ch {ch}: A {f['amp']} and P {f['power']} after the seed moved by the dumps "
                      f"held out, (epoch, A, P) {moved}")
    if f["moved"]:
        faults.append(f"ch {ch}: FCW in effect off the seed's at epochs {f['moved'][:4]}, before "
                      f"the post of the dump of epoch {f['used']} landed at epoch {f['lands']}")
    return faults


def seed_log(dut, ch, f):
    held = ", ".join(f"{epoch} ({span} epochs)" for epoch, span, _, _ in f["held"]) or "none"
    dut._log.info(f"ch {ch}: seed at epoch {f['seed']} over {f['span']} epochs, A "
                  f"{f['amp'] / 256:.1f} ({f['amp'] / f['expected']:.4f} of the scaled prompt), P "
                  f"{f['power'] / f['expected_power']:.4f} of it, seed post landed at epoch "
                  f"{f['landing']}, dumps held out {held}, first used {f['used']}, its post landed "
                  f"at epoch {f['lands']}")


def phase_faults(ch, rows, start, status):
    """Slips of the dump means of the phase error from an epoch on, and the lock at the end."""
    dumps = np.flatnonzero(rows[:, rec.DUMP] == 1) + 1
    ends = dumps[dumps >= start]
    slipped = rec.slips(rec.interval_means(rows[:, rec.PHASE], ends))
    delay = np.abs(rec.interval_means(rows[:, rec.DELAY], ends)).max()
    if slipped or not status["phase_lock"] or delay >= CODE_LOCK:
        return [f"ch {ch}: {slipped} slips from epoch {start}, phase lock {status['phase_lock']}, "
                f"code error up to {delay:.3f} chip"]
    return []


@cocotb.test()
async def test_seed_from_short_long_dump(dut):
    """C/A channels without ctrl[4] that a STEER put at 20 ms and that LOOPS hands to the loops
    before their first long dump ends seed from that dump, which spans 20 (0 to 3) or 19 epochs
    (4 to 7). The seeded amplitude is scaled to 20 ms, and channels 4 to 7 keep the amplitude, C/N0
    and phase jitter of 0 to 3."""
    coh_ms = 20
    full = range(0, 4)
    short = range(4, 8)
    words = seed_words(coh_ms)
    groups = ((full, dict(sec=0)), (short, dict(sec=1)))
    ok, records = await seed_run(dut, 970, SHORT_SEED_EPOCHS, words, steer_ms=coh_ms,
                                 loops_at=SEED_LOOPS_EPOCH, groups=groups)
    problems = [] if ok else ["harness"]
    figures = []
    for ch in range(SEED_CHANNELS):
        rows = records[:, ch]
        f = seed_figures(rows, SEED_LOOPS_EPOCH, words[0], coh_ms)
        seed_log(dut, ch, f)
        problems += seed_faults(ch, f, coh_ms if ch in full else coh_ms - 1, 0)
        figures.append(rehandover_figures(dut, rows, ch, SEED_LOOPS_EPOCH, words[0], steered=True))

    reference = float(np.mean(np.concatenate([figures[ch]["amps"] for ch in full])))
    rms = [figures[ch]["rms"] for ch in full]
    phase_limit = PHASE_FACTOR * max(rms)
    phase_floor = min(rms) / PHASE_FACTOR
    full_cn0 = mean_cn0([figures[ch] for ch in full])
    short_cn0 = mean_cn0([figures[ch] for ch in short])
    for ch, f in enumerate(figures):
        low, high = f["amps"].min() / reference, f["amps"].max() / reference
        dut._log.info(f"ch {ch}: A {low:.3f} to {high:.3f} of the mean of 0 to 3 after the seed, "
                      f"phase rms {f['rms']:.2f} deg over {f['dumps']} dumps, {f['slips']} slips, "
                      f"phase lock {f['lock']}")
        if not 1 / AMP_FACTOR <= low <= high <= AMP_FACTOR:
            problems.append(f"ch {ch}: A {low:.3f} to {high:.3f} of the mean of 0 to 3 after the "
                            f"seed")
    dut._log.info(f"mean A of 0 to 3 {reference / 256:.1f}, mean C/N0 {full_cn0:.2f} dB-Hz (0 to "
                  f"3) and {short_cn0:.2f} dB-Hz (4 to 7), phase rms limits {phase_floor:.2f} to "
                  f"{phase_limit:.2f} deg")
    if not abs(short_cn0 - full_cn0) <= CN0_FROM_CONTROL:
        problems.append(f"mean C/N0 {short_cn0:.2f} dB-Hz on 4 to 7, {full_cn0:.2f} dB-Hz on 0 "
                        f"to 3")
    problems += jitter_faults(figures, phase_limit, phase_floor)
    for problem in problems:
        dut._log.error(problem)
    assert not problems


@cocotb.test()
async def test_seed_at_other_length(dut):
    """C/A channels without ctrl[4] at 20 ms that a STEER put at 10 ms seed from a 10 ms dump. The
    seeded amplitude is scaled to 20 ms, the 10 ms dump before the seed post lands is held out,
    and the amplitude after the first 20 ms dumps matches their prompt magnitude."""
    coh_ms = 20
    words = seed_words(coh_ms)
    groups = ((range(SEED_CHANNELS), dict(sec=0)),)
    ok, records = await seed_run(dut, 975, OTHER_SEED_EPOCHS, words, steer_ms=10,
                                 loops_at=SEED_LOOPS_EPOCH, groups=groups)
    problems = [] if ok else ["harness"]
    for ch in range(SEED_CHANNELS):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        f = seed_figures(rows, SEED_LOOPS_EPOCH, words[0], coh_ms)
        seed_log(dut, ch, f)
        problems += seed_faults(ch, f, 10, 1)
        if f["used"] is None:
            continue

        # A after the first 20 ms dumps against their mean prompt magnitude
        taken = processed(rows)
        first = taken[(taken >= f["used"]) & (taken < len(rows))][:OTHER_SEED_DUMPS]
        prompt = 256.0 * float(np.mean(np.abs(np.concatenate(
            [scaled_prompts(rows[epoch - 1:epoch], words[0]) for epoch in first]))))
        ratio = rows[first, rec.AMP] / prompt
        dut._log.info(f"ch {ch}: A {ratio.min():.3f} to {ratio.max():.3f} of the mean prompt "
                      f"magnitude {prompt / 256:.1f} after the 20 ms dumps of epochs {first[0]} to "
                      f"{first[-1]}, phase lock {status['phase_lock']}")
        if (np.any(rows[first - 1, rec.LENGTH] != coh_ms)
                or not 1 / AMP_FACTOR <= ratio.min() <= ratio.max() <= AMP_FACTOR):
            problems.append(f"ch {ch}: A {ratio.min():.3f} to {ratio.max():.3f} of the prompt "
                            f"magnitude after the dumps of epochs {first}")
        problems += phase_faults(ch, rows, f["seed"], status)
    for problem in problems:
        dut._log.error(problem)
    assert not problems


@cocotb.test()
async def test_seed_before_one_epoch(dut):
    """C/A channels that a STEER put at 20 ms on their bit edges seed from a 20 ms dump while their
    seed post sets 1 ms, without ctrl[4] at 1 ms or with ctrl[4] at 20 ms. The seeded amplitude is
    scaled to 1 ms, the 20 ms dump before the seed post lands is held out, and the 1 ms loop locks
    without a slip. With ctrl[4] the channels then reach bit sync and 20 ms on the bit edges."""
    coh_ms = 20
    loops_at = 16
    # First long dumps end at epochs 5 to 12 on the bit edges, so LOOPS at epoch 16 seeds from
    # the second, which spans 20 epochs.
    groups = [((ch,), dict(sec=(1 - sync_bit_phase(ch)) % 20)) for ch in range(SEED_CHANNELS)]
    # the 1 ms words keep the sum shift of 20 ms, at which the 20 ms seed dump does not saturate
    cases = (("1 ms", False, seed_words(1, sum_shift=6), 980, ONE_EPOCH_SEED_EPOCHS),
             ("20 ms with ctrl[4]", True, seed_words(coh_ms, sync=True), 985, SYNC_SEED_EPOCHS))
    problems = []
    for name, sync, words, seed, epochs in cases:
        ok, records = await seed_run(dut, seed, epochs, words, steer_ms=coh_ms, loops_at=loops_at,
                                     groups=groups, data_on=1, bit_base=SYNC_BIT_BASE)
        found = [] if ok else ["harness"]
        for ch in range(SEED_CHANNELS):
            rows = records[:, ch]
            status = status_fields(dut, ch)
            f = seed_figures(rows, loops_at, words[0], 1)
            seed_log(dut, ch, f)
            found += seed_faults(ch, f, coh_ms, 1)
            if f["used"] is None:
                continue

            # the 1 ms loop from the landing of the seed post on
            landing = f["landing"]
            slipped = rec.slips(rows[landing:, rec.PHASE])
            taken = processed(rows)
            short = taken[(taken > landing) & (taken < len(rows))
                          & (rows[taken - 1, rec.LENGTH] == 1)]
            prompt = 256.0 * float(np.mean(np.abs(scaled_prompts(rows[short - 1], words[0]))))
            ratio = rows[short, rec.AMP] / prompt
            dut._log.info(f"{name} ch {ch}: A {ratio.min():.3f} to {ratio.max():.3f} of the mean "
                          f"1 ms prompt magnitude {prompt / 256:.1f} over {len(short)} dumps, "
                          f"{slipped} slips from epoch {landing}, phase lock "
                          f"{status['phase_lock']}, bit sync {status['bit_sync']}")
            if not 1 / AMP_FACTOR <= ratio.min() <= ratio.max() <= AMP_FACTOR:
                found.append(f"ch {ch}: A {ratio.min():.3f} to {ratio.max():.3f} of the 1 ms "
                             f"prompt magnitude")
            if slipped or not status["phase_lock"]:
                found.append(f"ch {ch}: {slipped} slips from epoch {landing}, phase lock "
                             f"{status['phase_lock']}")
            if sync:
                # from a multiple of 20 epochs after the seed, so that the bit edges keep their
                # epochs modulo 20
                truth = check_bit_phase(ch, status, found)
                base = landing - landing % 20
                kept = bit_edges_kept(ch, rows[base:], coh_ms, lc.COH_CODES[coh_ms], truth, status,
                                      found, 10)
                if kept is not None:
                    dut._log.info(f"{name} ch {ch}: {coh_ms} ms from epoch {base + kept[0] + 1}, "
                                  f"{len(kept[1])} dumps at it")
        problems += [f"{name}, {problem}" for problem in found]
    for problem in problems:
        dut._log.error(problem)
    assert not problems


@cocotb.test()
async def test_one_epoch_after_long_seed(dut):
    """C/A channels without ctrl[4] tracking at 20 ms are handed over again by LOOPS off, a STEER
    that sets 1 ms and LOOPS on. The seed from the 20 ms dump at which the STEER lands keeps the
    prompt magnitude, the one (0 to 3) or two (4 to 7, posts held an epoch) 1 ms dumps before the
    seed post lands are held out, and the loop keeps its amplitude and lock."""
    coh_ms = 20
    handover = LONG_SEED_HANDOVER
    held = range(4, 8)
    words = seed_words(coh_ms)
    ok, records = await seed_run(dut, 990, LONG_SEED_EPOCHS, words, handover=handover,
                                 groups=((held, dict(hold=(1, 1))),),
                                 hook_steer_delta=LONG_SEED_STEER, hook_steer_coh=lc.COH_CODES[1])
    problems = [] if ok else ["harness"]
    for ch in range(SEED_CHANNELS):
        rows = records[:, ch]
        status = status_fields(dut, ch)
        hold = 1 if ch in held else 0
        f = seed_figures(rows, handover, words[0], coh_ms, hold)
        seed_log(dut, ch, f)
        problems += seed_faults(ch, f, coh_ms, 1 + hold)
        seed = f["seed"]
        carrier = int(rows[seed, rec.CARRIER_FCW] - rows[seed - 1, rec.CARRIER_FCW])
        if f["length"] != coh_ms or carrier != LONG_SEED_STEER or any(h[1] != 1 for h in f["held"]):
            problems.append(f"ch {ch}: seed dump of {f['length']} ms, carrier step {carrier} at it, "
                            f"held dumps {f['held']}")

        # A after the seed against A before the handover
        taken = processed(rows)
        taken = taken[taken < len(rows)]
        before = rows[taken[taken < handover][-1], rec.AMP]
        after = rows[taken[taken > seed], rec.AMP] / before
        dut._log.info(f"ch {ch}: A {before / 256:.1f} before the handover, {after.min():.3f} to "
                      f"{after.max():.3f} of it after the seed, phase lock {status['phase_lock']}")
        if not 1 / AMP_FACTOR <= after.min() <= after.max() <= AMP_FACTOR:
            problems.append(f"ch {ch}: A {after.min():.3f} to {after.max():.3f} of its value before "
                            f"the handover")
        problems += phase_faults(ch, rows, handover, status)
    for problem in problems:
        dut._log.error(problem)
    assert not problems


# Constrained-random runs. Each channel draws its post holds, lost posts, hidden dumps and one gap
# window from the run's seed, and the checks hold at every dump.
RANDOM_CN0 = 40
RANDOM_HOLDS = ((0, 0), (0, 2), (1, 3), (0, 4))
RANDOM_SKIPS = (0.0, 0.02, 0.05, 0.1)
RANDOM_LOSSES = (0.03, 0.1)
RANDOM_GAPS = (30, 120, 257, 300)
# The carrier stays on the last post through a gap, off by the proportional term of its PLL error,
# which is larger at the shorter lengths. Gaps at the long length are kept short enough that this
# drifts well within a quarter cycle.
RANDOM_LONG_GAPS = {2: 40, 5: 80, 10: 160, 20: 300}
RANDOM_BLOCK_SHIFT = 4
# cases counted over a run, of which the first three must occur
RANDOM_CASES = ("1 ms dump after a hidden one", "landing hidden", "first long dump hidden",
                "first long dump of one epoch", "C/N0 blocks")


def draw_channel(rng, ch, costas, coh_ms):
    """Settings of one channel. Every third channel hides 1 ms dumps around the landing of the
    long length, and the others a stretch at the long length, a stretch of 30 to 300 epochs from
    an epoch between 100 and 400 (C/A) or dumps around the landing of the NH20 phase (L5)."""
    kw = dict(hold=rng.choice(RANDOM_HOLDS), skip_rate=rng.choice(RANDOM_SKIPS))
    if rng.random() < 0.6:
        kw.update(lose=LOSE_RANDOM, lose_rate=rng.choice(RANDOM_LOSSES), replace=rng.random() < 0.5)
    if ch % 3 == 0:
        kw.update(gap=GAP_LONG_POST, start=rng.randint(-3, 1), length=rng.randint(1, 4))
    elif ch % 3 == 1 and costas:
        kw.update(gap=GAP_EPOCH, start=rng.randint(100, 400), length=rng.choice(RANDOM_GAPS))
    elif ch % 3 == 2 and not costas:
        kw.update(gap=GAP_SEC_POST, start=rng.randint(-2, 1), length=rng.randint(1, 3))
    else:
        kw.update(gap=GAP_LONG_POST, start=rng.randint(20, 200),
                  length=rng.randint(2 * coh_ms, RANDOM_LONG_GAPS[coh_ms]))
    return kw


def dump_spans(rows):
    """Epoch counts of the dumps and the epochs of the interval that each closes, hidden dumps
    included, as the alignment reports them."""
    dumps = np.flatnonzero(rows[:, rec.DUMP] == 1) + 1
    return dumps, np.diff(np.concatenate(([0], dumps)))


def status_after(rows, epoch, final):
    """Status after the dumps of an epoch, read at the next epoch or at the end of the run."""
    return decode_status(int(rows[epoch, rec.STATUS])) if epoch < len(rows) else final


def previous_of(taken, epoch):
    return taken[taken < epoch][-1]


def taken_prompts(rows, epochs, ctrl, costas):
    """Scaled and, for L5, turned prompt sums of the dumps of the given epochs."""
    shift = (ctrl >> 8) & 0xF
    i = rows[epochs - 1, rec.PROMPT_I].astype(np.int64)
    q = rows[epochs - 1, rec.PROMPT_Q].astype(np.int64)
    if not costas:
        i, q = q, -i
    return np.clip(i >> shift, -32767, 32767) + 1j * np.clip(q >> shift, -32767, 32767)


def random_channel(dut, ch, rows, coh_ms, ctrl, costas, cases, problems):
    """Alignment, length, rescale and C/N0 checks of one channel over every dump."""
    code = lc.COH_CODES[coh_ms]
    status = status_fields(dut, ch)
    epochs = len(rows)
    dumps, spans = dump_spans(rows)
    hidden = rows[dumps - 1, rec.SKIPPED] == 1
    taken, taken_spans = dumps[~hidden], spans[~hidden]

    # secondary index of the signal at each epoch
    if costas:
        truth = check_bit_phase(ch, status, problems)
        true_index = (np.arange(1, epochs + 1) - truth) % 20
    else:
        truth = None
        true_index = rows[:, rec.TRUE_INDEX].astype(int)
        if not status["sec_sync"]:
            problems.append(f"ch {ch}: no NH20 sync")

    # every landing of a phase gives the true index, which holds from the first landing on
    landed = np.flatnonzero(rows[:, rec.APPLIED_SEC] >= 0) + 1
    if not landed.size:
        problems.append(f"ch {ch}: no secondary phase landed, status {status['raw']:#x}")
        return
    wrong = [k for k in landed if rows[k - 1, rec.APPLIED_SEC] != true_index[k - 1]]
    if wrong:
        problems.append(f"ch {ch}: phase landings at epochs {wrong[:6]} off the signal")
    drift = np.flatnonzero(rows[landed[0]:, rec.INDEX] != true_index[landed[0]:]) + landed[0] + 1
    if drift.size:
        problems.append(f"ch {ch}: index off the signal from epoch {drift[0]} after the landing at "
                        f"epoch {landed[0]}")

    # sync status after every dump that follows the first landing
    for k in taken[taken > landed[0]]:
        after = status_after(rows, k, status)
        if costas and (not after["bit_sync"] or after["bit_phase"] != truth
                       or (k - rows[k - 1, rec.INDEX]) % 20 != after["bit_phase"]):
            problems.append(f"ch {ch}: dump of epoch {k} at index {int(rows[k - 1, rec.INDEX])}, "
                            f"bit sync {after['bit_sync']} phase {after['bit_phase']}, "
                            f"true {truth}")
            break
        if not costas and not after["sec_sync"]:
            problems.append(f"ch {ch}: sec_sync clear after the dump of epoch {k}")
            break

    # the long length lands once and every later dump is at that length
    found = long_length_change(ch, rows, code, status, problems)
    if found is None:
        return
    change, _, after_rows = found
    landing = change + 1
    epochs_after = after_rows + 1
    again = np.flatnonzero((rows[landing:, rec.APPLIED_COH] >= 0)
                           & (rows[landing:, rec.APPLIED_COH] != code))
    if again.size:
        problems.append(f"ch {ch}: length code {int(rows[landing + again[0], rec.APPLIED_COH])} "
                        f"landed at epoch {landing + again[0] + 1} after the long length")
    if (np.any(rows[after_rows, rec.LENGTH] != coh_ms) or np.any(true_index[after_rows] % coh_ms)
            or np.any(np.diff(epochs_after) != coh_ms)):
        lengths = sorted(set(rows[after_rows, rec.LENGTH]))
        problems.append(f"ch {ch}: dumps after the landing at epoch {landing} at "
                        f"{epochs_after[:6]}..., lengths {lengths}")
    if len(after_rows) < 10:
        problems.append(f"ch {ch}: only {len(after_rows)} dumps at {coh_ms} ms")
    in_effect, posted = int(dut.coh_now[ch].value), int(dut.coh_posted[ch].value)
    if in_effect != code or posted != code:
        problems.append(f"ch {ch}: length code {in_effect} in effect, {posted} posted")
    long_dump_errors(ch, rows, change, epochs_after, status, problems)

    # The amplitude is rescaled at the first dump taken at the long length that spans more than
    # one epoch, and at no other dump.
    firsts = taken[(rows[taken - 1, rec.LENGTH] == coh_ms) & (taken_spans > 1)]
    if not firsts.size:
        problems.append(f"ch {ch}: no dump of more than one epoch taken at {coh_ms} ms")
        return
    first = firsts[0]
    latest = max(high for _, high in RANDOM_HOLDS) + 1
    for k, previous in zip(taken[1:], taken[:-1]):
        if k >= epochs:
            break
        amp = state_around(rows, k, rec.AMP)
        ratio = amp[1] / max(amp[0], 1)
        if k == first and ratio < (1 + coh_ms) / 2:
            problems.append(f"ch {ch}: amplitude {amp[0]} to {amp[1]} at the first long dump, "
                            f"epoch {k}")
        if k != first and ratio > 1.5:
            problems.append(f"ch {ch}: amplitude {amp[0]} to {amp[1]} at the dump of epoch {k} "
                            f"(length {int(rows[k - 1, rec.LENGTH])}, {k - previous} epochs after "
                            f"the dump before, first long dump at epoch {first})")

        # 1 ms dumps taken after a hidden one while the post of the long length may be held
        if landing - latest <= k <= first and rows[k - 1, rec.LENGTH] == 1 and k - previous > 1:
            cases["1 ms dump after a hidden one"] += 1
    cases["landing hidden"] += int(rows[landing - 1, rec.SKIPPED] == 1)
    cases["first long dump hidden"] += int(first != epochs_after[0]
                                           and rows[epochs_after[0] - 1, rec.SKIPPED] == 1)
    cases["first long dump of one epoch"] += int(epochs_after[0] - landing == 1
                                                 and rows[epochs_after[0] - 1, rec.SKIPPED] == 0)

    # complete C/N0 blocks at the long length, from the first long dump on
    block = 1 << RANDOM_BLOCK_SHIFT
    members = taken[(taken >= first) & (taken_spans == coh_ms)]
    members = members[members < epochs]
    prompts = taken_prompts(rows, members, ctrl, costas)
    blocks = 0
    off_model = []
    for start in range(0, len(members) - block + 1, block):
        last = members[start + block - 1]
        model = lm.cn0_estimate(prompts[start:start + block], coh_ms * 1e-3)
        reported = status_after(rows, last, status)["cn0"]
        blocks += 1
        if abs(reported - model) > CN0_MODEL_LIMIT:
            off_model.append((last, reported, model))
    if not blocks:
        problems.append(f"ch {ch}: no complete C/N0 block at {coh_ms} ms")
    if off_model:
        last, reported, model = off_model[0]
        span = taken_spans[taken == first][0]
        problems.append(f"ch {ch}: {len(off_model)} of {blocks} C/N0 blocks off the model of the "
                        f"dumps that span {coh_ms} epochs from the first long dump at epoch "
                        f"{first} ({span} epochs, {first - previous_of(taken, first)} after the "
                        f"dump taken before), the first ending at epoch {last}: {reported:.2f} "
                        f"dB-Hz, model {model:.2f}")
    cases["C/N0 blocks"] += blocks


async def random_run(dut, seed, sig, groups, epochs):
    """One run of the channels of `groups`, pairs of a long length and its channels, each with its
    own settings drawn from the seed. Returns the problems and the counts of the cases met."""
    rng = random.Random(seed)
    costas = sig == lc.SIG_CA
    channels = sum(len(group) for _, group in groups)
    await reset(dut)
    write_noise(seed, epochs, channels=channels, groups=1 if costas else 2)
    settings(dut, seed, epochs=epochs, channels=channels, sig_mode=sig,
             amplitude_milli=int(amplitude(RANDOM_CN0) * 1000), data_on=int(costas),
             l5_data_on=int(not costas), nh_on=int(not costas), bit_base=SYNC_BIT_BASE, nh_base=7,
             record_on=1)
    for coh_ms, group in groups:
        for ch in group:
            per_channel(dut, [ch], **draw_channel(rng, ch, costas, coh_ms))
    await load_noise(dut)

    # PLL at Bn T 0.1 up to 10 Hz
    ctrls = {}
    for coh_ms, group in groups:
        pll_bn = min(10.0, 0.1 / (coh_ms * 1e-3))
        ctrl, _ = await loops_on(dut, sig, channels=group, pll_bn=pll_bn, fll_bn=pll_bn / 2,
                                 dll_bn=pll_bn / 4, coh_ms=coh_ms, sync=True,
                                 block_shift=RANDOM_BLOCK_SHIFT)
        ctrls.update({ch: (coh_ms, ctrl) for ch in group})
    ok, records = await finish_run(dut, epochs, channels)

    problems = [] if ok else ["harness"]
    cases = dict.fromkeys(RANDOM_CASES, 0)
    for ch in range(channels):
        coh_ms, ctrl = ctrls[ch]
        random_channel(dut, ch, records[:, ch], coh_ms, ctrl, costas, cases, problems)
    hidden = int(dut.skipped.value)
    lost = sum(int(dut.lost_count[ch].value) for ch in range(channels))
    replaced = sum(int(dut.replaced_of[ch].value) for ch in range(channels))
    name = "C/A" if costas else "L5"
    dut._log.info(f"{name}, seed {seed}: {hidden} dumps hidden, {lost} posts lost, {replaced} "
                  f"replaced before they landed, cases {cases}")
    for case in RANDOM_CASES[:3]:
        if not cases[case]:
            problems.append(f"no case of {case}")
    return [f"{name} seed {seed}, {problem}" for problem in problems]


@cocotb.test()
async def test_random_skips_keep_alignment(dut):
    """Random hidden dumps, late and lost posts and gaps on C/A channels at 2 to 20 ms and L5
    channels at 10 and 20 ms: the dumps stay on the bit edges and the NH20 code, and the long
    length lands once, with the rescale at the first dump taken at that length and C/N0 blocks of
    the dumps that span it."""
    ca_groups = ((20, range(0, 6)), (10, range(6, 12)), (5, range(12, 18)), (2, range(18, 24)))
    l5_groups = ((10, range(0, 6)), (20, range(6, 12)))
    problems = []
    for seed in (940, 941):
        problems += await random_run(dut, seed, lc.SIG_CA, ca_groups, 2000)
    for seed in (950, 951):
        problems += await random_run(dut, seed, lc.SIG_L5, l5_groups, 2600)
    for problem in problems:
        dut._log.error(problem)
    assert not problems


@cocotb.test()
async def test_pilot_polarity(dut):
    """L5 NH20 sync from both carrier polarities; pilot_inv follows the held phase."""
    channels = 8
    epochs = 300
    rows = []
    wrong = []
    ok = True
    await reset(dut)
    for index, offset in enumerate((0, 500)):
        write_noise(900 + index, epochs, channels=channels, groups=2)
        settings(dut, 900 + index, epochs=epochs, channels=channels, sig_mode=lc.SIG_L5,
                 amplitude_milli=int(amplitude(40) * 1000), phase_offset_milli=offset,
                 l5_data_on=1, nh_on=1, nh_base=3 + 5 * index, record_on=1)
        await load_noise(dut)
        await loops_on(dut, lc.SIG_L5, channels=range(channels), sync=True)
        await run(dut)
        ok &= check_harness(dut, dut._log)
        records = rec.read_records(RESULT_FILE, epochs, channels)
        aligned = int(dut.sec_aligned.value)
        for ch in range(channels):
            s = status_fields(dut, ch)
            phase = records[-100:, ch, rec.PHASE]
            held = float(phase.mean() % 1.0)
            expected = int(abs(held - 0.5) < 0.25)
            slipped = rec.slips(records[100:, ch, rec.PHASE])
            rows.append((offset, ch, held, expected, s["sec_sync"], s["pilot_inv"], slipped))
            if not s["sec_sync"] or s["pilot_inv"] != expected or slipped:
                wrong.append(rows[-1])
        if aligned != channels:
            wrong.append((offset, "aligned", aligned))
    dut._log.info("offset | ch | held phase | expected inv | sec_sync | pilot_inv | slips")
    for r in rows:
        dut._log.info(f" {r[0] / 1000:5.3f} | {r[1]:2d} | {r[2]:10.4f} | {r[3]:12d} | {r[4]:8d} | "
                      f"{r[5]:9d} | {r[6]:5d}")
    dut._log.info(f"pilot polarity: {len(rows) - len(wrong)}/{len(rows)} correct, wrong: {wrong}")
    assert ok and not wrong


# C/N0 points of the four channel groups, and the limits against the estimator's model on the
# same sums and against the truth
CN0_POINTS = (50, 45, 40, 35)
CN0_MODEL_LIMIT = 0.1
CN0_TRUTH_LIMIT = 1.0


def scaled_prompts(rows, ctrl):
    """Prompt sums of one channel's records, shifted by the sum shift and saturated as the loops
    use them."""
    shift = (ctrl >> 8) & 0xF
    return (np.clip(rows[:, rec.PROMPT_I].astype(np.int64) >> shift, -32767, 32767)
            + 1j * np.clip(rows[:, rec.PROMPT_Q].astype(np.int64) >> shift, -32767, 32767))


def cn0_blocks(rows, ctrl):
    """Per complete C/N0 block of one channel: the dumps' length in epochs, the estimate of the
    model on the scaled prompt sums and the one the loops report after the block's last dump."""
    block = 1 << min(7, (ctrl >> 12) & 0xF)
    dumps = np.flatnonzero(rows[:, rec.DUMP] == 1)
    prompt = scaled_prompts(rows, ctrl)
    intervals = np.diff(dumps)
    # The seed dump starts no block, the first dump longer than an epoch restarts the count, and
    # a block takes only dumps of the length in effect.
    runs = [dumps[1:][intervals == 1]]
    longer = np.flatnonzero(intervals > 1)
    if longer.size:
        first = longer[0]
        length = intervals[-1]
        runs = [dumps[1:first + 1][intervals[:first] == 1],
                dumps[first + 1:][intervals[first:] == length]]
    results = []
    for run in runs:
        for start in range(0, len(run) - block + 1, block):
            members = run[start:start + block]
            last = members[-1]
            if last + 1 >= len(rows):
                continue
            length = int(intervals[np.searchsorted(dumps, last) - 1])
            model = lm.cn0_estimate(prompt[members], length * 1e-3)
            reported = (int(rows[last + 1, rec.STATUS]) & 0xFFFF) / 256.0
            results.append((length, last, model, reported))
    return results


async def cn0_case(dut, coh_ms, epochs, seed):
    """Channel groups at 50, 45, 40 and 35 dB-Hz, C/A at one coherent length."""
    period = coh_ms * 1e-3
    sync = coh_ms > 1
    block_shift = 5 if sync else 7
    await reset(dut)
    write_noise(seed, epochs)
    settings(dut, seed, epochs=epochs, sig_mode=lc.SIG_CA,
             amplitude_milli=int(amplitude(CN0_POINTS[0]) * 1000), cn0_groups=len(CN0_POINTS),
             cn0_step_centi=round(100 * (CN0_POINTS[0] - CN0_POINTS[1])), data_on=1, bit_base=2,
             record_on=1)
    await load_noise(dut)
    if sync:
        ctrl, _ = await loops_on(dut, lc.SIG_CA, pll_bn=0.1 / period, fll_bn=0.05 / period,
                                 dll_bn=0.025 / period, coh_ms=coh_ms, sync=True,
                                 block_shift=block_shift)
    else:
        ctrl, _ = await loops_on(dut, lc.SIG_CA, block_shift=block_shift)
    await run(dut)
    problems = [] if check_harness(dut, dut._log) else ["harness"]
    records = rec.read_records(RESULT_FILE, epochs, NUM_CH)

    worst = 0.0
    estimates = {cn0: [] for cn0 in CN0_POINTS}
    for ch in range(NUM_CH):
        blocks = cn0_blocks(records[:, ch], ctrl)
        at_length = [b for b in blocks if b[0] == coh_ms and b[1] >= (SETTLE if not sync else 0)]
        if len(at_length) < 3:
            problems.append(f"ch {ch}: {len(at_length)} complete blocks at {coh_ms} ms")
        for length, last, model, reported in blocks:
            worst = max(worst, abs(reported - model))
            if abs(reported - model) > CN0_MODEL_LIMIT:
                problems.append(f"ch {ch}: block ending at epoch {last + 1} ({length} ms) reads "
                                f"{reported:.2f} dB-Hz, model {model:.2f}")
        estimates[CN0_POINTS[ch % len(CN0_POINTS)]] += [b[3] for b in at_length]
    dut._log.info(f"C/N0 at {coh_ms} ms: largest difference from the model on the same sums "
                  f"{worst:.3f} dB (limit {CN0_MODEL_LIMIT})")
    for cn0, values in estimates.items():
        mean = float(np.mean(values)) if values else math.nan
        dut._log.info(f"  {cn0} dB-Hz: mean of {len(values)} block estimates {mean:.2f} dB-Hz, "
                      f"spread {np.std(values):.2f} dB")
        if not abs(mean - cn0) <= CN0_TRUTH_LIMIT:
            problems.append(f"{coh_ms} ms, {cn0} dB-Hz: mean estimate {mean:.2f} dB-Hz")
    return problems


@cocotb.test()
async def test_cn0_estimator(dut):
    """C/N0 at 1, 10 and 20 ms against the estimator's model on the same sums and the truth."""
    problems = []
    for coh_ms, epochs, seed in ((1, 2000, 1000), (10, 3400, 1010), (20, 5000, 1020)):
        problems += await cn0_case(dut, coh_ms, epochs, seed)
    for problem in problems[:40]:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} problems"


# PLL gain range that the z-domain design must tolerate at Bn T 0.2, and its upper margin at 0.3
PLL_MARGINS = (0.38, 2.4)
# realized bandwidth of the 1 ms loop before the long length, against the programmed one
PRESYNC_BANDWIDTH = 0.10
PLL_UPPER_AT_03 = 1.97


@cocotb.test()
async def test_stability_limits(dut):
    """Gain margins of the z-domain loops at the bandwidth limits, every coherent length."""
    problems = []
    dut._log.info("length | loop     | PLL down  up     | FLL down  up     | DLL down  up     | DLL s")
    for coh_ms in lc.COH_CODES:
        period = coh_ms * 1e-3
        ctrl, coefs = lc.loops(0.2 / period, 0.1 / period, 0.05 / period, coh_ms, sync=True)
        gains = lc.word_gains(ctrl, coefs, coh_ms)
        presync = lc.presync_gains(ctrl, coefs)

        # the margins are only meaningful on the loop that the mapping solved
        for loop, limit in (("pll", 0.2), ("fll", 0.1), ("dll", 0.05)):
            bandwidth = lc.closed_loop_bandwidth(loop, gains) * period
            if abs(bandwidth / limit - 1) > 0.005:
                problems.append(f"{coh_ms} ms: {loop.upper()} G(z) gives Bn T {bandwidth:.4f}, "
                                f"programmed {limit}")

        # the 1 ms loop before the long length realizes the programmed bandwidths too
        if coh_ms > 1:
            for loop, limit in (("pll", 0.2), ("fll", 0.1), ("dll", 0.05)):
                bandwidth = lc.closed_loop_bandwidth(loop, presync) * period
                if abs(bandwidth / limit - 1) > PRESYNC_BANDWIDTH:
                    problems.append(f"{coh_ms} ms: {loop.upper()} at 1 ms before the long length "
                                    f"realizes {bandwidth / period:.2f} Hz, programmed "
                                    f"{limit / period:g} Hz")

        # as programmed, and the scaled 1 ms loop that runs until the long length is posted
        for kind, values in (("long", gains), ("1 ms", presync)):
            if kind == "1 ms" and coh_ms == 1:
                continue
            margins = {loop: lc.gain_margins(loop, values) for loop in ("pll", "fll", "dll")}
            if None in margins.values():
                problems.append(f"{coh_ms} ms, {kind} loop: unstable at nominal gain {margins}")
                continue
            dut._log.info(f" {coh_ms:3d} ms | {kind:8s} | " + " | ".join(
                f"{margins[loop][0]:.4f} {margins[loop][1]:7.4f}" for loop in ("pll", "fll", "dll"))
                + f" | {gains['dll_shift']}")
            # the FLL and DLL have no stated margin, so only their stability is checked
            down, up = margins["pll"]
            if kind == "long" and (down > PLL_MARGINS[0] or up < PLL_MARGINS[1]):
                problems.append(f"{coh_ms} ms: PLL at Bn T 0.2 is stable for gains {down:.4f} to "
                                f"{up:.4f} of nominal, not {PLL_MARGINS[0]} to {PLL_MARGINS[1]}")
    ctrl, coefs = lc.loops(15.0, 5.0, 2.5, 20)
    down, up = lc.gain_margins("pll", lc.word_gains(ctrl, coefs, 20))
    dut._log.info(f"PLL at Bn T 0.3 (15 Hz, 20 ms): stable for gains {down:.4f} to {up:.4f}")
    if round(up, 2) != PLL_UPPER_AT_03:
        problems.append(f"PLL at Bn T 0.3 is stable up to {up:.4f} of nominal, not {PLL_UPPER_AT_03}")
    for problem in problems:
        dut._log.error(problem)
    assert not problems


# cycles from a take to its post, by the kind of dump, and from a dump event to the last post of a
# burst of 36 block ends with the mailbox port free
SEED_CYCLES = 33
DUMP_CYCLES = 89
BLOCK_CYCLES = 101
BLOCK_ZERO_CYCLES = 96
BURST_CYCLES = 3672
# While the FIFO holds a channel, the loops take it one cycle after a post, one cycle after a
# discarded commit, or two cycles after taking a channel no longer in loop mode.
TAKE_AFTER_POST = 1
DROP_TAKE_CYCLES = 2
TIMING_CHANNELS = 8


def take_log(dut):
    """(take cycle, channel, epoch, cycles to its post or None, cycles to the next take of the same
    epoch or None) for every take of the last run."""
    takes = [(int(dut.take_cycle[n].value), int(dut.take_chan[n].value), int(dut.take_epoch[n].value))
             for n in range(int(dut.takes_logged.value))]
    posts = [(int(dut.post_cycle[n].value), int(dut.post_chan[n].value))
             for n in range(int(dut.posts_logged.value))]
    rows = []
    for n, (cycle, chan, epoch) in enumerate(takes):
        following = takes[n + 1] if n + 1 < len(takes) else None
        until = following[0] if following else math.inf
        post = next((at - cycle for at, ch in posts if ch == chan and cycle < at < until), None)
        gap = following[0] - cycle if following and following[2] == epoch else None
        rows.append((cycle, chan, epoch, post, gap))
    return rows


def check_takes(rows, expected, name):
    """expected(epoch, chan) gives (take to post or None, take to next take) of a dump."""
    problems = []
    for _, chan, epoch, post, gap in rows:
        want_post, want_gap = expected(epoch, chan)
        if post != want_post or (gap is not None and gap != want_gap):
            problems.append(f"{name}: ch{chan} at epoch {epoch} posted after {post} and taken the next "
                            f"after {gap} cycles, expected {want_post} and {want_gap}")
    return problems


async def timing_run(dut, epochs, channels=TIMING_CHANNELS, cn0=45, groups=(), **kw):
    """Loop channels that all dump every epoch, with the mailbox port always free. groups holds
    (channels, ctrl fields) of the LOOPS commands."""
    write_noise(900, epochs, channels=channels, sigma=SIGMA if cn0 else 0.0)
    settings(dut, 900, epochs=epochs, channels=channels, sig_mode=lc.SIG_CA,
             amplitude_milli=int(amplitude(cn0) * 1000) if cn0 else 0, data_on=1, port_free=1, **kw)
    await load_noise(dut)
    for chans, ctrl in groups:
        await loops_on(dut, lc.SIG_CA, channels=chans, **ctrl)
    await run(dut)
    assert check_harness(dut, dut._log)
    return take_log(dut)


async def loops_off_queued(dut, epoch, chan, ctrl_word, coefs):
    """LOOPS off for a channel a few cycles after the dump events of the epoch, while it is queued."""
    while int(dut.epoch_now.value) != epoch or int(dut.dump_valid.value) == 0:
        await FallingEdge(dut.clk)
    for _ in range(20):
        await FallingEdge(dut.clk)
    await configure(dut, [chan], ctrl_word & ~1, coefs)


@cocotb.test()
async def test_dump_cycles(dut):
    """Cycles from a take to its post and to the next take for the seed, an ordinary dump, a dump
    that ends a C/N0 block with and without the dB step, and a dump that gives no post."""
    await reset(dut)
    problems = []
    log = dut._log
    half = TIMING_CHANNELS // 2

    # seed and ordinary dumps with the FLL kept or released, a channel that leaves loop mode while
    # queued and one that leaves it while in process
    off_epoch, off_chan, mid_epoch, mid_chan = 6, 5, 9, 2
    ctrl_word, coefs = lc.loops(PLL_BN, FLL_BN, DLL_BN, sig=lc.SIG_CA)
    cocotb.start_soon(loops_off_queued(dut, off_epoch, off_chan, ctrl_word, coefs))
    rows = await timing_run(dut, 12, groups=((range(half), dict(keep_fll=True)),
                                             (range(half, TIMING_CHANNELS), {})),
                            hook_kind=2, hook_ch=mid_chan, hook_epoch=mid_epoch, hook_delay=25)

    def ordinary(epoch, chan):
        if epoch == 1:
            return SEED_CYCLES, SEED_CYCLES + TAKE_AFTER_POST
        if (epoch, chan) == (off_epoch, off_chan):
            return None, DROP_TAKE_CYCLES
        if (epoch, chan) == (mid_epoch, mid_chan):
            return None, DUMP_CYCLES + TAKE_AFTER_POST
        return DUMP_CYCLES, DUMP_CYCLES + TAKE_AFTER_POST

    problems += check_takes(rows, ordinary, "ordinary")
    stray = [(chan, epoch) for _, chan, epoch, _, _ in rows
             if (chan == off_chan and epoch > off_epoch) or (chan == mid_chan and epoch > mid_epoch)]
    if stray:
        problems.append(f"takes of channels out of loop mode (channel, epoch): {stray}")
    status = [status_fields(dut, ch) for ch in range(TIMING_CHANNELS)]
    fll = {ch: (s["phase_lock"], s["fll_on"]) for ch, s in enumerate(status) if ch not in (off_chan, mid_chan)}
    if any(value != (1, int(ch < half)) for ch, value in fll.items()):
        problems.append(f"phase lock and FLL on at the end: {fll}, expected the FLL kept on channels "
                        f"0 to {half - 1} only")
    log.info(f"seed {SEED_CYCLES}, ordinary {DUMP_CYCLES} cycles to the post; "
             f"{len(rows)} takes, FLL (lock, on) {fll}")

    # Blocks of two dumps, so every second dump after the seed ends a block. A generation change
    # discards one block end, whose dump then leaves the block open for the next one.
    stale_epoch, stale_chan = 5, 4
    rows = await timing_run(dut, 10, groups=((range(TIMING_CHANNELS), dict(block_shift=1)),),
                            hook_kind=1, hook_ch=stale_chan, hook_epoch=stale_epoch, hook_delay=15)

    def blocks(epoch, chan):
        if epoch == 1:
            return SEED_CYCLES, SEED_CYCLES + TAKE_AFTER_POST
        shifted = chan == stale_chan and epoch > stale_epoch
        cycles = BLOCK_CYCLES if (epoch - 1 + shifted) % 2 == 0 else DUMP_CYCLES
        if (epoch, chan) == (stale_epoch, stale_chan):
            return None, cycles + TAKE_AFTER_POST
        return cycles, cycles + TAKE_AFTER_POST

    problems += check_takes(rows, blocks, "blocks of two")
    cn0 = [status_fields(dut, ch)["cn0"] for ch in range(TIMING_CHANNELS)]
    if not all(cn0):
        problems.append(f"C/N0 of the blocks of two {cn0}")
    log.info(f"block end {BLOCK_CYCLES} cycles to the post, C/N0 {min(cn0):.2f} to {max(cn0):.2f}")

    # all sums zero, every dump ends a block whose C/N0 reads 0 without the dB step
    rows = await timing_run(dut, 6, cn0=0, groups=((range(TIMING_CHANNELS), dict(block_shift=0)),))

    def zero(epoch, chan):
        cycles = SEED_CYCLES if epoch == 1 else BLOCK_ZERO_CYCLES
        return cycles, cycles + TAKE_AFTER_POST

    problems += check_takes(rows, zero, "zero sums")
    zero_cn0 = [status_fields(dut, ch)["cn0"] for ch in range(TIMING_CHANNELS)]
    if any(zero_cn0):
        problems.append(f"C/N0 of blocks of zero sums {zero_cn0}")
    log.info(f"block end with zero sums {BLOCK_ZERO_CYCLES} cycles to the post")

    # 36 dumps that all end a block, in one sample
    rows = await timing_run(dut, 3, channels=NUM_CH, groups=((range(NUM_CH), dict(block_shift=0)),))

    def every_block(epoch, chan):
        cycles = SEED_CYCLES if epoch == 1 else BLOCK_CYCLES
        return cycles, cycles + TAKE_AFTER_POST

    problems += check_takes(rows, every_block, "burst")
    burst = int(dut.burst_max.value)
    if burst != BURST_CYCLES:
        problems.append(f"36 block ends posted {burst} cycles after the first dump event, expected {BURST_CYCLES}")
    log.info(f"36 block ends: last post {burst} cycles after the first dump event")

    for problem in problems[:20]:
        log.error(problem)
    assert not problems, f"{len(problems)} timing problems"
