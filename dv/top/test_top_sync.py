import math

import cocotb
import numpy as np

import cph_loopcoef
from cph_bench import Bench, check, dumps_by_channel
from cph_codes import SIG_CA
from test_coherent import (STATUS_BIT_PHASE_SHIFT, STATUS_BIT_SYNC, Truth, check_status_word, sync_edges,
                           wait_bit_sync)
from test_track import DUMP_APPLIED, DUMP_LOOP, STATE_LOOP, STATE_PENDING, Track
from track_signal import AID_RATIO, FCW_SCALE, Emitter, ca_config, first_epoch, loop_words

CODE_FCW = 0x4178_D4FE
SIGNAL_CHIPS = 31
LOAD_CHIPS = 620
PRN = 7
DOPPLER = 0.0011
DELAY = 13.37

# sample levels in LSB, one signal on L1
AMPLITUDE = 2.5
NOISE = 1.2

SYNC_CHAN = 35
COH_EPOCHS = 20
BIT_EPOCHS = 20
LONG_DUMPS = 3
PLL_BT = 0.1
FLL_BT = 0.04
DLL_BT = 0.02

# handover errors in chips, cycles and hertz at 40 Msps
CODE_ERROR = 0.06
PHASE_ERROR = 0.02
FREQ_ERROR = 8.0

# the STEER lands at epoch 1 and LOOPS is written before epoch 2
SEED_EPOCH = 2
# 16 transitions within this many bit edges after the seed keep the runs short
SYNC_EDGES = 17

# Each group of load channels dumps LOAD_LEAD samples before the sync channel's dump of the given epoch
# after a bit edge. The twelve loop dumps ahead of it then end just before the sync channel's next dump,
# so the loops take the dump after the edge in time to count the transition but post from it only after
# the next epoch's visit. The load check below confirms that timing at every bit edge.
LOAD_GROUPS = ((1, range(0, 12)), (2, range(12, 24)))
LOAD_LEAD = 2
LOAD_START_SAMPLES = 1200
LOAD_CTRL = cph_loopcoef.ctrl_word(sig=SIG_CA)
LOAD_COEFS = [0] * 6 + [0x0006_0000, CODE_FCW]

# Twelve channels track the signal, three in each engine. With blocks of 16 dumps they ask for 1,089 cycles
# of loop work in every code period of 1,091 cycles, so the waits of the loop reads for the mailbox port make
# the loops skip a dump now and then until the channels change to the long length. Fourteen channels ask for
# 1,270 cycles, and the loops skip at least one dump in seven. The errors of each handover are in chips and
# hertz at 40 Msps.
OVERLOAD_CHANS = (0, 4, 8, 10, 14, 17, 20, 22, 24, 28, 31, 35)
OVERLOAD_ERRORS = ((0.06, 8.0), (-0.09, 4.0), (0.08, -9.0), (-0.06, 9.5), (0.04, -3.0), (-0.03, 6.0),
                   (0.0, -7.0), (0.09, 2.0), (-0.08, -5.0), (0.02, 9.0), (-0.01, -9.5), (0.07, 0.0))
OVERLOAD_EXTRA_CHANS = (6, 12)
OVERLOAD_EXTRA_ERRORS = ((0.05, -6.5), (-0.07, 3.5))
# two successive posts lie at least this many cycles apart unless the later one is a seed
POST_SPACING = 90
# a channel whose dumps the loops keep skipping may never reach bit sync, so only some must
MIN_SYNCED = 2

STATE_SLEWING = 1 << 3

EDGE_SLACK = 2
RING_SIZE = 4096
BIT_PHASES = (0, 1, 6, 11, 16, 19)
OVERLOAD_CASES = [(phase, 12) for phase in BIT_PHASES] + [(11, 14)]


def signal_emitter():
    cfg = ca_config(PRN, SIGNAL_CHIPS, CODE_FCW, int(round(DOPPLER * FCW_SCALE)))
    code_fcw = CODE_FCW - int(round(AID_RATIO[SIG_CA] * DOPPLER * FCW_SCALE))
    return Emitter(cfg, code_fcw, DELAY, DOPPLER, symbol_epochs=BIT_EPOCHS)


def loop_track(chan, emitter, code_error=CODE_ERROR, freq_error=FREQ_ERROR):
    """A sync channel on the signal, handed over with the given code and frequency errors."""
    samples = SIGNAL_CHIPS * FCW_SCALE / CODE_FCW
    cfg = ca_config(PRN, SIGNAL_CHIPS, CODE_FCW, int(round(DOPPLER * FCW_SCALE)))
    track = Track(chan, cfg, emitter, phase_error=PHASE_ERROR, code_error=code_error)
    error = int(round(freq_error / cph_loopcoef.SAMPLE_RATE * FCW_SCALE))
    track.handover.carr_fcw = (track.handover.carr_fcw + error) & 0xFFFF_FFFF
    track.coefs = loop_words(SIG_CA, COH_EPOCHS * samples, PLL_BT, FLL_BT, DLL_BT, base=CODE_FCW)[1]
    track.ctrl = cph_loopcoef.ctrl_word(sig=SIG_CA, sync=True, coh_ms=COH_EPOCHS, sum_shift=2, block_shift=4,
                                        smooth_shift=2, dll_shift=cph_loopcoef.dll_shift(DLL_BT, 1.0))
    return track


def place_bits(track, bit_phase):
    """Secondary offset that puts the bit edges at bit_phase in the channel's epoch count, and a bit seed
    whose 16th transition comes early; returns the bit edges of the 16th transition."""
    emitter = track.emitter
    shift = Truth(track, 2).shift
    emitter.sec_offset = (-bit_phase - shift) % BIT_EPOCHS
    horizon = SEED_EPOCH + BIT_EPOCHS * (SYNC_EDGES + 1)
    count = int(track.handover.epoch_sample + (horizon + 2) * track.samples)
    first_edge = SEED_EPOCH + (bit_phase - SEED_EPOCH) % BIT_EPOCHS
    truth = Truth(track, count)
    for seed in range(1, 100_000):
        emitter.seed = seed
        truth.bits = emitter.data_bits(count)
        edges = sync_edges(truth, SEED_EPOCH, horizon)
        if edges and edges[0] < first_edge + BIT_EPOCHS * SYNC_EDGES:
            return edges
    raise RuntimeError(f"no bit seed gives 16 transitions within {SYNC_EDGES} bit edges")


def sync_track(bit_phase):
    """Channel 35 on the signal, with the secondary offset that puts the bit edges at bit_phase."""
    track = loop_track(SYNC_CHAN, signal_emitter())
    return track, place_bits(track, bit_phase)


def load_channels(track):
    """Configs and slews of the load channels, whose epochs come LOAD_LEAD samples ahead of the
    signal code periods that start one and two epochs after each bit edge."""
    emitter = track.emitter
    rate = emitter.code_fcw / FCW_SCALE + AID_RATIO[SIG_CA] * emitter.doppler
    loads = {}
    for after_edge, chans in LOAD_GROUPS:
        # a period in the middle of the run, so that the tiny rate difference stays well below a sample
        period = 300 - (300 + emitter.sec_offset) % BIT_EPOCHS + after_edge
        start = (SIGNAL_CHIPS * period - emitter.delay) / rate - LOAD_LEAD
        slew = -start * CODE_FCW / FCW_SCALE % LOAD_CHIPS
        for chan in chans:
            prn = 1 + (chan + PRN) % 32
            cfg = ca_config(prn, LOAD_CHIPS, CODE_FCW, int(round(DOPPLER * FCW_SCALE)))
            cfg.rec_en = False
            loads[chan] = (cfg, slew)
    return loads


def synthesize(emitter, count, seed):
    rng = np.random.default_rng(seed)
    noise = NOISE * (rng.standard_normal((count, 3)) + 1j * rng.standard_normal((count, 3)))
    noise[:, 0] += AMPLITUDE * emitter.baseband(count)
    samples_i = np.clip(np.floor(noise.real + 0.5), -8, 7).astype(np.int8)
    samples_q = np.clip(np.floor(noise.imag + 0.5), -8, 7).astype(np.int8)
    return samples_i, samples_q


async def start_loads(bench, loads):
    """LOOPS on every load channel once its STEER and slew have landed."""
    drv = bench.drv
    cfg = next(iter(loads.values()))[0]
    await bench.wait_sample(first_epoch(cfg) + LOAD_START_SAMPLES)
    for chan in loads:
        state = await drv.chan_reg(chan, "STATE")
        applied = await drv.chan_reg(chan, "APPLIED_EPOCH")
        left = await drv.chan_reg(chan, "SLEW_LEFT")
        assert not state & (STATE_PENDING | STATE_SLEWING) and applied == 1 and left == 0, \
            f"ch{chan}: STEER not done (STATE {state:#x}, APPLIED_EPOCH {applied}, SLEW_LEFT {left})"
    for chan in loads:
        await drv.loops(chan, True, LOAD_CTRL, LOAD_COEFS)
    bench.log.info("load channels in loop mode by sample %d", bench.current_sample())


def check_load_timing(bench, truth, dumps, first, last):
    """Under the load the sync channel's dump of the epoch after a bit edge is posted from one epoch
    late, so no update lands two epochs after the edge."""
    problems = []
    by_epoch = {d.epoch: d for d in dumps}
    edges = [c for c in range(first, last) if truth.is_edge(c)]
    late = [c for c in edges if c + 2 in by_epoch and not by_epoch[c + 2].flags & DUMP_APPLIED]
    bench.log.info("ch%d: %d of %d bit edges between epochs %d and %d with no update at the second epoch "
                   "after them", SYNC_CHAN, len(late), len(edges), first, last)
    if len(late) != len(edges):
        problems.append(f"ch{SYNC_CHAN}: the load delayed the loops at {len(late)} of the {len(edges)} bit "
                        f"edges between epochs {first} and {last}")
    return problems


def check_long_dumps(bench, truth, dumps, bit_phase, chan=SYNC_CHAN, min_long=LONG_DUMPS):
    """Every dump at the long length ends on a bit edge, with its epoch count at bit_phase modulo 20."""
    problems = []
    gaps = [k for k in range(1, len(dumps)) if dumps[k].epoch - dumps[k - 1].epoch != 1]
    if not gaps:
        return [f"ch{chan}: every dump is one epoch long, the coherent length never changed"] if min_long else []
    switch = dumps[gaps[0] - 1]
    long_dumps = dumps[gaps[0]:]
    bench.log.info("ch%d: length post applied at epoch %d, long dumps at epochs %s", chan, switch.epoch,
                   [d.epoch for d in long_dumps])
    previous = switch
    for dump in long_dumps:
        where = f"ch{chan} dump at epoch {dump.epoch} (sample {dump.rx_time})"
        if dump.epoch % BIT_EPOCHS != bit_phase or not truth.is_edge(dump.epoch):
            problems.append(f"{where}: {dump.epoch - previous.epoch} epochs long, ends at epoch count "
                            f"{dump.epoch % BIT_EPOCHS} modulo 20, bit edges at {truth.bit_phase}, bit_phase "
                            f"{bit_phase}")
        elif abs(dump.rx_time - truth.epoch_sample(dump.epoch)) > EDGE_SLACK:
            problems.append(f"{where}: signal bit edge at sample {truth.epoch_sample(dump.epoch)}")
        if previous is not switch and dump.epoch - previous.epoch != COH_EPOCHS:
            problems.append(f"{where}: {dump.epoch - previous.epoch} epochs after the previous dump")
        if dump.flags & 3 != DUMP_APPLIED | DUMP_LOOP:
            problems.append(f"{where}: flags {dump.flags:#x}, no loop update applied")
        previous = dump
    if len(long_dumps) - 1 < min_long:
        problems.append(f"ch{chan}: {len(long_dumps) - 1} dumps of {COH_EPOCHS} epochs, expected at least "
                        f"{min_long}")
    return problems


@cocotb.test()
@cocotb.parametrize(bit_phase=BIT_PHASES)
async def test_sync_under_loop_load(dut, bit_phase):
    """C/A bit sync while 24 loop channels hold the loops just before the sync channel's dumps after
    each bit edge: the 20-epoch dumps still end on the bit edges."""
    track, edges = sync_track(bit_phase)
    hand = track.handover
    epochs = edges[-1] + 5 + COH_EPOCHS * (LONG_DUMPS + 1)
    count = int(hand.epoch_sample + epochs * track.samples)
    truth = Truth(track, count)
    loads = load_channels(track)

    bench = Bench(dut, seed=60 + bit_phase)
    await bench.start()
    bench.load(*synthesize(track.emitter, count, seed=60 + bit_phase))
    await bench.ring(size=RING_SIZE)
    drv = bench.drv
    await drv.chan_open(SYNC_CHAN, track.cfg)
    await drv.chan_steer(SYNC_CHAN, hand.carr_fcw, hand.code_fcw, hand.slew)
    for chan, (cfg, slew) in loads.items():
        await drv.chan_open(chan, cfg)
        await drv.chan_steer(chan, cfg.carr_fcw, CODE_FCW, slew)
    bench.log.info("ch%d: %d samples, bit seed %d, bit edges at epoch count %d modulo 20, 16th transition at "
                   "epoch %s", SYNC_CHAN, count, track.emitter.seed, truth.bit_phase, edges)

    await bench.play()
    await bench.wait_sample(hand.epoch_sample + 40)
    applied = await drv.chan_reg(SYNC_CHAN, "APPLIED_EPOCH")
    assert applied == 1, f"ch{SYNC_CHAN}: STEER applied at epoch {applied}, expected 1"
    await drv.loops(SYNC_CHAN, True, track.ctrl, track.coefs)
    await start_loads(bench, loads)
    loads_on = math.ceil(bench.current_sample() / track.samples)

    synced_sample, status = await wait_bit_sync(bench, track, count)
    if synced_sample is None:
        status_problems = [f"ch{SYNC_CHAN}: no bit sync in LOOP_STATUS by the end of the samples ({status:#x})"]
        synced_sample = count
    else:
        bench.log.info("ch%d: bit sync read at sample %d, LOOP_STATUS %#x", SYNC_CHAN, synced_sample, status)
        status_problems = check_status_word(f"ch{SYNC_CHAN} at sample {synced_sample}", status, truth)
    bit_phase_seen = status >> STATUS_BIT_PHASE_SHIFT & 0x1F

    await bench.wait_play_done()
    dumps = dumps_by_channel(await bench.records()).get(SYNC_CHAN, [])
    dropped = await drv.reg("DROP_DUMP")
    assert dropped == 0, f"{dropped} dump records dropped"
    tracked = [d for d in dumps if d.epoch >= SEED_EPOCH]
    found = {"epochs": check_long_dumps(bench, truth, tracked, bit_phase_seen), "status": status_problems}
    status = await drv.chan_reg(SYNC_CHAN, "LOOP_STATUS")
    found["status"] += check_status_word(f"ch{SYNC_CHAN} at the end", status, truth)
    for chan in [SYNC_CHAN, *loads]:
        state = await drv.chan_reg(chan, "STATE")
        if not state & STATE_LOOP:
            found["status"].append(f"ch{chan}: STATE {state:#x}, not in loop mode at the end")
    synced_epoch = int(synced_sample / track.samples)
    found["load"] = check_load_timing(bench, truth, dumps, loads_on + BIT_EPOCHS, synced_epoch - 2)

    for kind, problems in found.items():
        bench.log.info("%s: %d problems", kind, len(problems))
    check([p for kind in found.values() for p in kind], cocotb.log, shown=12)


def overload_tracks(bit_phase, channels):
    emitter = signal_emitter()
    chans = OVERLOAD_CHANS + OVERLOAD_EXTRA_CHANS
    errors = OVERLOAD_ERRORS + OVERLOAD_EXTRA_ERRORS
    tracks = [loop_track(chan, emitter, *error) for chan, error in zip(chans[:channels], errors[:channels])]
    return tracks, place_bits(tracks[0], bit_phase)


async def watch_sync(bench, tracks, truths, last_sample):
    """Poll LOOP_STATUS of every channel once per epoch and drain the ring. Returns the sample and status
    word of each channel's first read with bit sync, the records and the problems seen."""
    drv = bench.drv
    step = int(tracks[0].samples)
    synced = {}
    problems = []
    flagged = set()
    records = []
    sample = bench.current_sample()
    while sample + step < last_sample:
        sample += step
        await bench.wait_sample(sample)
        for track in tracks:
            chan = track.chan
            status = await drv.chan_reg(chan, "LOOP_STATUS")
            phase = status >> STATUS_BIT_PHASE_SHIFT & 0x1F
            where = f"ch{chan} at sample {sample}"
            if chan in synced:
                first = synced[chan][1] >> STATUS_BIT_PHASE_SHIFT & 0x1F
                if (not status & STATUS_BIT_SYNC or phase != first) and chan not in flagged:
                    flagged.add(chan)
                    problems.append(f"{where}: LOOP_STATUS {status:#x}, bit sync at phase {first} lost or moved")
            elif status & STATUS_BIT_SYNC:
                synced[chan] = sample, status
                problems += check_status_word(where, status, truths[chan])
            elif phase and chan not in flagged:
                # LOOPS cleared the status, and only bit sync writes a phase
                flagged.add(chan)
                problems.append(f"{where}: LOOP_STATUS {status:#x}, bit phase {phase} without bit sync")
        records += await bench.records()
    return synced, records, problems


def check_overload(bench, tracks, dumps, first, last):
    """While every channel dumps each epoch, the updates that land at epochs first to last - 1 were posted
    between the epoch samples of first - 1 and last - 1, and no dump in that time is a seed."""
    window = [d for t in tracks for d in dumps.get(t.chan, []) if first - 1 <= d.epoch < last]
    start = min(d.rx_time for d in window if d.epoch == first - 1)
    end = max(d.rx_time for d in window if d.epoch == last - 1)
    posts = (end - start + 1) * bench.spacing // POST_SPACING + 1
    landed = [d for d in window if d.epoch >= first]
    bare = {t.chan: sum(1 for d in landed if d.chan == t.chan and not d.flags & DUMP_APPLIED) for t in tracks}
    updated = len(landed) - sum(bare.values())
    cycles = (end - start + 1) * bench.spacing
    bench.log.info("dumps without an update at epochs %d to %d: %s, %d of %d; %d updates in %d cycles, one per "
                   "%.1f, at most %d", first, last - 1, bare, sum(bare.values()), len(landed), updated, cycles,
                   cycles / updated, posts)
    if updated > posts:
        return [f"{updated} of the {len(landed)} dumps at epochs {first} to {last - 1} carry an update, one per "
                f"{cycles / updated:.1f} cycles, expected at most {posts} posts in the {cycles} cycles from epoch "
                f"{first - 1}"]
    return []


@cocotb.test()
@cocotb.parametrize((("bit_phase", "channels"), OVERLOAD_CASES))
async def test_sync_under_overload(dut, bit_phase, channels):
    """C/A bit sync on twelve or fourteen loop channels that track one signal and overload the loops: every
    channel that reports bit sync reports the signal's bit phase, and its 20-epoch dumps end on the bit
    edges."""
    tracks, edges = overload_tracks(bit_phase, channels)
    samples = tracks[0].samples
    start = tracks[0].handover.epoch_sample
    epochs = edges[-1] + 5 + COH_EPOCHS * (LONG_DUMPS + 1)
    count = int(start + epochs * samples)
    truths = {t.chan: Truth(t, count) for t in tracks}

    bench = Bench(dut, seed=70 + bit_phase)
    await bench.start()
    bench.load(*synthesize(tracks[0].emitter, count, seed=70 + bit_phase))
    await bench.ring(size=RING_SIZE)
    drv = bench.drv
    for track in tracks:
        hand = track.handover
        await drv.chan_open(track.chan, track.cfg)
        await drv.chan_steer(track.chan, hand.carr_fcw, hand.code_fcw, hand.slew)
    phases = {chan: truth.bit_phase for chan, truth in truths.items()}
    bench.log.info("%d samples, bit seed %d, bit edges at epoch count %s modulo 20, 16th transition at epoch %s",
                   count, tracks[0].emitter.seed, phases, edges)

    # loops on once the STEERs have landed at epoch 1
    await bench.play()
    await bench.wait_sample(start + 40)
    for track in tracks:
        applied = await drv.chan_reg(track.chan, "APPLIED_EPOCH")
        assert applied == 1, f"ch{track.chan}: STEER applied at epoch {applied}, expected 1"
    for track in tracks:
        await drv.loops(track.chan, True, track.ctrl, track.coefs)
    bench.log.info("loop mode on every channel by sample %d", bench.current_sample())

    synced, records, status_problems = await watch_sync(bench, tracks, truths, count)
    await bench.wait_play_done()
    records += await bench.records()
    dropped = await drv.reg("DROP_DUMP")
    assert dropped == 0, f"{dropped} dump records dropped"
    dumps = dumps_by_channel(records)
    lost = [d for chan_dumps in dumps.values() for d in chan_dumps if d.lost]
    assert not lost, f"{len(lost)} dump records lost, first ch{lost[0].chan} at epoch {lost[0].epoch}"

    # each channel at the end
    found = {"status": status_problems, "epochs": [], "load": []}
    switches = []
    for track in tracks:
        chan = track.chan
        truth = truths[chan]
        tracked = [d for d in dumps.get(chan, []) if d.epoch >= SEED_EPOCH]
        state = await drv.chan_reg(chan, "STATE")
        status = await drv.chan_reg(chan, "LOOP_STATUS")
        if not state & STATE_LOOP:
            found["status"].append(f"ch{chan}: STATE {state:#x}, not in loop mode at the end")
        if chan not in synced and status & STATUS_BIT_SYNC:
            synced[chan] = count, status
        gaps = [k for k in range(1, len(tracked)) if tracked[k].epoch - tracked[k - 1].epoch != 1]
        long_dumps = [tracked[k].epoch for k in gaps]
        if gaps:
            switches.append(tracked[gaps[0] - 1].epoch)
        if chan in synced:
            sample, seen = synced[chan]
            min_long = max(0, int((count - sample) / samples) // COH_EPOCHS - 2)
            found["epochs"] += check_long_dumps(bench, truth, tracked, seen >> STATUS_BIT_PHASE_SHIFT & 0x1F,
                                                chan=chan, min_long=min_long)
            found["status"] += check_status_word(f"ch{chan} at the end", status, truth)
        else:
            if long_dumps:
                found["epochs"].append(f"ch{chan}: dumps longer than one epoch at epochs {long_dumps[:4]} "
                                       "without bit sync")
            if status >> STATUS_BIT_PHASE_SHIFT & 0x1F:
                found["status"].append(f"ch{chan} at the end: LOOP_STATUS {status:#x}, bit phase without bit sync")

    bench.log.info("%d of %d channels in bit sync: %s", len(synced), len(tracks),
                   {chan: int(sample / samples) for chan, (sample, _) in sorted(synced.items())})
    if len(synced) < MIN_SYNCED:
        found["status"].append(f"{len(synced)} of {len(tracks)} channels in bit sync by the end, expected at "
                               f"least {MIN_SYNCED}")
    last = min(switches) if switches else max(d.epoch for d in dumps[tracks[0].chan])
    found["load"] = check_overload(bench, tracks, dumps, SEED_EPOCH + 2, last)

    for kind, problems in found.items():
        bench.log.info("%s: %d problems", kind, len(problems))
    check([p for kind in found.values() for p in kind], cocotb.log, shown=12)
