import math

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

import cph_loopcoef
from cph_bench import Bench, check, dumps_by_channel
from cph_codes import SIG_CA, SIG_L5
from cph_driver import CHAN_BASE, CHAN_REG, CHAN_STRIDE, HANDSHAKE_CYCLES
from test_coherent import (STATUS_BIT_PHASE_SHIFT, STATUS_BIT_SYNC, Truth, check_status_word, sync_edges,
                           wait_bit_sync)
from test_track import (DUMP_APPLIED, DUMP_LOOP, STATE_LOOP, STATE_PENDING, STATUS_PHASE_LOCK, STATUS_SEC_SYNC,
                        Track)
from track_signal import AID_RATIO, FCW_SCALE, Emitter, ca_config, first_epoch, l5_config, loop_words

CODE_FCW = 0x4178_D4FE
SIGNAL_CHIPS = 31
LOAD_CHIPS = 620
PRN = 7
DOPPLER = 0.0011
DELAY = 13.37

# sample levels in LSB, at most one signal on a band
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


def synthesize(emitters, count, seed):
    rng = np.random.default_rng(seed)
    noise = NOISE * (rng.standard_normal((count, 3)) + 1j * rng.standard_normal((count, 3)))
    for emitter in emitters:
        noise[:, emitter.cfg.band] += AMPLITUDE * emitter.baseband(count)
    samples_i = np.clip(np.floor(noise.real + 0.5), -8, 7).astype(np.int8)
    samples_q = np.clip(np.floor(noise.imag + 0.5), -8, 7).astype(np.int8)
    return samples_i, samples_q


async def start_loads(bench, loads, coefs=LOAD_COEFS):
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
        await drv.loops(chan, True, LOAD_CTRL, coefs)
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
    bench.load(*synthesize([track.emitter], count, seed=60 + bit_phase))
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


# L5 secondary sync under load

L5_CHANS = (33, 34, 35)
L5_PRNS = (1, 2, 1)
L5_CHIPS = 27
L5_SHORT_LEN = 22
L5_DELAY = 5.1
SYMBOL_EPOCHS = 10
SEC_EPOCHS = 20

# secondary phase (epoch count modulo 20 of index 0) and coherent length of each L5 channel, one run a
# row. Every phase gives the index from OPEN and the signal's index different prompt signs at epochs 62
# and 63, so the dumps show where the found phase lands.
L5_RUNS = (((4, 20), (9, 10), (15, 20)), ((6, 10), (14, 20), (18, 10)))

# The loops take a dump about every 90 cycles, and 12 cycles more at the end of a C/N0 block, which is
# faster than the 102 cycles of Hardware tracking loops, Dump processing. The chain is timed for the 90.
# The loads dump at epochs 0 to 3 of every 20 of the L5 channels, whose epochs come 90 cycles apart. The
# first group keeps the loops busy until shortly before the L5 channels dump again, and each later
# group with the three L5 dumps is nine dumps, about one epoch of work. Every L5 dump of epochs 0 to 3
# is then taken before the channel's next dump but posted after that dump's visit, so the posts formed
# at epochs 0 to 2 land two epochs later. That of epoch 3 is replaced by the post of epoch 4. Groups are
# (loads, lead in samples before the first L5 channel's epoch).
SAMPLE_CYCLES = 9
EPOCH_CYCLES = 816
STAGGER_SAMPLES = 10
CHAIN = ((9, 5), (6, 2), (6, 2), (6, 2))
CHAIN_EPOCH = 800
L5_CODE_FCW = round(L5_CHIPS * SAMPLE_CYCLES / EPOCH_CYCLES * FCW_SCALE)
L5_LOAD_CHIPS = SEC_EPOCHS * L5_CHIPS
L5_LOAD_COEFS = [0] * 6 + [0x0006_0000, L5_CODE_FCW]

# A post shows in STATE about 92 cycles after its dump could first be taken (T + 7 + s). One that shows
# sooner came from an earlier dump.
POST_CYCLES = 80

# NH20 sync comes 20 dumps after the seed, at epoch 61, and the long length at the 75th multiple of 20
# passed in lock. Both are formed at epochs 0 to 2 of a chain.
L5_SEED_EPOCH = 41
PHASE_WINDOW = (57, 72)
LOCK_PERIODS = 75
LENGTH_WINDOW = ((LOCK_PERIODS - 1) * SEC_EPOCHS - 2, (LOCK_PERIODS + 1) * SEC_EPOCHS + 5)
L5_LONG_DUMPS = 3
L5_EPOCHS = 1665
L5_RING_SIZE = 8192

STATUS_PILOT_INV = 1 << 26

# a long dump's prompt lies within this share of the span times the one-epoch prompt from its
# coherent value
LONG_SPREAD = 0.2


def l5_tracks(run):
    """The L5 channels of a run, one on each band, each dumping STAGGER_SAMPLES after the one before."""
    rate = L5_CODE_FCW / FCW_SCALE
    tracks = []
    for k, (chan, prn, (phase, coh)) in enumerate(zip(L5_CHANS, L5_PRNS, L5_RUNS[run])):
        cfg = l5_config(prn, L5_CHIPS, L5_SHORT_LEN, L5_CODE_FCW, int(round(DOPPLER * FCW_SCALE)), band=k)
        code_fcw = L5_CODE_FCW - int(round(AID_RATIO[SIG_L5] * DOPPLER * FCW_SCALE))
        delay = L5_DELAY + (len(L5_CHANS) - 1 - k) * STAGGER_SAMPLES * rate
        emitter = Emitter(cfg, code_fcw, delay, DOPPLER, symbol_epochs=SYMBOL_EPOCHS, seed=70 + 3 * run + k)
        track = Track(chan, cfg, emitter, phase_error=PHASE_ERROR, code_error=CODE_ERROR)
        error = int(round(FREQ_ERROR / cph_loopcoef.SAMPLE_RATE * FCW_SCALE))
        track.handover.carr_fcw = (track.handover.carr_fcw + error) & 0xFFFF_FFFF
        track.coefs = loop_words(SIG_L5, coh * track.samples, PLL_BT, FLL_BT, DLL_BT, base=L5_CODE_FCW)[1]
        track.ctrl = cph_loopcoef.ctrl_word(sig=SIG_L5, sync=True, coh_ms=coh, sum_shift=2, block_shift=4,
                                            smooth_shift=2, dll_shift=cph_loopcoef.dll_shift(DLL_BT, 1.0))
        emitter.sec_offset = (-phase - Truth(track, 2).shift) % SEC_EPOCHS
        tracks.append(track)
    return tracks


def chain_loads(track):
    """Configs and slews of the load groups, whose epochs come their lead ahead of the given channel's
    epochs 0 to 3 of every 20."""
    emitter = track.emitter
    rate = emitter.code_fcw / FCW_SCALE + AID_RATIO[SIG_L5] * emitter.doppler
    shift = Truth(track, 2).shift
    loads = {}
    for step, (size, lead) in enumerate(CHAIN):
        start = (L5_CHIPS * (CHAIN_EPOCH + step + shift) - emitter.delay) / rate - lead
        slew = -start * L5_CODE_FCW / FCW_SCALE % L5_LOAD_CHIPS
        for chan in range(len(loads), len(loads) + size):
            cfg = ca_config(1 + (chan + PRN) % 32, L5_LOAD_CHIPS, L5_CODE_FCW, int(round(DOPPLER * FCW_SCALE)))
            cfg.rec_en = False
            loads[chan] = (cfg, slew)
    return loads


async def poll_pending(bench, chans, first_cycle, last_cycle):
    """Back-to-back STATE reads of the channels in turn over the cycles given: (setup cycle, channel,
    update pending) of every read."""
    dut = bench.dut
    await bench.drv.wait_cycle(first_cycle)
    await bench.apb.wait()
    await RisingEdge(dut.clk)
    dut.s_apb_pwrite.value = 0
    reads = []
    while bench.now() < last_cycle:
        for chan in chans:
            dut.s_apb_paddr.value = CHAN_BASE + CHAN_STRIDE * chan + CHAN_REG["STATE"]
            dut.s_apb_psel.value = 1
            dut.s_apb_penable.value = 0
            await FallingEdge(dut.clk)
            setup = bench.now()
            await RisingEdge(dut.clk)
            dut.s_apb_penable.value = 1
            for _ in range(HANDSHAKE_CYCLES):
                await FallingEdge(dut.clk)
                if int(dut.s_apb_pready.value):
                    break
            else:
                raise AssertionError(f"no pready for the STATE read of ch{chan}")
            reads.append((setup, chan, int(dut.s_apb_prdata.value) >> 2 & 1))
            await RisingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    return reads


def late_landings(bench, chan, dumps, reads):
    """Landing epochs whose post was formed two or more epochs before them, and the arrival of the
    next post after each landing in cycles from T + 7 + s of that epoch. A post that arrives after the
    landing visit and too soon for the landing epoch's own dump was formed from an earlier dump, and
    the posts arrive in the order of their dumps."""
    slot = chan % 9
    strobes = [(bench.strobe_cycle(d.rx_time), d) for d in dumps]
    own = [(cycle, pending) for cycle, ch, pending in reads if ch == chan]
    late, arrivals = set(), []
    k = 0
    for (before, was), (after, now) in zip(own, own[1:]):
        if was or not now or after - before > 4 * len(L5_CHANS):
            continue
        while k + 1 < len(strobes) and strobes[k + 1][0] + 1 + slot < before:
            k += 1
        strobe, dump = strobes[k]
        if strobe + 1 + slot >= before or not dump.flags & DUMP_APPLIED:
            continue
        arrivals.append((dump.epoch, after - (strobe + 7 + slot)))
        if after - (strobe + 7 + slot) < POST_CYCLES:
            late.add(dump.epoch)
    return late, arrivals


class SecTruth:
    """Secondary index and data symbol of a channel's epochs, from the signal."""

    def __init__(self, track, truth):
        self.cfg = track.cfg
        self.truth = truth

    def index(self, epoch):
        return (self.truth.signal_epoch(epoch) + self.truth.sec_offset) % SEC_EPOCHS

    def symbol(self, epoch):
        return self.truth.bits[(self.truth.signal_epoch(epoch) + self.truth.sec_offset) // SYMBOL_EPOCHS]

    def signs(self, epoch, local, polarity):
        """Signs of the turned pilot prompt and of the data prompt I of an epoch wiped with index local."""
        true = self.index(epoch)
        pilot = (self.cfg.nh_pilot >> local ^ self.cfg.nh_pilot >> true) & 1
        data = (self.cfg.nh_data >> local ^ self.cfg.nh_data >> true) & 1
        return polarity * (1 - 2 * pilot), polarity * self.symbol(epoch) * (1 - 2 * data)


def prompt_signs(dump):
    return int(np.sign(dump.sums[4][1])), int(np.sign(dump.sums[1][0]))


def check_sec_index(chan, sec, dumps, polarity):
    """One-epoch dumps wiped with the index from OPEN up to one landing epoch and with the signal's
    index after it. Returns the problems and the landing epochs that fit the prompt signs."""
    fits_open = [prompt_signs(d) == sec.signs(d.epoch - 1, (d.epoch - 1) % SEC_EPOCHS, polarity) for d in dumps]
    fits_true = [prompt_signs(d) == sec.signs(d.epoch - 1, sec.index(d.epoch - 1), polarity) for d in dumps]
    landings = [dumps[k].epoch for k in range(len(dumps)) if all(fits_open[:k + 1]) and all(fits_true[k + 1:])]
    if landings:
        return [], landings
    problems = []
    last_open = max([k for k in range(len(dumps)) if all(fits_open[:k + 1])], default=-1)
    for dump, fit in list(zip(dumps, fits_true))[last_open + 1:]:
        if fit:
            continue
        seen = prompt_signs(dump)
        local = [j for j in range(SEC_EPOCHS) if sec.signs(dump.epoch - 1, j, polarity) == seen]
        problems.append(f"ch{chan} dump at epoch {dump.epoch}: prompt signs {seen} (pilot, data) fit index "
                        f"{local} of epoch {dump.epoch - 1}, signal index {sec.index(dump.epoch - 1)}")
    return problems or [f"ch{chan}: no single change of the index fits the one-epoch dumps"], []


def check_l5_long(chan, sec, dumps, coh, polarity, switch):
    """Dumps at the long length: on index 0 of the length, with the coherent pilot and data prompts of
    the signal's index."""
    problems = []
    one_epoch = [d for d in dumps if d.epoch <= switch.epoch][-100:]
    pilot_ref = np.mean([abs(d.sums[4][1]) for d in one_epoch])
    data_ref = np.mean([abs(d.sums[1][0]) for d in one_epoch])
    previous = switch
    expected = switch.epoch + coh - sec.index(switch.epoch) % coh
    long_dumps = [d for d in dumps if d.epoch > switch.epoch]
    for dump in long_dumps:
        where = f"ch{chan} dump at epoch {dump.epoch}"
        span = dump.epoch - previous.epoch
        if dump.epoch != expected:
            problems.append(f"{where}: expected at epoch {expected} (index {sec.index(expected)}), index "
                            f"{sec.index(dump.epoch)} with length {coh}")
        if dump.flags & 3 != DUMP_APPLIED | DUMP_LOOP:
            problems.append(f"{where}: flags {dump.flags:#x}, no loop update applied")
        symbols = sum(sec.symbol(c) for c in range(previous.epoch, dump.epoch))
        pilot = polarity * dump.sums[4][1]
        data = polarity * dump.sums[1][0]
        if abs(pilot - span * pilot_ref) > LONG_SPREAD * span * pilot_ref:
            problems.append(f"{where}: turned pilot prompt {pilot} over {span} epochs, one epoch {pilot_ref:.0f}")
        if abs(data - symbols * data_ref) > LONG_SPREAD * span * data_ref:
            problems.append(f"{where}: data prompt I {data} over {span} epochs with symbols adding to "
                            f"{symbols:+.0f}, one epoch {data_ref:.0f}")
        previous = dump
        expected = dump.epoch + coh
    if len(long_dumps) - 1 < L5_LONG_DUMPS:
        problems.append(f"ch{chan}: {len(long_dumps) - 1} dumps of {coh} epochs, expected at least {L5_LONG_DUMPS}")
    return problems


@cocotb.test()
@cocotb.parametrize(run=range(len(L5_RUNS)))
async def test_l5_sync_under_loop_load(dut, run):
    """L5 NH20 sync of three loop channels while 27 loop channels hold the loops at four epochs of every
    20: the secondary phase and the long length land two epochs after the dumps they were formed from,
    every dump is wiped with the signal's index and the long dumps start on index 0 of the length."""
    tracks = l5_tracks(run)
    lead = tracks[0]
    count = int(lead.handover.epoch_sample + L5_EPOCHS * lead.samples)
    truths = [Truth(track, count) for track in tracks]
    assert len({truth.shift for truth in truths}) == 1, "the L5 channels count their epochs apart"
    secs = [SecTruth(track, truth) for track, truth in zip(tracks, truths)]
    loads = chain_loads(lead)

    bench = Bench(dut, seed=80 + run)
    await bench.start()
    bench.load(*synthesize([track.emitter for track in tracks], count, seed=80 + run))
    await bench.ring(size=L5_RING_SIZE)
    drv = bench.drv
    for track in tracks:
        await drv.chan_open(track.chan, track.cfg)
        await drv.chan_steer(track.chan, track.handover.carr_fcw, track.handover.code_fcw, track.handover.slew)
    for chan, (cfg, slew) in loads.items():
        await drv.chan_open(chan, cfg)
        await drv.chan_steer(chan, cfg.carr_fcw, L5_CODE_FCW, slew)
    for track, (phase, coh) in zip(tracks, L5_RUNS[run]):
        bench.log.info("ch%d: band %d, %d samples, %.2f per epoch, index 0 at epoch count %d modulo 20, "
                       "%d epochs after sync", track.chan, track.cfg.band, count, track.samples, phase, coh)

    # handover, then the loads, then LOOPS between the last channel's epoch 40 and the first one's 41
    await bench.play()
    await bench.wait_sample(lead.handover.epoch_sample + 40)
    for track in tracks:
        applied = await drv.chan_reg(track.chan, "APPLIED_EPOCH")
        assert applied == 1, f"ch{track.chan}: STEER applied at epoch {applied}, expected 1"
    await start_loads(bench, loads, L5_LOAD_COEFS)
    await bench.wait_sample(truths[-1].epoch_sample(L5_SEED_EPOCH - 1) + 2)
    for track in tracks:
        await drv.loops(track.chan, True, track.ctrl, track.coefs)
    for track in tracks:
        epoch = await drv.chan_reg(track.chan, "EPOCH")
        assert epoch == L5_SEED_EPOCH - 1, f"ch{track.chan}: LOOPS at epoch {epoch}, expected {L5_SEED_EPOCH - 1}"

    # phase lock, read once an epoch
    locks = {}
    for epoch in range(L5_SEED_EPOCH, PHASE_WINDOW[0]):
        await bench.wait_sample(truths[0].epoch_sample(epoch) + 30)
        for track in tracks:
            status = await drv.chan_reg(track.chan, "LOOP_STATUS")
            if track.chan not in locks and status & STATUS_PHASE_LOCK:
                locks[track.chan] = await drv.chan_reg(track.chan, "EPOCH")
    bench.log.info("phase lock read at epochs %s", locks)

    def window_cycles(first, last):
        return bench.strobe_cycle(truths[0].epoch_sample(first)), bench.strobe_cycle(truths[0].epoch_sample(last))

    reads = await poll_pending(bench, L5_CHANS, *window_cycles(*PHASE_WINDOW))
    first_lock = min(locks.values(), default=L5_SEED_EPOCH)
    last_lock = max(locks.values(), default=L5_SEED_EPOCH)
    length_window = (first_lock + LENGTH_WINDOW[0], last_lock + LENGTH_WINDOW[1])
    reads += await poll_pending(bench, L5_CHANS, *window_cycles(*length_window))

    await bench.wait_play_done()
    records = dumps_by_channel(await bench.records())
    dropped = await drv.reg("DROP_DUMP")
    assert dropped == 0, f"{dropped} dump records dropped"

    found = {"index": [], "long": [], "load": [], "status": []}
    for track, sec, (_, coh) in zip(tracks, secs, L5_RUNS[run]):
        chan = track.chan
        status = await drv.chan_reg(chan, "LOOP_STATUS")
        state = await drv.chan_reg(chan, "STATE")
        polarity = -1 if status & STATUS_PILOT_INV else 1
        bench.log.info("ch%d: LOOP_STATUS %#x at the end", chan, status)
        if status & (STATUS_PHASE_LOCK | STATUS_SEC_SYNC) != STATUS_PHASE_LOCK | STATUS_SEC_SYNC:
            found["status"].append(f"ch{chan}: LOOP_STATUS {status:#x} at the end, phase lock or secondary sync "
                                   "missing")
        if not state & STATE_LOOP:
            found["status"].append(f"ch{chan}: STATE {state:#x}, not in loop mode at the end")

        dumps = [d for d in records.get(chan, []) if d.epoch >= 2]
        gaps = [k for k in range(1, len(dumps)) if dumps[k].epoch - dumps[k - 1].epoch != 1]
        if not gaps:
            found["long"].append(f"ch{chan}: every dump is one epoch long, the coherent length never changed")
            continue
        switch = dumps[gaps[0] - 1]
        problems, landings = check_sec_index(chan, sec, dumps[:gaps[0]], polarity)
        found["index"] += problems
        for dump in dumps:
            if dump.epoch in landings and dump.flags & 3 != DUMP_APPLIED | DUMP_LOOP:
                found["index"].append(f"ch{chan} epoch {dump.epoch}: index changed with flags {dump.flags:#x}, "
                                      "no loop update applied")
        found["long"] += check_l5_long(chan, sec, dumps, coh, polarity, switch)

        # where the phase and the length landed, and whether they landed late
        late, arrivals = late_landings(bench, chan, dumps, reads)
        window = [a for a in arrivals if a[0] < length_window[0]]
        bench.log.info("ch%d: index changed at epoch %s, length at epoch %d, first long dump at %d; post "
                       "arrivals after the landings of epochs %d to %d in cycles from T + 7 + s: %s", chan,
                       landings, switch.epoch, dumps[gaps[0]].epoch, PHASE_WINDOW[0], PHASE_WINDOW[1], window)
        for epoch in landings:
            if epoch not in late:
                found["load"].append(f"ch{chan}: index change at epoch {epoch} not shown to land two or more "
                                     "epochs after its dump")
        if switch.epoch not in late:
            found["load"].append(f"ch{chan}: length change at epoch {switch.epoch} not shown to land two or more "
                                 "epochs after its dump")
        if switch.flags & 3 != DUMP_APPLIED | DUMP_LOOP:
            found["long"].append(f"ch{chan} epoch {switch.epoch}: flags {switch.flags:#x}, no loop update applied")
        lock = locks.get(chan)
        if lock is None:
            found["status"].append(f"ch{chan}: no phase lock by epoch {PHASE_WINDOW[0]}")
        elif not (LOCK_PERIODS - 1) * SEC_EPOCHS <= switch.epoch - lock <= (LOCK_PERIODS + 1) * SEC_EPOCHS + 3:
            found["long"].append(f"ch{chan}: length applied at epoch {switch.epoch}, {switch.epoch - lock} epochs "
                                 f"after phase lock at {lock}")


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
    bench.load(*synthesize([tracks[0].emitter], count, seed=70 + bit_phase))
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
