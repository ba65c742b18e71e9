import cocotb
import numpy as np

import cph_loopcoef
import cph_records
from cph_bench import Bench, check, compare_dumps, dumps_by_channel, run_model
from cph_cases import ca, mixed_channels
from cph_chan import Update
from cph_driver import OP_LOOPS, OP_OPEN, OP_TIC, REG
from cph_synth import random_samples
from test_top_more import PPS_LATENCY, EdgeLog, pps_expected

TIC_PERIOD = 200
PPS_OFFSET = 10

# a TIC command governs the samples whose strobe comes this many cycles after it completes
TIC_COMMAND_LEAD = 4

# code length 16 at half a chip per sample gives an epoch every 32 samples
SHORT_CODE_LEN = 16
HALF_CHIP_FCW = 0x8000_0000


def sees(command_cycle, strobe, slot):
    """Whether the visit of the slot for the sample of the strobe sees a command."""
    return command_cycle <= strobe + slot - 1


def first_difference(got, want):
    for index, (seen, expected) in enumerate(zip(got, want)):
        if seen != expected:
            return f"entry {index} is {seen}, expected {expected}"
    return f"{len(got)} entries, expected {len(want)}"


async def cmd_wait_states(bench, op, chan=0, enable=False):
    """Wait states of a CMD access, taken from a timed command that changes nothing."""
    setup = bench.now() + 20
    done = await bench.drv.command_at(setup, op, chan, enable)
    return done - setup - 1


async def command_in(bench, wait, cycle, op, chan=0, enable=False):
    """CMD write whose access phase completes in the given cycle."""
    await bench.drv.wait_cycle(cycle - 40)
    done = await bench.drv.command_at(cycle - 1 - wait, op, chan, enable)
    assert done == cycle, f"command completed in cycle {done}, aimed at {cycle}"


@cocotb.test()
async def test_tic_command_before_tic_sample(dut):
    """TIC commands completing from 8 cycles before a TIC sample's strobe to its strobe cycle."""
    offsets = range(-8, 1)
    cases = [(offset, rearm) for rearm in (True, False) for offset in offsets]
    case_samples = 330
    count = case_samples * len(cases) + 300
    bench = Bench(dut, seed=71, watchdog_cycles=12 * count + 50_000)
    await bench.start()
    drv = bench.drv
    samples_i, samples_q = random_samples(count, seed=71)
    bench.load(samples_i, samples_q)
    await bench.ring()
    chans = [0, 35]
    for chan, prn in zip(chans, (3, 21)):
        await drv.chan_open(chan, ca(prn, chan % 3, rec_en=False))
    wait = await cmd_wait_states(bench, OP_TIC)
    log = EdgeLog(dut, "pps")
    await bench.play()

    # each case arms its own schedule, and rx is its second TIC
    tics = []
    outcomes = []
    for offset, rearm in cases:
        first = bench.current_sample() + 30
        rx = first + TIC_PERIOD
        later = rx + 40
        assert later + 30 < count, "sample file too short for the cases"
        await drv.tic(TIC_PERIOD, first, pps_offset=PPS_OFFSET, pps_width=2, pps_tics=1)
        await drv.write(REG["TIC_PERIOD"], 0)
        await drv.write(REG["TIC_START_LO"], later)
        await bench.wait_sample(first + 10)
        before = await drv.reg("TIC_COUNT")
        strobe = bench.strobe_cycle(rx)
        command = strobe + offset
        await command_in(bench, wait, command, OP_TIC, enable=rearm)
        await bench.wait_sample(later + 20)
        counted = await drv.reg("TIC_COUNT") - before
        await drv.command(OP_TIC)

        old = strobe < command + TIC_COMMAND_LEAD
        case_tics = [(first, 0)] + [(rx, 1)] * old + [(later, 0)] * rearm
        tics += case_tics
        outcomes.append((offset, rearm, rx, old, counted, len(case_tics) - 1))
    skipped = await drv.reg("TIC_SKIPPED")
    await bench.cycles(300)
    log.stop()

    records = await bench.records()
    marks = [r for r in records if isinstance(r, cph_records.TicRecord)]
    meas = [r for r in records if isinstance(r, cph_records.MeasRecord)]
    delay, _ = pps_expected(PPS_OFFSET, 0)
    rises = {rise for rise, _ in log.pulses}
    mark_times = {m.rx_time for m in marks}
    problems = []
    for offset, rearm, rx, old, counted, want_count in outcomes:
        rx_rise = bench.strobe_cycle(rx) + PPS_LATENCY + delay
        got = (rx in mark_times, rx_rise in rises, counted)
        want = (old, old, want_count)
        bench.log.info("W = T%+d, %s: TIC record at rx %d, PPS edge %d, TIC_COUNT +%d", offset,
                       "rearm" if rearm else "stop", *got)
        if got != want:
            problems.append(f"W = T{offset:+d}, {'rearm' if rearm else 'stop'}: (rx TIC record, rx PPS edge, "
                            f"TIC_COUNT step) {got}, expected {want}")

    want_marks = [(t, index, True, 0, 1 + len(chans), sum(1 << c for c in chans)) for t, index in tics]
    got_marks = [(m.rx_time, m.tic_index, m.pps, m.residual, m.count, m.mask) for m in marks]
    if got_marks != want_marks:
        problems.append("TIC records (rx_time, index, pps, residual, count, mask): "
                        + first_difference(got_marks, want_marks))
    want_meas = [(c, t, index) for t, index in tics for c in chans]
    got_meas = [(r.chan, r.rx_time, r.tic_index) for r in meas]
    if got_meas != want_meas:
        problems.append("measurement records (chan, rx_time, index): " + first_difference(got_meas, want_meas))
    want_rises = [bench.strobe_cycle(t) + PPS_LATENCY + delay for t, _ in tics]
    want_pulses = [(rise, rise + 1) for rise in want_rises]
    if log.pulses != want_pulses:
        problems.append("pps_o pulses: " + first_difference(log.pulses, want_pulses))
    if skipped:
        problems.append(f"TIC_SKIPPED {skipped}")
    check(problems, bench.log)


@cocotb.test()
async def test_loops_around_tic_visit(dut):
    """LOOPS landing around the TIC visits of slots 8 and 7: the loop-mode flag of the snapshot."""
    cases = [(35, False, delay) for delay in range(4, 16)] + [(34, True, delay) for delay in range(3, 15)]
    case_samples = 130
    count = case_samples * len(cases) + 300
    bench = Bench(dut, seed=72, watchdog_cycles=12 * count + 50_000)
    await bench.start()
    drv = bench.drv
    cfgs = mixed_channels(np.random.default_rng(72))
    cfgs[34] = ca(9, 1)
    cfgs[35] = ca(14, 0)
    for cfg in cfgs:
        cfg.rec_en = False
    samples_i, samples_q = random_samples(count, seed=72)
    bench.load(samples_i, samples_q)
    await bench.ring(size=2048)
    for chan, cfg in enumerate(cfgs):
        await drv.chan_open(chan, cfg)
    ctrl, coefs = cph_loopcoef.loops(15.0, 5.0, 1.0)
    await drv.loops(35, True, ctrl, coefs)
    wait = await cmd_wait_states(bench, OP_LOOPS, 34)
    await bench.play()

    # channel 35 stays in loop mode and channel 34 a host channel between the cases
    expected = []
    for chan, enable, delay in cases:
        rx = bench.current_sample() + 25
        assert rx + 100 < count, "sample file too short for the cases"
        await drv.tic(0, rx)
        strobe = bench.strobe_cycle(rx)
        await command_in(bench, wait, strobe + delay, OP_LOOPS, chan, enable)
        await bench.wait_sample(rx + 90)
        await drv.command(OP_LOOPS, chan, enable=not enable)
        modes = {35: True, 34: False}
        modes[chan] = enable if sees(strobe + delay, strobe, chan % 9) else not enable
        expected.append((rx, chan, enable, delay, modes))

    records = await bench.records()
    marks = [r for r in records if isinstance(r, cph_records.TicRecord)]
    meas = [r for r in records if isinstance(r, cph_records.MeasRecord)]
    problems = []
    got_marks = [(m.rx_time, m.count, m.mask) for m in marks]
    want_marks = [(rx, 37, (1 << 36) - 1) for rx, *_ in expected]
    if got_marks != want_marks:
        problems.append("TIC records (rx_time, count, mask): " + first_difference(got_marks, want_marks))
    for rx, chan, enable, delay, modes in expected:
        rows = {r.chan: r for r in meas if r.rx_time == rx}
        flags = {c: bool(rows[c].flags & 2) for c in rows}
        want = {c: modes.get(c, False) for c in range(36)}
        bench.log.info("LOOPS %s for ch%d in T+%d: loop-mode flag %s, expected %s", "set" if enable else "clear",
                       chan, delay, flags.get(chan), want[chan])
        if flags != want:
            wrong = {c: flags.get(c) for c in range(36) if flags.get(c) != want[c]}
            right = {c: want[c] for c in wrong}
            problems.append(f"LOOPS {'set' if enable else 'clear'} for ch{chan} in T+{delay}: loop-mode flags "
                            f"{wrong}, expected {right}")
    check(problems, bench.log)


@cocotb.test()
async def test_loops_around_dump_visit(dut):
    """LOOPS landing around the visit of a dump epoch: the first dump whose visit sees it seeds the loops."""
    delays = range(-3, 9)
    case_samples = 200
    count = case_samples * len(delays) + 300
    bench = Bench(dut, seed=73, watchdog_cycles=12 * count + 50_000)
    await bench.start()
    drv = bench.drv
    chan = 22
    slot = chan % 9
    cfg = ca(17, 1, code_fcw=HALF_CHIP_FCW)
    cfg.code_len = cfg.short_len = SHORT_CODE_LEN
    samples_i, samples_q = random_samples(count, seed=73)
    bench.load(samples_i, samples_q)
    await bench.ring()

    # stage the channel and the loop words once, every case then reopens the channel
    await drv.chan_open(chan, cfg)
    ctrl, coefs = cph_loopcoef.loops(15.0, 5.0, 1.0)
    await drv.loops(chan, True, ctrl, coefs)
    wait = await cmd_wait_states(bench, OP_LOOPS, chan)
    await bench.play()

    runs = []
    for delay in delays:
        start = bench.sample_seeing(await drv.command(OP_OPEN, chan), chan)
        epochs = [d.sample for d in run_model(bench, chan, cfg, start).dumps]
        assert len(epochs) > 5 and epochs[5] < count, "sample file too short for the cases"
        strobe = bench.strobe_cycle(epochs[1])
        await command_in(bench, wait, strobe + slot + delay, OP_LOOPS, chan, True)
        seeding = 1 if sees(strobe + slot + delay, strobe, slot) else 2
        runs.append((delay, start, epochs, seeding))
        await bench.wait_sample(epochs[4] + 2)

    seen = dumps_by_channel(await bench.records()).get(chan, [])
    problems = []
    for n, (delay, start, epochs, seeding) in enumerate(runs):
        stop = runs[n + 1][1] if n + 1 < len(runs) else count
        got = [d for d in seen if start <= d.rx_time < stop]
        seed_post = Update(cfg.carr_fcw, cfg.code_fcw, coh=0, from_loop=True)
        want = run_model(bench, chan, cfg, start, posts=[(epochs[seeding] + 1, seed_post)]).dumps[:seeding + 2]
        applied = [d.rx_time for d in got if d.applied]
        bench.log.info("LOOPS in T+s%+d: first update applied at sample %s, expected %d", delay,
                       applied[0] if applied else None, epochs[seeding + 1])
        found = compare_dumps(bench.log, chan, want, got[:len(want)])
        if found:
            problems.append(f"LOOPS in T+s{delay:+d}: first update applied at sample "
                            f"{applied[0] if applied else None}, expected {epochs[seeding + 1]} "
                            f"(dump epochs {epochs[:4]}); {found[0]}")
    check(problems, bench.log)
