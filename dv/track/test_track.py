import math

import cocotb
import numpy as np

import cph_records
from cph_bench import Bench
from cph_chan import ChannelModel, Update
from cph_codes import SIG_CA, SIG_L2C, SIG_L5
from cph_driver import OP_LOOPS, OP_STEER, REG, cmd_word, slew_words
from track_signal import (AID_RATIO, FCW_SCALE, Emitter, ca_config, l2c_config, l5_config, loop_words,
                          plan_handover, signed32, synthesize)

RING_SIZE = 4096
SETTLE_EPOCHS = 20
LOCK_EPOCHS = 5
MIN_EPOCHS = 150

# state and status bits of the channel window
STATE_LOOP = 1 << 1
STATE_PENDING = 1 << 2
STATUS_PHASE_LOCK = 1 << 16
STATUS_SEC_SYNC = 1 << 19
MEAS_LOOP = 1 << 1
MEAS_PHASE_LOCK = 1 << 2
MEAS_SYNC = 1 << 4
DUMP_APPLIED = 1
DUMP_LOOP = 2

# loose limits in cycles per update, cycles and chips
FCW_LIMIT = 3e-3
FCW_LIMIT_END = 5e-4
PHASE_LIMIT = 0.07
CODE_LIMIT = 0.12
CODE_LIMIT_END = 0.06
AXIS_SIGMAS = 5.0
AXIS_TAN = math.tan(math.radians(35.0))


class Track:
    """A channel with its emitter, the STEER that hands it over and its loop words."""

    def __init__(self, chan, cfg, emitter, phase_error=0.02, code_error=0.15, sync=False):
        self.chan = chan
        self.cfg = cfg
        self.emitter = emitter
        self.samples = emitter.epoch_chips * FCW_SCALE / cfg.code_fcw
        self.handover = plan_handover(emitter, cfg, phase_error, code_error, wrap=cfg.sig != SIG_L2C)
        self.ctrl, self.coefs = loop_words(cfg.sig, self.samples, base=emitter.code_fcw, sync=sync,
                                           block_shift=4)
        self.loops_sample = None

    @property
    def sig(self):
        return self.cfg.sig

    def truth_fcws(self, sample, offset=0.0):
        """Carrier and code FCW of the signal at a sample, the carrier moved by offset cycles per update."""
        carr = int(round(self.emitter.carrier_fcw(sample) + offset / self.samples * FCW_SCALE))
        code = self.emitter.code_fcw + int(round(carr * AID_RATIO[self.sig]))
        return carr & 0xFFFFFFFF, code & 0xFFFFFFFF


def ca_track(chan, prn=5, code_len=40, chip_step=0.1037, nu=0.00155, rate=1e-5, open_error=0.002,
             delay=23.7, cn0=70.0, seed=5, **kwargs):
    fcw = round(chip_step * FCW_SCALE)
    samples = code_len * FCW_SCALE / fcw
    cfg = ca_config(prn, code_len, fcw, int(round((nu - open_error / samples) * FCW_SCALE)))
    emitter = Emitter(cfg, fcw, delay, nu, rate / samples**2, cn0_dbhz=cn0, symbol_epochs=20, seed=seed)
    return Track(chan, cfg, emitter, **kwargs)


def l5_track(chan, prn=1, code_len=50, short_len=41, chip_step=0.1271, nu=-0.00148, rate=-1e-5,
             open_error=-0.002, delay=31.2, cn0=72.0, sec_offset=13, seed=7, **kwargs):
    fcw = round(chip_step * FCW_SCALE)
    samples = code_len * FCW_SCALE / fcw
    cfg = l5_config(prn, code_len, short_len, fcw, int(round((nu - open_error / samples) * FCW_SCALE)))
    emitter = Emitter(cfg, fcw, delay, nu, rate / samples**2, cn0_dbhz=cn0, symbol_epochs=10,
                      sec_offset=sec_offset, seed=seed)
    return Track(chan, cfg, emitter, sync=True, **kwargs)


def l2c_track(chan, fcw=0xF800_0000, nu=0.00152, rate=1e-5, open_error=0.002, delay=12.4,
              cn0=70.0, seed=9, **kwargs):
    samples = 1023 * FCW_SCALE / fcw
    cfg = l2c_config(0x2A5F0C3, 0x5B1E2D7, fcw, int(round((nu - open_error / samples) * FCW_SCALE)))
    emitter = Emitter(cfg, fcw, delay, nu, rate / samples**2, cn0_dbhz=cn0, symbol_epochs=20, seed=seed)
    return Track(chan, cfg, emitter, **kwargs)


# bench

async def start(dut, seed, tracks, count, tic_period, tic_start=100):
    bench = Bench(dut, seed=seed)
    await bench.start()
    samples_i, samples_q = synthesize([t.emitter for t in tracks], count, seed=seed)
    bench.load(samples_i, samples_q)
    await bench.ring(size=RING_SIZE)
    for track in tracks:
        await bench.drv.chan_open(track.chan, track.cfg)
        start_sample = await bench.drv.chan_reg(track.chan, "START_LO")
        assert start_sample == 0, f"ch{track.chan}: start sample {start_sample}, expected 0"
    await bench.drv.tic(tic_period, tic_start)
    return bench


async def steer(bench, track):
    hand = track.handover
    await bench.drv.chan_steer(track.chan, hand.carr_fcw, hand.code_fcw, hand.slew)


async def loops_on(bench, track):
    cycle = await bench.drv.loops(track.chan, True, track.ctrl, track.coefs)
    track.loops_sample = bench.sample_seeing(cycle, track.chan)
    bench.log.info("ch%d: LOOPS seen from sample %d", track.chan, track.loops_sample)


async def loops_after_steer(bench, track):
    """LOOPS once the STEER has landed at the first epoch."""
    await bench.wait_sample(track.handover.epoch_sample + 40)
    state = await bench.drv.chan_reg(track.chan, "STATE")
    applied = await bench.drv.chan_reg(track.chan, "APPLIED_EPOCH")
    assert not state & STATE_PENDING and applied == 1, \
        f"ch{track.chan}: STEER not applied at epoch 1 (STATE {state:#x}, APPLIED_EPOCH {applied})"
    await loops_on(bench, track)


async def collect(bench):
    await bench.wait_play_done()
    records = await bench.records()
    dumps, meas = {}, {}
    for record in records:
        if isinstance(record, cph_records.DumpRecord):
            dumps.setdefault(record.chan, []).append(record)
        elif isinstance(record, cph_records.MeasRecord):
            meas.setdefault(record.chan, []).append(record)
    drops = await bench.drv.reg("DROP_DUMP") + await bench.drv.reg("DROP_MEAS")
    assert drops == 0, f"{drops} records dropped"
    return dumps, meas


# checks

def wrap(value, period):
    return (value + period / 2) % period - period / 2


def axis_values(track, dump):
    """Prompt component on the tracked axis and the one across it."""
    if track.sig == SIG_CA:
        i, q = dump.sums[1]
        return i, q
    i, q = dump.sums[4]
    if track.sig == SIG_L2C:
        return i, q
    return q, i


def noise_sigma(bench, track):
    band = track.cfg.band
    variance = float(np.var(bench.samples_i[:, band].astype(np.float64)))
    used = 0.5 if track.sig == SIG_L2C else 1.0
    return math.sqrt(5.0 * track.samples * used * variance)


def check_dumps(bench, track, dumps, first_sample, min_epochs=MIN_EPOCHS, steady_from=None, steered=()):
    """Every dump from first_sample on has the prompt on its axis, and every later dump
    carries the loop update posted from the one before."""
    problems = []
    sigma = noise_sigma(bench, track)
    tracked = [d for d in dumps if d.rx_time >= first_sample]
    signs = []
    for k, dump in enumerate(tracked):
        along, across = axis_values(track, dump)
        if abs(along) < AXIS_SIGMAS * sigma or abs(across) > AXIS_TAN * abs(along):
            problems.append(f"ch{track.chan} epoch {dump.epoch} (sample {dump.rx_time}): prompt "
                            f"{dump.sums[1] if track.sig == SIG_CA else dump.sums[4]} off axis")
        if track.sig == SIG_L2C and along < 0:
            problems.append(f"ch{track.chan} epoch {dump.epoch}: pilot prompt negative")
        if dump.epoch in steered:
            continue
        if k and dump.flags & 3 != DUMP_APPLIED | DUMP_LOOP:
            problems.append(f"ch{track.chan} epoch {dump.epoch}: flags {dump.flags:#x}, no loop update")
        signs.append(along > 0)
    steady = [s for d, s in zip(tracked, signs) if steady_from is not None and d.rx_time >= steady_from]
    if steady and len(set(steady)) != 1:
        problems.append(f"ch{track.chan}: pilot prompt changes sign after secondary sync, NH not aligned")
    if len(tracked) < min_epochs:
        problems.append(f"ch{track.chan}: {len(tracked)} tracked dumps, expected at least {min_epochs}")
    mean = np.mean([abs(axis_values(track, d)[0]) for d in tracked]) if tracked else 0.0
    bench.log.info("ch%d: %d dumps tracked from sample %d, mean prompt %.0f (%.1f sigma)", track.chan,
                   len(tracked), first_sample, mean, mean / sigma)
    return problems, tracked


def check_meas(bench, track, meas, first_sample, costas=True):
    """TIC snapshots against the emitter: loop mode, phase lock, carrier FCW, carrier and code phase."""
    problems = []
    emitter = track.emitter
    fcw_limit = FCW_LIMIT / track.samples * FCW_SCALE
    period = 0.5 if costas else 1.0
    worst = {"fcw": 0.0, "phase": 0.0, "code": 0.0}
    code_errors = []
    fcw_errors = []
    taken = [m for m in meas if m.rx_time >= first_sample]
    for record in taken:
        n = record.rx_time
        fcw_error = signed32(record.carr_fcw) - emitter.carrier_fcw(n)
        local = record.carr_cycles + record.carr_phase / FCW_SCALE
        phase_error = wrap(float(emitter.carrier(n)) - local, period)
        chip = record.chip + record.code_frac / FCW_SCALE
        code_error = wrap(chip - float(emitter.code(n)), emitter.epoch_chips)
        code_errors.append(code_error)
        fcw_errors.append(fcw_error)
        worst["fcw"] = max(worst["fcw"], abs(fcw_error) / fcw_limit * FCW_LIMIT)
        worst["phase"] = max(worst["phase"], abs(phase_error))
        worst["code"] = max(worst["code"], abs(code_error))
        where = f"ch{track.chan} TIC at sample {n}"
        if abs(fcw_error) > fcw_limit:
            problems.append(f"{where}: carrier FCW {signed32(record.carr_fcw)}, truth "
                            f"{emitter.carrier_fcw(n):.0f}")
        if abs(phase_error) > PHASE_LIMIT:
            problems.append(f"{where}: carrier phase error {phase_error:.3f} cycle")
        if abs(code_error) > CODE_LIMIT:
            problems.append(f"{where}: code error {code_error:.3f} chip")
    tail = code_errors[-max(1, len(code_errors) // 4):]
    fcw_tail = fcw_errors[-max(1, len(fcw_errors) // 4):]
    if fcw_tail and abs(float(np.mean(fcw_tail))) > FCW_LIMIT_END / track.samples * FCW_SCALE:
        problems.append(f"ch{track.chan}: mean carrier FCW error {np.mean(fcw_tail):.0f} at the end, "
                        "the loop lags the Doppler rate")
    if tail and abs(float(np.mean(tail))) > CODE_LIMIT_END:
        problems.append(f"ch{track.chan}: code error {np.mean(tail):.3f} chip at the end, DLL did not pull in")
    if len(taken) < 10:
        problems.append(f"ch{track.chan}: only {len(taken)} measurement records")
    bench.log.info("ch%d: %d snapshots, worst carrier FCW error %.2e cycle/update, phase %.3f cycle, "
                   "code %.3f chip, final code error %.3f chip", track.chan, len(taken), worst["fcw"],
                   worst["phase"], worst["code"], float(np.mean(tail)) if tail else float("nan"))
    return problems


async def check_status(bench, track, sec_sync=False):
    problems = []
    state = await bench.drv.chan_reg(track.chan, "STATE")
    status = await bench.drv.chan_reg(track.chan, "LOOP_STATUS")
    replaced = await bench.drv.chan_reg(track.chan, "REPLACED")
    bench.log.info("ch%d: STATE %#x, LOOP_STATUS %#x (C/N0 %.1f), REPLACED %d", track.chan, state, status,
                   (status & 0xFFFF) / 256.0, replaced)
    if not state & STATE_LOOP:
        problems.append(f"ch{track.chan}: not in loop mode at the end")
    if not status & STATUS_PHASE_LOCK:
        problems.append(f"ch{track.chan}: no phase lock at the end")
    if sec_sync and not status & STATUS_SEC_SYNC:
        problems.append(f"ch{track.chan}: no secondary sync at the end")
    if replaced:
        problems.append(f"ch{track.chan}: {replaced} host posts replaced")
    return problems


def check_exact(bench, track, dumps):
    """Dumps up to the first one with a loop update applied hold only OPEN and STEER, so they
    must match the model bit for bit."""
    loop_dumps = [k for k, d in enumerate(dumps) if d.flags & DUMP_LOOP]
    if not loop_dumps:
        return [f"ch{track.chan}: no dump with a loop update"]
    last = loop_dumps[0]
    whole, frac = slew_words(track.handover.slew)
    update = Update(track.handover.carr_fcw, track.handover.code_fcw, signed32(whole), frac)
    end = dumps[last].rx_time + 1
    model = ChannelModel(track.cfg, 0, chan=track.chan)
    expected = model.run(bench.samples_i[:end], bench.samples_q[:end], posts=[(0, update)]).dumps
    problems = []
    for k, (want, seen) in enumerate(zip(expected, dumps[:last + 1])):
        if (want.sample, want.epoch, want.sums) != (seen.rx_time, seen.epoch, seen.sums):
            problems.append(f"ch{track.chan} dump {k}: sample {seen.rx_time} epoch {seen.epoch} sums "
                            f"{seen.sums}, model sample {want.sample} epoch {want.epoch} sums {want.sums}")
    if len(expected) < last + 1:
        problems.append(f"ch{track.chan}: model gives {len(expected)} dumps before the loops, seen {last + 1}")
    bench.log.info("ch%d: %d dumps before the first loop update compared with the model", track.chan,
                   min(len(expected), last + 1))
    return problems


def check_lock(track, meas, first_sample, stop=None):
    """Loop mode and phase lock in every snapshot of the span."""
    problems = []
    taken = [m for m in meas if m.rx_time >= first_sample and (stop is None or m.rx_time < stop)]
    for record in taken:
        if record.flags & (MEAS_LOOP | MEAS_PHASE_LOCK) != MEAS_LOOP | MEAS_PHASE_LOCK:
            problems.append(f"ch{track.chan} TIC at sample {record.rx_time}: flags {record.flags:#x}, "
                            "loop mode or phase lock missing")
    if not taken:
        problems.append(f"ch{track.chan}: no snapshot from sample {first_sample}")
    return problems


def seed_sample(track, dumps):
    seeds = [d.rx_time for d in dumps if d.rx_time >= track.loops_sample]
    return seeds[0] if seeds else track.loops_sample


def settled(track, dumps, epochs=SETTLE_EPOCHS):
    return seed_sample(track, dumps) + epochs * track.samples


def report(problems):
    for problem in problems[:15]:
        cocotb.log.error(problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


async def handover_and_track(dut, tracks, seed, tic_period, epochs=MIN_EPOCHS + SETTLE_EPOCHS // 2):
    count = int(max(t.handover.epoch_sample + (epochs + 6) * t.samples for t in tracks))
    bench = await start(dut, seed, tracks, count, tic_period)
    for track in tracks:
        await steer(bench, track)
    await bench.play()
    for track in sorted(tracks, key=lambda t: t.handover.epoch_sample):
        await loops_after_steer(bench, track)
    dumps, meas = await collect(bench)
    problems = []
    for track in tracks:
        chan_dumps = dumps.get(track.chan, [])
        start_checks = settled(track, chan_dumps)
        synced = None
        if track.sig == SIG_L5:
            synced = sec_synced(bench, track, meas.get(track.chan, []))
            start_checks = max(start_checks, synced)
        found, _ = check_dumps(bench, track, chan_dumps, track.loops_sample, steady_from=synced)
        problems += found
        problems += check_exact(bench, track, chan_dumps)
        costas = track.sig != SIG_L2C
        problems += check_lock(track, meas.get(track.chan, []), settled(track, chan_dumps, LOCK_EPOCHS))
        problems += check_meas(bench, track, meas.get(track.chan, []), start_checks, costas=costas)
        problems += await check_status(bench, track, sec_sync=track.sig == SIG_L5)
    return problems


def sec_synced(bench, track, meas):
    """First TIC sample with the secondary sync flag, after which the pure PLL runs."""
    synced = [m.rx_time for m in meas if m.flags & MEAS_SYNC]
    if not synced:
        return float("inf")
    bench.log.info("ch%d: secondary sync seen from sample %d (%.0f epochs after LOOPS)", track.chan,
                   synced[0], (synced[0] - track.loops_sample) / track.samples)
    return synced[0] + 2 * track.samples


# tests

@cocotb.test()
async def test_handover_ca(dut):
    """C/A: OPEN off in Doppler, STEER to the signal, LOOPS, then 150 epochs under a Doppler rate."""
    track = ca_track(0)
    report(await handover_and_track(dut, [track], seed=31, tic_period=701))


@cocotb.test()
async def test_handover_l5_l2c(dut):
    """L5 with NH codes (pilot PLL after NH20 sync) and L2C (pilot PLL), handed over and tracked."""
    tracks = [l5_track(20), l2c_track(10)]
    report(await handover_and_track(dut, tracks, seed=32, tic_period=1501))


@cocotb.test()
async def test_steer_loops_before_epoch(dut):
    """STEER and LOOPS both before the first epoch: the seed takes the steered FCWs, no jump back."""
    track = ca_track(5, prn=12, delay=0.05, open_error=0.05, seed=12, code_error=0.0)
    hand = track.handover
    epochs = 45
    bench = await start(dut, 33, [track], int(hand.epoch_sample + epochs * track.samples), tic_period=173)
    await steer(bench, track)
    await loops_on(bench, track)
    await bench.play()
    dumps, meas = await collect(bench)
    chan_dumps = dumps.get(track.chan, [])
    chan_meas = meas.get(track.chan, [])

    problems = []
    flags = [d.flags & 3 for d in chan_dumps[:2]]
    if flags != [DUMP_APPLIED, DUMP_APPLIED | DUMP_LOOP]:
        problems.append(f"flags of the first two dumps {flags}, expected STEER then seed post")
    if len(chan_dumps) >= 3:
        window = [m for m in chan_meas if chan_dumps[0].rx_time <= m.rx_time < chan_dumps[2].rx_time]
        bench.log.info("%d snapshots between epochs 1 and 3", len(window))
        if len(window) < 3:
            problems.append("too few snapshots around the seed")
        for record in window:
            if (record.carr_fcw, record.code_fcw) != (hand.carr_fcw, hand.code_fcw):
                problems.append(f"snapshot at sample {record.rx_time}: FCWs {record.carr_fcw:#x} "
                                f"{record.code_fcw:#x}, expected the steered {hand.carr_fcw:#x} "
                                f"{hand.code_fcw:#x}")
    found, _ = check_dumps(bench, track, chan_dumps, 0, min_epochs=epochs - 2)
    problems += found
    problems += check_exact(bench, track, chan_dumps)
    problems += check_lock(track, chan_meas, settled(track, chan_dumps, LOCK_EPOCHS))
    problems += check_meas(bench, track, chan_meas, settled(track, chan_dumps))
    problems += await check_status(bench, track)
    report(problems)


async def wait_epoch(bench, chan):
    """Return right after the channel's epoch count changes."""
    last = await bench.drv.chan_reg(chan, "EPOCH")
    while True:
        epoch = await bench.drv.chan_reg(chan, "EPOCH")
        if epoch != last:
            return epoch
        last = epoch


@cocotb.test()
async def test_off_steer_on_in_window(dut):
    """LOOPS off, STEER and LOOPS on while the loops process a dump: the STEER lands at the next
    epoch, the stale loop work is dropped, and the seed after it continues the track."""
    track = ca_track(30, prn=3, nu=0.00151, delay=9.4, seed=17)
    hand = track.handover
    epochs = 70
    bench = await start(dut, 34, [track], int(hand.epoch_sample + epochs * track.samples), tic_period=173)
    await steer(bench, track)
    await bench.play()
    await loops_after_steer(bench, track)
    drv = bench.drv

    await bench.wait_sample(int(hand.epoch_sample + 25 * track.samples))
    carr, code = track.truth_fcws(bench.current_sample() + track.samples, offset=0.001)
    await drv.stage_steer(carr, code)
    generation = (await drv.chan_reg(track.chan, "STATE")) >> 8 & 0xFF
    epoch = await wait_epoch(bench, track.chan)
    await bench.cycles(20)
    done = []
    for op, enable in ((OP_LOOPS, False), (OP_STEER, False), (OP_LOOPS, True)):
        done.append(await drv.command(op, track.chan, enable))
    state = await drv.chan_reg(track.chan, "STATE")
    dumps, meas = await collect(bench)
    chan_dumps = dumps.get(track.chan, [])
    chan_meas = meas.get(track.chan, [])

    problems = []
    if (state >> 8 & 0xFF) != (generation + 3) & 0xFF:
        problems.append(f"generation {state >> 8 & 0xFF}, expected {generation + 3}")
    index = {d.epoch: k for k, d in enumerate(chan_dumps)}
    if epoch not in index or index[epoch] + 3 >= len(chan_dumps):
        report(problems + [f"no dump at epoch {epoch} or too few after it"])
    k = index[epoch]
    visit = bench.strobe_cycle(chan_dumps[k].rx_time) + 1 + track.chan % 9
    offsets = [w - visit for w in done]
    bench.log.info("window dump at epoch %d, sample %d; commands %s cycles after its visit", epoch,
                   chan_dumps[k].rx_time, offsets)
    if offsets[-1] >= 90:
        problems.append(f"commands at {offsets} cycles after the dump visit, outside the processing window")
    expected = [DUMP_APPLIED | DUMP_LOOP, DUMP_APPLIED, DUMP_APPLIED | DUMP_LOOP]
    seen = [d.flags & 3 for d in chan_dumps[k:k + 3]]
    if seen != expected:
        problems.append(f"flags at epochs {epoch}..{epoch + 2}: {seen}, expected {expected} "
                        "(loop, STEER, seed)")
    window = [m for m in chan_meas if chan_dumps[k + 1].rx_time <= m.rx_time < chan_dumps[k + 3].rx_time]
    if len(window) < 3:
        problems.append("too few snapshots after the STEER")
    for record in window:
        if (record.carr_fcw, record.code_fcw) != (carr, code):
            problems.append(f"snapshot at sample {record.rx_time}: FCWs {record.carr_fcw:#x} "
                            f"{record.code_fcw:#x}, expected the steered {carr:#x} {code:#x}")
    found, _ = check_dumps(bench, track, chan_dumps, track.loops_sample, min_epochs=epochs - 3,
                           steered={epoch + 1})
    problems += found
    problems += check_lock(track, chan_meas, settled(track, chan_dumps, LOCK_EPOCHS), chan_dumps[k].rx_time)
    track.loops_sample = chan_dumps[k + 1].rx_time
    problems += check_lock(track, chan_meas, settled(track, chan_dumps, LOCK_EPOCHS))
    problems += check_meas(bench, track, chan_meas, settled(track, chan_dumps))
    problems += await check_status(bench, track)
    report(problems)


@cocotb.test()
async def test_steer_rejected_in_loop_mode(dut):
    """STEER on a channel in loop mode fails with code 4 and changes nothing."""
    track = ca_track(35, prn=7, nu=0.00157, delay=30.1, seed=23)
    hand = track.handover
    epochs = 50
    bench = await start(dut, 35, [track], int(hand.epoch_sample + epochs * track.samples), tic_period=311)
    await steer(bench, track)
    await bench.play()
    await loops_after_steer(bench, track)
    drv = bench.drv
    wild_carr, wild_code = track.truth_fcws(0, offset=0.1)

    problems = []
    for attempt in range(3):
        await bench.wait_sample(int(hand.epoch_sample + (10 + 12 * attempt) * track.samples))
        await drv.stage_steer(wild_carr, wild_code, slew_chips=5.5)
        before = await drv.chan_reg(track.chan, "STATE")
        _, error = await drv.probe(REG["CMD"], True, cmd_word(OP_STEER, track.chan))
        cmd_err = await drv.reg("CMD_ERR")
        after = await drv.chan_reg(track.chan, "STATE")
        status = await drv.reg("STATUS")
        expected_err = 4 | OP_STEER << 4 | track.chan << 8
        if not error:
            problems.append(f"attempt {attempt}: STEER in loop mode completed without PSLVERR")
        if cmd_err != expected_err:
            problems.append(f"attempt {attempt}: CMD_ERR {cmd_err:#x}, expected {expected_err:#x}")
        if not status & 1 << 3:
            problems.append(f"attempt {attempt}: command-error status bit not set")
        if (before ^ after) & 0xFF02:
            problems.append(f"attempt {attempt}: STATE {before:#x} became {after:#x}")
        await drv.write(REG["STATUS"], 1 << 3)
        await drv.write(REG["CMD_ERR"], 0)
        if await drv.reg("CMD_ERR"):
            problems.append(f"attempt {attempt}: CMD_ERR not cleared by a write")
    dumps, meas = await collect(bench)
    chan_dumps = dumps.get(track.chan, [])
    chan_meas = meas.get(track.chan, [])
    if any(m.carr_fcw == wild_carr or m.code_fcw == wild_code for m in chan_meas):
        problems.append("a rejected STEER reached the channel")
    found, _ = check_dumps(bench, track, chan_dumps, track.loops_sample, min_epochs=epochs - 4)
    problems += found
    problems += check_lock(track, chan_meas, settled(track, chan_dumps, LOCK_EPOCHS))
    problems += check_meas(bench, track, chan_meas, settled(track, chan_dumps))
    problems += await check_status(bench, track)

    # out of loop mode the same STEER is taken
    await drv.loops(track.chan, False)
    _, error = await drv.probe(REG["CMD"], True, cmd_word(OP_STEER, track.chan))
    state = await drv.chan_reg(track.chan, "STATE")
    if error or not state & STATE_PENDING or state & STATE_LOOP:
        problems.append(f"STEER after LOOPS off: PSLVERR {error}, STATE {state:#x}")
    report(problems)
