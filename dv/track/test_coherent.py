import math

import cocotb
import numpy as np

import cph_loopcoef
from cph_codes import SIG_CA
from test_track import (AXIS_SIGMAS, AXIS_TAN, DUMP_APPLIED, DUMP_LOOP, MEAS_LOOP, MEAS_PHASE_LOCK, MEAS_SYNC,
                        STATE_LOOP, STATUS_PHASE_LOCK, Track, check_exact, collect, loops_after_steer,
                        noise_sigma, seed_sample, start, steer)
from track_signal import FCW_SCALE, Emitter, ca_config, loop_words

COH_EPOCHS = 20
BIT_EPOCHS = 20
LONG_DUMPS = 40
SYNC_TRANSITIONS = 16

# the STEER lands at epoch 1 and LOOPS is written before epoch 2
SEED_EPOCH = 2

# C/N0 per epoch, as if an epoch were 1 ms. The FCW of the last one-epoch update is held over the
# first long interval, and at 40 dB-Hz with a 10 Hz PLL that slipped the carrier half a cycle.
CN0_DBHZ = 50.0

# B T of 5 Hz, 2.5 Hz and 1 Hz at 20 ms, inside the limits 0.2, 0.1 and 0.05
PLL_BT = 0.1
FLL_BT = 0.05
DLL_BT = 0.02

# cycles per epoch squared, about 1 Hz/s on the 1 ms scale
DOPPLER_RATE = 1e-6

# the bits of this seed change at 16 of the first 19 bit edges after the handover, so bit sync comes
# after about 370 epochs instead of about 650 for a typical seed
BIT_SEED = 720

STATUS_BIT_SYNC = 1 << 18
STATUS_BIT_PHASE_SHIFT = 21

# limits in samples, cycles and times the coherent length, and dumps in the gain reference
EDGE_SLACK = 2
SLIP_LIMIT = 0.25
GAIN_LIMITS = (0.9, 1.05)
GAIN_REFERENCE = 100


def long_track(chan, prn=9, code_len=40, chip_step=0.1037, nu=0.00153, open_error=0.002, delay=27.3,
               sec_offset=7, bit_seed=BIT_SEED):
    fcw = round(chip_step * FCW_SCALE)
    samples = code_len * FCW_SCALE / fcw
    cfg = ca_config(prn, code_len, fcw, int(round((nu - open_error / samples) * FCW_SCALE)))
    cn0 = CN0_DBHZ + 10.0 * math.log10(cph_loopcoef.EPOCH_SAMPLES / samples)
    emitter = Emitter(cfg, fcw, delay, nu, DOPPLER_RATE / samples**2, cn0_dbhz=cn0, symbol_epochs=BIT_EPOCHS,
                      sec_offset=sec_offset, seed=bit_seed)
    track = Track(chan, cfg, emitter)
    track.coefs = loop_words(SIG_CA, COH_EPOCHS * samples, PLL_BT, FLL_BT, DLL_BT, base=fcw)[1]

    # a short smoothing lets the amplitude follow the twentyfold step of the prompt at the change
    # of length, which would otherwise hold the PLL gain high for tens of dumps
    track.ctrl = cph_loopcoef.ctrl_word(sig=SIG_CA, sync=True, coh_ms=COH_EPOCHS, sum_shift=2, block_shift=4,
                                        smooth_shift=2, dll_shift=cph_loopcoef.dll_shift(DLL_BT, 1.0))
    return track


class Truth:
    """Epochs, bit edges and data bits of the signal in the channel's own epoch count."""

    def __init__(self, track, count):
        emitter = track.emitter
        hand = track.handover
        self.period = track.cfg.code_len
        self.sec_offset = emitter.sec_offset

        # the STEER slew was wrapped by whole code periods, which moves the epoch count against the signal
        natural = hand.epoch_sample * track.cfg.code_fcw / FCW_SCALE
        self.shift = round((float(emitter.code(hand.epoch_sample)) - natural - hand.slew) / self.period)
        self.code = emitter.code(np.arange(count))
        self.bits = emitter.data_bits(count)
        self.bit_phase = -(self.shift + self.sec_offset) % BIT_EPOCHS

    def signal_epoch(self, epoch):
        return epoch + self.shift

    def epoch_sample(self, epoch):
        return int(np.searchsorted(self.code, self.signal_epoch(epoch) * self.period))

    def bit(self, epoch):
        """Data bit of the dump that ends at this epoch."""
        return self.bits[(self.signal_epoch(epoch) - 1 + self.sec_offset) // BIT_EPOCHS]

    def is_edge(self, epoch):
        return (self.signal_epoch(epoch) + self.sec_offset) % BIT_EPOCHS == 0

    def transitions(self, first, last):
        """Bit edges in [first, last] at which the bit changes."""
        return [c for c in range(first, last + 1) if self.is_edge(c) and self.bit(c) != self.bit(c + 1)]

    def carrier_error(self, emitter, record):
        local = record.carr_cycles + record.carr_phase / FCW_SCALE
        return float(emitter.carrier(record.rx_time)) - local


def sync_edges(truth, seed_epoch, horizon):
    """Bit edges at which the 16th transition falls, counted from the seed dump or from the dump after it."""
    found = truth.transitions(seed_epoch, horizon)
    return found[SYNC_TRANSITIONS - 1:SYNC_TRANSITIONS + 1]


async def wait_bit_sync(bench, track, last_sample):
    """Poll LOOP_STATUS once per epoch; returns the sample and status word of the first read with bit sync."""
    step = int(track.samples)
    sample = bench.current_sample()
    status = 0
    while sample + step < last_sample:
        sample += step
        await bench.wait_sample(sample)
        status = await bench.drv.chan_reg(track.chan, "LOOP_STATUS")
        if status & STATUS_BIT_SYNC:
            return sample, status
    return None, status


def check_status_word(where, status, truth):
    problems = []
    phase = status >> STATUS_BIT_PHASE_SHIFT & 0x1F
    if not status & STATUS_BIT_SYNC:
        problems.append(f"{where}: LOOP_STATUS {status:#x} without bit sync")
    elif phase != truth.bit_phase:
        problems.append(f"{where}: bit phase {phase}, signal bit edges at epoch count {truth.bit_phase} modulo 20")
    if not status & STATUS_PHASE_LOCK:
        problems.append(f"{where}: LOOP_STATUS {status:#x} without phase lock")
    return problems


def check_long_dumps(bench, track, truth, dumps, edges):
    """Dump epochs around the change to the long length."""
    problems = []
    chan = track.chan
    gaps = [k for k in range(1, len(dumps)) if dumps[k].epoch - dumps[k - 1].epoch != 1]
    if not gaps:
        return [f"ch{chan}: every dump is one epoch long, the coherent length never changed"]
    switch = dumps[gaps[0] - 1]
    long_dumps = dumps[gaps[0]:]
    bench.log.info("ch%d: length post applied at epoch %d, first long dump at epoch %d", chan, switch.epoch,
                   long_dumps[0].epoch)

    # post applied at the dump after the 16th transition
    if switch.epoch - 2 not in edges:
        problems.append(f"ch{chan}: coherent length applied at epoch {switch.epoch}, expected two epochs after "
                        f"the 16th bit transition ({', '.join(str(c + 2) for c in edges)})")
    if switch.flags & 3 != DUMP_APPLIED | DUMP_LOOP:
        problems.append(f"ch{chan} epoch {switch.epoch}: flags {switch.flags:#x}, no loop update applied")

    # every later dump ends on a bit edge, L epochs apart
    previous = switch
    for dump in long_dumps:
        where = f"ch{chan} dump at epoch {dump.epoch} (sample {dump.rx_time})"
        if not truth.is_edge(dump.epoch):
            problems.append(f"{where}: not on a bit edge, edges at epoch count {truth.bit_phase} modulo 20")
        if previous is not switch and dump.epoch - previous.epoch != COH_EPOCHS:
            problems.append(f"{where}: {dump.epoch - previous.epoch} epochs after the previous dump, "
                            f"expected {COH_EPOCHS}")
        edge_sample = truth.epoch_sample(dump.epoch)
        if abs(dump.rx_time - edge_sample) > EDGE_SLACK:
            problems.append(f"{where}: signal epoch {truth.signal_epoch(dump.epoch)} starts at sample "
                            f"{edge_sample}")
        if dump.flags & 3 != DUMP_APPLIED | DUMP_LOOP:
            problems.append(f"{where}: flags {dump.flags:#x}, no loop update applied")
        previous = dump
    first_gap = long_dumps[0].epoch - switch.epoch
    if first_gap > COH_EPOCHS:
        problems.append(f"ch{chan}: first long dump {first_gap} epochs after the post, expected at most "
                        f"{COH_EPOCHS}")
    full = long_dumps[1:]
    if len(full) < LONG_DUMPS:
        problems.append(f"ch{chan}: {len(full)} dumps of {COH_EPOCHS} epochs, expected at least {LONG_DUMPS}")
    return problems


def check_prompt(bench, track, truth, dumps):
    """Prompt on the I axis with the sign of the true bit throughout, and the coherent gain of the long dumps."""
    problems = []
    chan = track.chan
    sigma = noise_sigma(bench, track)
    polarity = set()
    magnitude = {1: [], COH_EPOCHS: []}
    for previous, dump in zip(dumps, dumps[1:]):
        length = dump.epoch - previous.epoch
        i, q = dump.sums[1]
        if abs(i) < AXIS_SIGMAS * sigma * math.sqrt(length) or abs(q) > AXIS_TAN * abs(i):
            problems.append(f"ch{chan} dump at epoch {dump.epoch} ({length} epochs): prompt ({i}, {q}) off "
                            "the I axis")
        polarity.add(bool(i > 0) == bool(truth.bit(dump.epoch) > 0))
        magnitude.setdefault(length, []).append(abs(i))

    # the one-epoch reference skips the DLL pull-in after the handover
    magnitude[1] = magnitude[1][-GAIN_REFERENCE:]
    if len(polarity) > 1:
        problems.append(f"ch{chan}: prompt sign against the true bits changes, a half-cycle slip")
    if magnitude[1] and magnitude[COH_EPOCHS]:
        gain = np.mean(magnitude[COH_EPOCHS]) / np.mean(magnitude[1])
        bench.log.info("ch%d: long prompt %.2f times the one-epoch prompt", chan, gain)
        if not GAIN_LIMITS[0] * COH_EPOCHS <= gain <= GAIN_LIMITS[1] * COH_EPOCHS:
            problems.append(f"ch{chan}: long prompt {gain:.2f} times the one-epoch prompt, expected about "
                            f"{COH_EPOCHS}")
    return problems


def check_carrier(bench, track, truth, meas, first_sample, synced_sample):
    """Carrier phase against the signal in every snapshot, unwrapped, so that a half-cycle slip shows."""
    problems = []
    chan = track.chan
    taken = [m for m in meas if m.rx_time >= first_sample]
    worst = [0.0, 0.0]
    for record in taken:
        where = f"ch{chan} TIC at sample {record.rx_time}"
        error = truth.carrier_error(track.emitter, record)
        worst[record.rx_time >= synced_sample] = max(worst[record.rx_time >= synced_sample], abs(error))
        if abs(error) > SLIP_LIMIT:
            problems.append(f"{where}: carrier phase {error:+.3f} cycle from the signal")
        if record.flags & (MEAS_LOOP | MEAS_PHASE_LOCK) != MEAS_LOOP | MEAS_PHASE_LOCK:
            problems.append(f"{where}: flags {record.flags:#x}, loop mode or phase lock missing")
        if record.rx_time >= synced_sample:
            if not record.flags & MEAS_SYNC:
                problems.append(f"{where}: flags {record.flags:#x}, bit sync missing")
            problems += check_status_word(where, record.loop_status, truth)
    if len(taken) < LONG_DUMPS:
        problems.append(f"ch{chan}: only {len(taken)} measurement records")
    bench.log.info("ch%d: %d snapshots, worst carrier phase error %.3f cycle before bit sync and %.3f after",
                   chan, len(taken), *worst)
    return problems


@cocotb.test()
async def test_long_coherent_ca(dut):
    """C/A with 50 bps random bits: bit sync in the loops, then 20-epoch dumps on the bit edges with
    phase lock and no cycle slip."""
    track = long_track(4)
    hand = track.handover
    plan = Truth(track, int(hand.epoch_sample + 4000 * track.samples))
    edges = sync_edges(plan, SEED_EPOCH, 4000)
    epochs = edges[-1] + 2 + COH_EPOCHS * (LONG_DUMPS + 2) + 10
    count = int(hand.epoch_sample + epochs * track.samples)
    truth = Truth(track, count)
    bench = await start(dut, 41, [track], count, tic_period=1543)
    bench.log.info("ch%d: %d samples, %.1f per epoch, bit edges at epoch count %d modulo 20, 16th transition "
                   "at epoch %s", track.chan, count, track.samples, truth.bit_phase, edges)
    await steer(bench, track)
    await bench.play()
    await loops_after_steer(bench, track)

    found = {}
    synced_sample, status = await wait_bit_sync(bench, track, count)
    if synced_sample is None:
        found["status"] = [f"ch{track.chan}: no bit sync in LOOP_STATUS by the end of the samples ({status:#x})"]
        synced_sample = count
    else:
        bench.log.info("ch%d: bit sync read at sample %d (epoch %.0f), LOOP_STATUS %#x", track.chan,
                       synced_sample, synced_sample / track.samples, status)
        found["status"] = check_status_word(f"ch{track.chan} at sample {synced_sample}", status, truth)

    dumps, meas = await collect(bench)
    chan_dumps = dumps.get(track.chan, [])
    chan_meas = meas.get(track.chan, [])
    found["handover"] = check_exact(bench, track, chan_dumps)
    seed = seed_sample(track, chan_dumps)
    seed_epoch = next((d.epoch for d in chan_dumps if d.rx_time == seed), SEED_EPOCH)
    tracked = [d for d in chan_dumps if d.rx_time > seed]
    edges = sync_edges(truth, seed_epoch, epochs)
    found["epochs"] = check_long_dumps(bench, track, truth, tracked, edges)
    found["prompt"] = check_prompt(bench, track, truth, [d for d in chan_dumps if d.rx_time >= seed])
    found["carrier"] = check_carrier(bench, track, truth, chan_meas, seed + 5 * track.samples,
                                     synced_sample + 2 * track.samples)

    state = await bench.drv.chan_reg(track.chan, "STATE")
    status = await bench.drv.chan_reg(track.chan, "LOOP_STATUS")
    if not state & STATE_LOOP:
        found["status"].append(f"ch{track.chan}: not in loop mode at the end")
    found["status"] += check_status_word(f"ch{track.chan} at the end", status, truth)

    # a few of every kind, since one kind can run to hundreds
    for kind, problems in found.items():
        bench.log.info("%s: %d problems", kind, len(problems))
        for problem in problems[:4]:
            bench.log.error(problem)
    problems = [p for kind in found.values() for p in kind]
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
