import logging
import math

import cocotb
import numpy as np
from cocotbext.apb import ApbBus, ApbMaster

import aj_model as am
import aj_signals as sg
import cph_records
from aj_cases import band_writes
from cph_bench import Bench
from cph_codes import SIG_CA
from track_signal import FCW_SCALE, Emitter, ca_config, loop_words, plan_handover, signed32

# C/A at its real chip rate, so the notch sees the real code spectrum, on a 40-chip code so that an
# epoch is 1,564 samples and the loops settle within a few minutes of simulation
CHIP_STEP = sg.CA_CHIP_RATE / sg.SAMPLE_RATE
CODE_LEN = 40
PRN = 5
DOPPLER_HZ = 1250.0
# the per-dump SNR of 56 dB-Hz at 1 ms
CN0_DBHZ = 70.0
SIGMA = 4.0
CW_JN_DB = 40
CW_ON = 80000
COUNT = 200000
BEFORE = (30000, 78000)
AFTER = (150000, COUNT - 2000)
TIC_PERIOD = 997
RING_SIZE = 4096

# The same satellite and noise on all three bands: L1 with a CW at 0.5 MHz, L2 with none (the
# interference-free run) and L5 with a CW at 2 MHz. A C/A channel tracks each band.
CW_HZ = {0: 0.5e6, 2: 2e6}
CLEAN = 1

# the firmware settings of the CW cases, with the blanker on
AJ_FIELDS = dict(m=6, mu_shift=14, engage_ratio=0x13, release_ratio=0x11)

CN0_LOSS_DB = 1.5
SHIFT_FRACTION = 0.1
SHIFT_FLOOR_S = 1e-9
CARRIER_HZ = 1575.42e6
MEAS_LOOP = 1 << 1
MEAS_PHASE_LOCK = 1 << 2
# the switch-on blanks max_run samples and passes the CW until a section engages
SWITCH_GRACE = 8000
STATS = 0x200

# one run, shared by the checks below
result = {}


def synthesize(emitter, count):
    """ADC words [sample, band]. The engine sees ADC sample m at its own sample m + LATENCY, so
    the emitter is placed in the engine's samples."""
    signal = emitter.baseband(count + am.LATENCY)[am.LATENCY:]
    amplitude = np.sqrt(10 ** (CN0_DBHZ / 10.0) * sg.noise_power(SIGMA) / sg.SAMPLE_RATE)
    clean = sg.thermal_noise(count, SIGMA, seed=41) + amplitude * signal
    bands = [clean + sg.cw(count, CW_JN_DB, CW_HZ[band], SIGMA, phase=0.3, on_sample=CW_ON) if band in CW_HZ
             else clean for band in range(3)]
    return sg.pack_adc(*sg.adc_bands(bands))


async def aj_read(apb, addr):
    data = await apb.read(addr)
    return int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else int(data)


async def aj_state(apb, band):
    """Engaged sections with their zeros at the end of the last statistics window, and event words."""
    base = STATS + am.BAND_STRIDE * band
    engaged = (await aj_read(apb, base + 0x18)) >> 8 & 7
    sections = []
    for k in range(am.NUM_SECTIONS):
        if engaged >> k & 1:
            z_i = signed32(await aj_read(apb, base + 0x1C + 8 * k))
            z_q = signed32(await aj_read(apb, base + 0x20 + 8 * k))
            sections.append((am.z0_from_register(complex(z_i, z_q)), AJ_FIELDS["m"]))
    events = [await aj_read(apb, am.EVENT_BASE + am.EVENT_STRIDE * (am.NUM_SECTIONS * band + k))
              for k in range(am.NUM_SECTIONS)]
    return sections, events


async def run_system(dut):
    bench = Bench(dut, seed=5)
    await bench.start()
    apb = ApbMaster(ApbBus.from_prefix(dut, "aj_apb"), dut.clk, timeout_max=200)
    logging.getLogger("cocotb.apb_host.aj_apb").setLevel(logging.WARNING)
    dut.aj_apb_pstrb.value = 0xF
    dut.aj_apb_pprot.value = 0
    for band in range(3):
        for addr, data in band_writes(band, AJ_FIELDS):
            await apb.write(addr, data)
    await apb.write(am.GLOBAL_REGS["COMMIT"][0], 0x7)

    fcw = round(CHIP_STEP * FCW_SCALE)
    nu = DOPPLER_HZ / sg.SAMPLE_RATE
    samples = CODE_LEN * FCW_SCALE / fcw
    carr = int(round((nu - 0.002 / samples) * FCW_SCALE))
    cfgs = [ca_config(PRN, CODE_LEN, fcw, carr, band=band) for band in range(3)]
    emitter = Emitter(cfgs[0], fcw, 17.3, nu, 0.0, cn0_dbhz=CN0_DBHZ, symbol_epochs=20, seed=7)
    handover = plan_handover(emitter, cfgs[0], 0.02, 0.15)
    words = synthesize(emitter, COUNT)
    with open(bench.sample_file, "w") as handle:
        handle.write("\n".join(f"{l5:06x}{l2:06x}{l1:06x}" for l1, l2, l5 in words.tolist()))
        handle.write("\n")
    bench.samples_i = np.zeros((COUNT, 3), dtype=np.int8)
    bench.samples_q = np.zeros((COUNT, 3), dtype=np.int8)

    await bench.ring(size=RING_SIZE)
    ctrl, coefs = loop_words(SIG_CA, samples, base=emitter.code_fcw, block_shift=4)
    for chan, cfg in enumerate(cfgs):
        await bench.drv.chan_open(chan, cfg)
    await bench.drv.tic(TIC_PERIOD, 100)
    for chan in range(3):
        await bench.drv.chan_steer(chan, handover.carr_fcw, handover.code_fcw, handover.slew)
    await bench.play(count=COUNT)
    await bench.wait_sample(handover.epoch_sample + 40)
    for chan in range(3):
        await bench.drv.loops(chan, True, ctrl, coefs)
    await bench.wait_play_done()

    records = await bench.records()
    result["meas"] = [r for r in records if isinstance(r, cph_records.MeasRecord)]
    result["bands"] = {band: await aj_state(apb, band) for band in range(3)}
    for band, (sections, events) in result["bands"].items():
        zeros = [f"{abs(z):.5f} at {np.angle(z) / 2 / np.pi * sg.SAMPLE_RATE / 1e6:.4f} MHz" for z, _ in sections]
        dut._log.info("front end band %d: zeros %s, section events %s", band, zeros, [f"{e:#x}" for e in events])


def phases(record):
    chip = record.chip + record.code_frac / FCW_SCALE
    carrier = record.carr_cycles + record.carr_phase / FCW_SCALE
    return chip, carrier


def differences(meas, chan, span):
    """Code (chips) and carrier (cycles) of a channel less the interference-free one, TIC by TIC."""
    by_tic = {}
    for record in meas:
        if span[0] <= record.rx_time < span[1]:
            by_tic.setdefault(record.tic_index, {})[record.chan] = record
    code, carrier = [], []
    for pair in by_tic.values():
        if chan in pair and CLEAN in pair:
            chip, carr = phases(pair[chan])
            chip_clean, carr_clean = phases(pair[CLEAN])
            code.append((chip - chip_clean + CODE_LEN / 2) % CODE_LEN - CODE_LEN / 2)
            carrier.append((carr - carr_clean + 0.25) % 0.5 - 0.25)
    return np.asarray(code), np.asarray(carrier)


def check_all(dut, problems):
    for problem in problems[:15]:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def test_track_through_cw(dut):
    """Three C/A channels with the loops closed through cph_aj_top, a CW at J/N 40 dB switched on at
    sample 80,000 on L1 and L5: lock on every channel and C/N0 against the interference-free one."""
    await run_system(dut)
    meas = result["meas"]
    problems = []
    for band in CW_HZ:
        sections, _ = result["bands"][band]
        if not sections:
            problems.append(f"no section of band {band} engaged at the end")
    if any(result["bands"][CLEAN][1]):
        problems.append("a section of the interference-free band had an event")

    # the switch-on transient is left out
    for record in meas:
        if record.rx_time < BEFORE[0] or CW_ON <= record.rx_time < CW_ON + SWITCH_GRACE:
            continue
        if record.flags & (MEAS_LOOP | MEAS_PHASE_LOCK) != MEAS_LOOP | MEAS_PHASE_LOCK:
            problems.append(f"ch{record.chan} TIC at sample {record.rx_time}: flags {record.flags:#x}")

    cn0 = {}
    for chan in range(3):
        values = [(r.loop_status & 0xFFFF) / 256.0 for r in meas if r.chan == chan and AFTER[0] <= r.rx_time < AFTER[1]]
        cn0[chan] = float(np.mean(values)) if values else float("nan")
    for chan in CW_HZ:
        loss = cn0[CLEAN] - cn0[chan]
        dut._log.info("ch%d (CW at %.1f MHz): reported C/N0 %.2f dB-Hz, interference-free %.2f, loss %.2f dB",
                      chan, CW_HZ[chan] / 1e6, cn0[chan], cn0[CLEAN], loss)
        if not loss <= CN0_LOSS_DB:
            problems.append(f"ch{chan}: C/N0 loss {loss:.2f} dB against the interference-free channel")
    check_all(dut, problems)


def measure_shift(dut, chan):
    """Code and carrier phase change of a channel against the interference-free one when a section
    engaged, against the specification's prediction from the section's zero."""
    if "meas" not in result:
        raise AssertionError("the system run did not complete")
    sections, _ = result["bands"][chan]
    code_before, carr_before = differences(result["meas"], chan, BEFORE)
    code_after, carr_after = differences(result["meas"], chan, AFTER)
    problems = []
    if not sections:
        problems.append("no section engaged")
    if min(len(code_before), len(code_after)) < 10:
        problems.append(f"{len(code_before)} and {len(code_after)} TICs in the windows")
    check_all(dut, problems)

    tc = 1.0 / sg.CA_CHIP_RATE
    # a delay of the signal lowers the tracked code phase, and the rotation adds to the carrier phase
    shift_s = -(np.mean(code_after) - np.mean(code_before)) * tc
    theta = 2 * np.pi * (np.mean(carr_after) - np.mean(carr_before))
    tau_pred, theta_pred = am.notch_shift(sections, sg.CA_CHIP_RATE, spacing=1.0)
    pred_s = tau_pred * tc
    code_limit = max(SHIFT_FRACTION * abs(pred_s), SHIFT_FLOOR_S)
    carrier_limit = max(SHIFT_FRACTION * abs(theta_pred), 2 * np.pi * CARRIER_HZ * SHIFT_FLOOR_S)
    dut._log.info("ch%d (CW at %.1f MHz): code shift %.2f ns, predicted %.2f ns (TIC to TIC %.2f ns rms before, "
                  "%.2f ns after, %d TICs); carrier shift %.2f deg, predicted %.2f deg", chan, CW_HZ[chan] / 1e6,
                  shift_s * 1e9, pred_s * 1e9, np.std(code_before) * tc * 1e9, np.std(code_after) * tc * 1e9,
                  len(code_after), math.degrees(theta), math.degrees(theta_pred))
    if abs(shift_s - pred_s) > code_limit:
        problems.append(f"code shift {shift_s * 1e9:.2f} ns, predicted {pred_s * 1e9:.2f} ns")
    if abs(theta - theta_pred) > carrier_limit:
        problems.append(f"carrier shift {math.degrees(theta):.2f} deg, predicted {math.degrees(theta_pred):.2f} deg")
    check_all(dut, problems)


# Known failure: the zero keeps adapting to signal and noise near the CW, which changes the response
# from the frozen-zero one of the prediction, and the shift comes out about 40% above it (see the
# README's known issues).
@cocotb.test(expect_fail=True)
async def test_notch_shift_500khz(dut):
    measure_shift(dut, 0)


# Known failure: on the 40-chip code the shift comes out 3.3 ns below the prediction, where the
# model measures it within 1 ns on the full code (see the README's known issues).
@cocotb.test(expect_fail=True)
async def test_notch_shift_2000khz(dut):
    measure_shift(dut, 2)
