import math
import os

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

import cph_loopcoef as lc

NUM_CH = 36
BUILD = os.environ["LOOP_BUILD_DIR"]
NOISE_FILE = os.path.join(BUILD, "noise.mem")
RESULT_FILE = os.path.join(BUILD, "result.txt")

# Noise of one complex sum over 1 ms at the correlator, per component, for
# 4-bit samples with sigma 2 LSB at the quantizer input: the 3-bit sin/cos
# has |(2,1)|^2 = 5, so sigma = sqrt(5 * 40000 * 4.05) = 900 LSB.
SIGMA = 900.0
SETTLE = 500
BURST_LIMIT = 20000
JITTER_POINTS = (35, 38, 41, 44, 47, 50)
PLL_BN = 15.0
FLL_BN = 5.0
DLL_BN = 1.0
TOLERANCE = 0.15


def amplitude(cn0):
    """Prompt amplitude at the sums for C/N0 in dB-Hz over 1 ms."""
    return SIGMA * math.sqrt(2.0 * 10 ** (cn0 / 10.0) * 1e-3)


def write_noise(seed, epochs, spacing=1.0):
    rng = np.random.default_rng(seed)
    half = spacing / 2.0
    near = max(0.0, 1.0 - half)
    far = max(0.0, 1.0 - 2.0 * half)
    cov = np.array([[1.0, near, far], [near, 1.0, near], [far, near, 1.0]])
    chol = np.linalg.cholesky(cov)
    white = rng.standard_normal((epochs, NUM_CH, 2, 3))
    epl = white @ chol.T * SIGMA
    # order per dump: early I, early Q, prompt I, prompt Q, late I, late Q
    words = np.rint(epl.transpose(0, 1, 3, 2)).astype(np.int64).reshape(-1)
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
    word = (int(dut.status.value) >> (32 * ch)) & 0xFFFFFFFF
    return {
        "cn0": (word & 0xFFFF) / 256.0,
        "phase_lock": (word >> 16) & 1,
        "code_lock": (word >> 17) & 1,
        "bit_sync": (word >> 18) & 1,
        "sec_sync": (word >> 19) & 1,
        "fll_on": (word >> 20) & 1,
        "bit_phase": (word >> 21) & 0x1F,
        "raw": word,
    }


async def reset(dut):
    dut.rst_n.value = 0
    dut.start.value = 0
    dut.load_noise.value = 0
    dut.py_cfg_valid.value = 0
    dut.py_cfg_chan.value = 0
    dut.py_cfg.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


def settings(dut, **kw):
    defaults = dict(epochs=2000, sig_mode=0, amplitude_milli=0, dopp_offset_mhz=0,
                    dopp_rate_mhz=0, code_offset_milli=0, phase_offset_milli=0, data_on=0,
                    nh_on=0, nh_base=0, bit_base=0, steer_on=0, steer_carr_delta=0,
                    steer_code_delta=0, hook_kind=0, hook_ch=0, hook_epoch=0, hook_delay=0,
                    hook_steer_delta=0, record_on=0)
    defaults.update(kw)
    for name, value in defaults.items():
        getattr(dut, name).value = value


async def load_noise(dut):
    await FallingEdge(dut.clk)
    dut.load_noise.value = 1
    await FallingEdge(dut.clk)
    dut.load_noise.value = 0


async def loops_on(dut, sig, channels=range(NUM_CH), pll_bn=PLL_BN, fll_bn=FLL_BN,
                   dll_bn=DLL_BN, coh_ms=1, **ctrl):
    ctrl_word, coefs = lc.loops(pll_bn, fll_bn, dll_bn, coh_ms, sig=sig, **ctrl)
    value = lc.pack_cfg(ctrl_word, coefs)
    await FallingEdge(dut.clk)
    for ch in channels:
        dut.py_cfg_valid.value = 1
        dut.py_cfg_chan.value = ch
        dut.py_cfg.value = value
        await FallingEdge(dut.clk)
    dut.py_cfg_valid.value = 0


async def run(dut):
    await FallingEdge(dut.clk)
    dut.start.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.start.value = 0
    await RisingEdge(dut.done)
    await RisingEdge(dut.clk)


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
    for name in ("missing_posts", "extra_posts", "bad_takes", "bad_coh"):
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
        settings(dut, epochs=epochs, sig_mode=sig, amplitude_milli=int(amplitude(cn0) * 1000),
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
    settings(dut, epochs=epochs, sig_mode=lc.SIG_CA, amplitude_milli=int(amplitude(45) * 1000),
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
    settings(dut, epochs=epochs, sig_mode=lc.SIG_CA, amplitude_milli=int(amplitude(38) * 1000),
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
    settings(dut, epochs=epochs, sig_mode=lc.SIG_L5, amplitude_milli=int(amplitude(38) * 1000),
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
    settings(dut, epochs=epochs, sig_mode=lc.SIG_CA, amplitude_milli=int(amplitude(45) * 1000),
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
    settings(dut, epochs=epochs, sig_mode=lc.SIG_CA, amplitude_milli=int(amplitude(45) * 1000),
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
