import math

import cocotb
import numpy as np

import cph_loopcoef
import cph_records
from cph_bench import Bench, check, dumps_by_channel
from cph_cases import ca
from cph_driver import OP_LOOPS
from cph_synth import random_samples

# longest loop work per dump, from a take to the next take (a dump that ends a C/N0 block)
LOOP_WORK = 102
# longest wait of a loop read for record reads, 36 records of eight cycles
RECORD_WAIT = 36 * 8
# event queueing, post to pending register, two status reads
SLACK = 30
# longest wait of a loop read for the mailbox port
PORT_WAIT = 8
WATCHDOG_CYCLES = 400_000


def short_ca(prn, band, code_len, code_fcw, rec_en=False):
    cfg = ca(prn, band, code_fcw=code_fcw, rec_en=rec_en)
    cfg.code_len = code_len
    return cfg


def epoch_samples(cfg):
    samples, rest = divmod(cfg.code_len << 32, cfg.code_fcw)
    assert rest == 0, f"code length {cfg.code_len} at FCW {cfg.code_fcw:#x} has no whole epoch"
    return samples


async def start(dut, seed, loop_cfgs, host_cfgs, cycles, ring_size=1024):
    """Open the host channels, open the loop channels and hand them to the loops, then play."""
    bench = Bench(dut, seed=seed, watchdog_cycles=WATCHDOG_CYCLES)
    await bench.start()
    samples_i, samples_q = random_samples(cycles // bench.spacing + 200, seed=seed)
    bench.load(samples_i, samples_q)
    await bench.ring(size=ring_size)
    for chan, cfg in host_cfgs.items():
        await bench.drv.chan_open(chan, cfg)

    # 1 ms gains move the FCWs of these short epochs by parts in 1e6 at most
    ctrl, coefs = cph_loopcoef.loops(15.0, 5.0, 1.0)
    for chan, cfg in loop_cfgs.items():
        await bench.drv.chan_open(chan, cfg)
        coefs[7] = cfg.code_fcw
        await bench.drv.loops(chan, True, ctrl, coefs)
    await bench.play()
    return bench


async def watch_updates(bench, periods, bound, until, opened=None):
    """Poll EPOCH and APPLIED_EPOCH of the loop channels up to cycle `until`. With every dump
    posted within `bound` cycles, or a newer dump of the same channel posted in its place, a
    channel lags its own epoch count by at most ceil(bound / period) - 1 epochs once that many
    loop-mode dumps lie behind it. `opened` gives the OPEN cycle of channels opened during play."""
    opened = opened or {}
    drv = bench.drv
    allowed = {chan: max(math.ceil(bound / period) - 1, 0) for chan, period in periods.items()}
    worst = dict.fromkeys(periods, 0)
    updates = {chan: set() for chan in periods}
    late = {chan: [] for chan in periods}
    epochs = dict.fromkeys(periods, 0)
    while bench.now() < until:
        for chan in periods:
            # epoch first, so that a read pair never shows more lag than there was
            epoch = await drv.chan_reg(chan, "EPOCH")
            applied = await drv.chan_reg(chan, "APPLIED_EPOCH")
            epochs[chan] = epoch
            updates[chan].add(applied)
            if epoch < allowed[chan] + 2:
                continue
            worst[chan] = max(worst[chan], epoch - applied)
            if epoch - applied > allowed[chan]:
                if not late[chan]:
                    bench.log.error("ch%d: EPOCH %d and APPLIED_EPOCH %d in cycle %d", chan, epoch, applied,
                                    bench.now())
                late[chan].append((bench.now(), epoch, applied))

    problems = []
    for chan, period in periods.items():
        bench.log.info("ch%d: epoch %d (%d cycles each), %d applied epochs seen, up to %d epochs behind, "
                       "limit %d", chan, epochs[chan], period, len(updates[chan] - {0}), worst[chan],
                       allowed[chan])
        if late[chan]:
            cycle, epoch, applied = late[chan][0]
            problems.append(f"ch{chan}: EPOCH {epoch} and APPLIED_EPOCH {applied} in cycle {cycle}, more "
                            f"than {allowed[chan]} epochs behind ({len(late[chan])} such reads)")
        # the channel itself must keep dumping
        expected = (until - max(bench.first_strobe, opened.get(chan, 0))) // period
        if epochs[chan] < expected - 1:
            problems.append(f"ch{chan}: EPOCH {epochs[chan]} at the end, expected about {expected}")
    return problems


async def run_loops(dut, seed, loop_cfgs, host_cfgs, epochs, bound, ring_size=1024):
    """Play until the slowest loop channel has made the given epochs and check its updates."""
    cycles = epochs * max(epoch_samples(cfg) for cfg in loop_cfgs.values()) * 9 + 200
    bench = await start(dut, seed, loop_cfgs, host_cfgs, cycles, ring_size)
    periods = {chan: epoch_samples(cfg) * bench.spacing for chan, cfg in loop_cfgs.items()}
    problems = await watch_updates(bench, periods, bound, bench.first_strobe + cycles)
    return bench, problems


@cocotb.test()
async def test_loops_one_fast_channel(dut):
    """A loop channel with an epoch every 36 cycles and three slow loop channels all keep getting updates."""
    loop_cfgs = {0: short_ca(1, 0, 2, 0x8000_0000)}
    for chan, band in ((9, 0), (18, 1), (27, 2)):
        loop_cfgs[chan] = short_ca(2 + chan // 9, band, 100, 0x4000_0000)
    bound = (len(loop_cfgs) + 1) * LOOP_WORK + SLACK
    _, problems = await run_loops(dut, 71, loop_cfgs, {}, 8, bound)
    check(problems, cocotb.log)


@cocotb.test()
async def test_loops_eight_short_epochs(dut):
    """Eight loop channels, two per engine, each with an epoch every 288 cycles, all keep their updates."""
    loop_cfgs = {}
    for engine in range(4):
        for slot in (0, 1):
            chan = 9 * engine + slot
            loop_cfgs[chan] = short_ca(1 + chan % 32, engine % 3, 8, 0x4000_0000)
    bound = (len(loop_cfgs) + 1) * LOOP_WORK + SLACK
    _, problems = await run_loops(dut, 72, loop_cfgs, {}, 60, bound)
    check(problems, cocotb.log)


@cocotb.test()
async def test_loops_under_record_load(dut):
    """Four loop channels keep one update per dump while three host channels keep the record port busy."""
    loop_cfgs = {9 * engine: short_ca(1 + engine, engine % 3, 70, 0x4000_0000) for engine in range(4)}
    # a record every 18 cycles from each, against one every eight cycles through the port
    host_cfgs = {9 * engine + 1: short_ca(10 + engine, engine, 1, 0x8000_0000, rec_en=True) for engine in range(3)}
    bound = (len(loop_cfgs) + 1) * (LOOP_WORK + RECORD_WAIT) + SLACK
    bench, problems = await run_loops(dut, 73, loop_cfgs, host_cfgs, 8, bound, ring_size=4096)

    # a full ring drops records without a read, which frees the port
    written = await bench.drv.reg("RING_WR")
    dropped = await bench.drv.reg("DROP_DUMP")
    bench.log.info("%d dump records written, %d dropped", written, dropped)
    if dropped:
        problems.append(f"{dropped} dump records dropped, the ring must take the whole load")
    check(problems, cocotb.log)


def loop_mode_at(bench, chan, switches, sample):
    """Loop mode seen by the channel's visit of a sample, from (cycle, enable) pairs of its LOOPS commands."""
    mode = False
    for cycle, enable in switches:
        if bench.sample_seeing(cycle, chan) <= sample:
            mode = enable
    return mode


def check_loop_records(bench, records, switches):
    """Dump records of each channel follow on without gaps or losses, and by every dump the loops have
    applied no more updates than the channel had loop dumps before it."""
    problems = []
    for chan, dumps in dumps_by_channel(records).items():
        epochs = [d.epoch for d in dumps]
        if epochs != list(range(epochs[0], epochs[0] + len(epochs))):
            problems.append(f"ch{chan}: dump records do not follow on, epochs {epochs[:4]} ... {epochs[-4:]}")
        lost = [d.epoch for d in dumps if d.lost]
        if lost:
            problems.append(f"ch{chan}: dump records at epochs {lost[:8]} carry the lost flag")
        loop_dumps = 0
        updates = 0
        for dump in dumps:
            if dump.applied and dump.loop:
                updates += 1
                if updates > loop_dumps:
                    problems.append(f"ch{chan}: loop update {updates} applied at epoch {dump.epoch} after only "
                                    f"{loop_dumps} loop dumps")
                    break
            if loop_mode_at(bench, chan, switches.get(chan, ()), dump.rx_time):
                loop_dumps += 1
        bench.log.info("ch%d: %d dump records, %d loop dumps, %d loop updates", chan, len(dumps), loop_dumps,
                       updates)
    return problems


async def wait_epoch(drv, chan, after):
    while await drv.chan_reg(chan, "EPOCH") <= after:
        pass


@cocotb.test()
async def test_loops_off_on_while_queued(dut):
    """Loop channels turned off and on while their dumps wait for the loops are queued once and keep their
    updates."""
    period_samples = 32
    loop_cfgs = {chan: short_ca(1 + chan % 32, (chan // 9) % 3, 8, 0x4000_0000, rec_en=chan % 9 < 2)
                 for chan in range(36)}
    cycles = 30_000
    bench = await start(dut, 74, loop_cfgs, {}, cycles, ring_size=2048)
    drv = bench.drv
    period = period_samples * bench.spacing
    assert all(epoch_samples(cfg) == period_samples for cfg in loop_cfgs.values())
    switches = {chan: [(0, True)] for chan in loop_cfgs}

    # fill the loops' queue, every channel dumps in the same sample
    await bench.cycles(4 * period)

    # off and on again in groups of four, one host dump apart
    for slot in range(9):
        group = [9 * engine + slot for engine in range(4)]
        # start right after a dump, so that no command meets a dump visit
        await wait_epoch(drv, group[0], await drv.chan_reg(group[0], "EPOCH"))
        await bench.cycles(20)
        for chan in group:
            switches[chan].append((await drv.command(OP_LOOPS, chan, enable=False), False))
        epochs = {chan: await drv.chan_reg(chan, "EPOCH") for chan in group}
        for chan in group:
            await wait_epoch(drv, chan, epochs[chan])
        for chan in group:
            switches[chan].append((await drv.command(OP_LOOPS, chan, enable=True), True))
    last_set = bench.now()
    bench.log.info("loop mode off and on for all channels by cycle %d", last_set)

    # every channel had a host dump between its commands
    records = await bench.records()
    problems = []
    for chan, dumps in dumps_by_channel(records).items():
        off_cycle, on_cycle = (cycle for cycle, _ in switches[chan][1:3])
        off, on = bench.sample_seeing(off_cycle, chan), bench.sample_seeing(on_cycle, chan)
        if not any(off <= d.rx_time < on for d in dumps):
            problems.append(f"ch{chan}: no dump between samples {off} and {on}, outside loop mode")

    # updates resume once the queue has turned over
    bound = (len(loop_cfgs) + 1) * (LOOP_WORK + PORT_WAIT) + SLACK
    await drv.wait_cycle(last_set + period + bound)
    periods = dict.fromkeys(loop_cfgs, period)
    problems += await watch_updates(bench, periods, bound, bench.first_strobe + cycles)
    for chan in loop_cfgs:
        state = await drv.chan_reg(chan, "STATE")
        if not state & 2:
            problems.append(f"ch{chan}: STATE {state:#x} out of loop mode at the end")

    records += await bench.records()
    problems += check_loop_records(bench, records, switches)
    dropped = await drv.reg("DROP_DUMP")
    if dropped:
        problems.append(f"{dropped} dump records dropped")
    check(problems, cocotb.log)


async def read_dumps(drv, seqs):
    """Dump records from the ring, keeping every record's sequence number."""
    dumps = []
    for raw in await drv.read_records():
        seqs.append(raw.seq)
        record = cph_records.decode(raw)
        if isinstance(record, cph_records.DumpRecord):
            dumps.append(record)
    return dumps


def check_host_records(log, records, lost_counts):
    """Records of channels that are never reopened count their epochs on, and the gaps behind the records
    that carry the lost flag add up to the channel's LOST count."""
    problems = []
    for chan, dumps in dumps_by_channel(records).items():
        if chan not in lost_counts:
            continue
        gaps = 0
        for before, after in zip(dumps, dumps[1:]):
            step = after.epoch - before.epoch
            if step < 1 or (step > 1) != after.lost:
                problems.append(f"ch{chan}: dump record at epoch {after.epoch} follows epoch {before.epoch}, "
                                f"lost flag {int(after.lost)}")
            gaps += step - 1
        log.info("ch%d: %d dump records, %d lost behind them, LOST %d", chan, len(dumps), gaps, lost_counts[chan])
        if gaps != lost_counts[chan]:
            problems.append(f"ch{chan}: {gaps} dump records missing between records, LOST {lost_counts[chan]}")
    return problems


@cocotb.test()
async def test_loop_commands_random(dut):
    """Random LOOPS, STEER, OPEN and CLOSE on loop channels with short and long epochs under a record load."""
    seed = 75
    rng = np.random.default_rng(seed)
    short_len, long_len = 8, 70
    recorders = [9 * engine + 1 for engine in range(3)]
    pool = [chan for chan in range(36) if chan not in recorders]

    def loop_cfg(chan):
        code_len = int(rng.choice([short_len, long_len], p=[0.8, 0.2]))
        return short_ca(1 + chan % 32, (chan // 9) % 3, code_len, 0x4000_0000)

    loop_cfgs = {chan: loop_cfg(chan) for chan in pool}
    # a record every 18 cycles from each, against one every eight cycles through the port
    host_cfgs = {chan: short_ca(10 + engine, engine, 1, 0x8000_0000, rec_en=True)
                 for engine, chan in enumerate(recorders)}
    command_cycles = 150_000
    long_period = long_len * 4 * 9
    # one queue entry per channel, each taken after at most a port wait and done within 102 cycles
    bound = (len(pool) + 1) * (LOOP_WORK + PORT_WAIT) + SLACK
    tail = bound + 4 * long_period
    # room for the last commands and the closing loop-mode commands
    cycles = command_cycles + 2 * tail + 5000
    bench = await start(dut, seed, loop_cfgs, host_cfgs, cycles, ring_size=4096)
    drv = bench.drv

    is_open = dict.fromkeys(pool, True)
    in_loops = dict.fromkeys(pool, True)
    opened = {}
    back_on = {}
    counts = dict.fromkeys(("open", "close", "loops on", "loops off", "steer"), 0)
    seqs = []
    records = []

    async def open_chan(chan):
        loop_cfgs[chan] = loop_cfg(chan)
        opened[chan] = await drv.chan_open(chan, loop_cfgs[chan])
        is_open[chan], in_loops[chan] = True, False
        counts["open"] += 1

    async def loops(chan, enable):
        await drv.command(OP_LOOPS, chan, enable=enable)
        in_loops[chan] = enable
        counts["loops on" if enable else "loops off"] += 1
        back_on.pop(chan, None)
        # most channels come back soon, while their last loop dump may still be queued
        if not enable and rng.random() < 0.7:
            back_on[chan] = bench.now() + int(rng.integers(100, 700))

    # random commands, all of them legal
    end = bench.first_strobe + command_cycles
    while bench.now() < end:
        for chan, cycle in list(back_on.items()):
            if cycle > bench.now():
                continue
            del back_on[chan]
            if is_open[chan] and not in_loops[chan]:
                await loops(chan, True)
        chan = int(rng.choice(pool))
        pick = rng.random()
        if not is_open[chan]:
            await open_chan(chan)
        elif pick < 0.04:
            await open_chan(chan)
        elif pick < 0.06:
            await drv.chan_close(chan)
            is_open[chan], in_loops[chan] = False, False
            counts["close"] += 1
        elif in_loops[chan]:
            await loops(chan, pick > 0.8)
        elif pick < 0.5:
            cfg = loop_cfgs[chan]
            slew = float(rng.choice([0, 0, 0.5, -1, 2]))
            await drv.chan_steer(chan, cfg.carr_fcw + int(rng.integers(-4096, 4096)), cfg.code_fcw, slew)
            counts["steer"] += 1
        else:
            await loops(chan, True)
        await bench.cycles(int(rng.integers(1, 200)))
        records += await read_dumps(drv, seqs)
    bench.log.info("commands by cycle %d: %s", bench.now(), counts)

    # every channel back in loop mode
    for chan in pool:
        if not is_open[chan]:
            await open_chan(chan)
        if not in_loops[chan]:
            await loops(chan, True)
    records += await read_dumps(drv, seqs)

    # a channel lags its epochs by no more than the loops' queue allows
    await drv.wait_cycle(bench.now() + tail)
    periods = {chan: epoch_samples(cfg) * bench.spacing for chan, cfg in loop_cfgs.items()}
    problems = await watch_updates(bench, periods, bound, bench.now() + tail, opened)
    for chan in pool:
        state = await drv.chan_reg(chan, "STATE")
        if state & 3 != 3:
            problems.append(f"ch{chan}: STATE {state:#x} at the end, expected open and in loop mode")

    # the ring keeps every record in order
    await bench.wait_play_done()
    records += await read_dumps(drv, seqs)
    if seqs != [k & 0xFFFF for k in range(len(seqs))]:
        problems.append("record sequence numbers do not count up from 0")
    dropped = await drv.reg("DROP_DUMP")
    if dropped:
        problems.append(f"{dropped} dump records dropped, the ring must take the whole load")
    lost_counts = {chan: await drv.chan_reg(chan, "LOST") for chan in host_cfgs}
    problems += check_host_records(bench.log, records, lost_counts)
    check(problems, cocotb.log)
