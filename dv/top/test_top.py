import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

import cph_records
from cph_bench import Bench, check, compare_dumps, dumps_by_channel, run_model
from cph_cases import FAST_CA, FAST_L5, ca, l2c, l5, mixed_channels
from cph_chan import Update
from cph_codes import CA_G2_DELAY, SIG_CA, ca_g2_init
from cph_driver import OP_OPEN, OP_STEER, REG, ST_OVERRUN, ST_RING_DROP, ST_RING_ERROR, slew_words
from cph_synth import Satellite, carr_fcw, code_fcw, random_samples, synthesize


def steer_update(carr, code, slew=0, coh=None, sec=None):
    whole, frac = slew_words(slew)
    whole = whole - (1 << 32) if whole & (1 << 31) else whole
    return Update(carr, code, slew_chips=whole, slew_frac=frac, coh=coh, sec=sec)


async def open_all(bench, cfgs, chans=None):
    """OPEN each channel; returns the start sample of each."""
    starts = {}
    for chan, cfg in zip(chans if chans is not None else range(len(cfgs)), cfgs):
        cycle = await bench.drv.chan_open(chan, cfg)
        starts[chan] = bench.sample_seeing(cycle, chan)
    return starts


@cocotb.test()
async def test_ca_one_channel(dut):
    """One C/A channel from the sample ports to the ring, sums bit-exact."""
    bench = Bench(dut, seed=1)
    await bench.start()
    doppler = 1250.0
    sat = Satellite(SIG_CA, 0, 0x3FF, ca_g2_init(CA_G2_DELAY[3]), delay_chips=412.3,
                    doppler_hz=doppler, cn0_dbhz=48.0, seed=3)
    samples_i, samples_q = synthesize([sat], 88_000, seed=21)
    bench.load(samples_i, samples_q)
    cfg = ca(3, 0, code_fcw(SIG_CA, 0, doppler), carr_fcw(doppler), 0x8000_0000)
    await bench.ring()
    cycle = await bench.drv.chan_open(0, cfg)
    start = bench.sample_seeing(cycle, 0)
    await bench.play()
    await bench.wait_play_done()

    expected = run_model(bench, 0, cfg, start).dumps
    seen = dumps_by_channel(await bench.records())
    bench.log.info("start sample %d, %d dumps expected, %d seen", start, len(expected), len(seen[0]))
    assert len(expected) == 2
    check(compare_dumps(bench.log, 0, expected, seen[0]))
    assert len(seen) == 1


@cocotb.test()
async def test_all_channels_mixed(dut):
    """36 channels of C/A, L2C and L5 on the three bands, sums bit-exact."""
    bench = Bench(dut, seed=2)
    await bench.start()
    rng = np.random.default_rng(22)
    cfgs = mixed_channels(rng)
    samples_i, samples_q = random_samples(14_000, seed=22)
    bench.load(samples_i, samples_q)
    await bench.ring(size=2048)
    starts = await open_all(bench, cfgs[:18])
    await bench.play()
    starts.update(await open_all(bench, cfgs[18:], range(18, 36)))
    await bench.wait_play_done()

    seen = dumps_by_channel(await bench.records())
    problems = []
    total = 0
    for chan, cfg in enumerate(cfgs):
        expected = run_model(bench, chan, cfg, starts[chan]).dumps
        total += len(expected)
        problems += compare_dumps(bench.log, chan, expected, seen.get(chan, []))
    bench.log.info("%d dump records compared", total)
    check(problems)


@cocotb.test()
async def test_reopen_other_signal(dut):
    """OPEN on a running slot with another signal and band restarts it at the rule's sample."""
    bench = Bench(dut, seed=3)
    await bench.start()
    samples_i, samples_q = random_samples(20_000, seed=23)
    bench.load(samples_i, samples_q)
    await bench.ring()
    chan = 13
    steps = [ca(7, 0), l5(2, 2, code_len=2046, short_len=1400), l2c(band=0, short_len=700, code_len=900)]
    neighbour = ca(9, 1)
    starts = {12: bench.sample_seeing(await bench.drv.chan_open(12, neighbour), 12)}
    await bench.play()
    opens = []
    for k, cfg in enumerate(steps):
        await bench.wait_sample(2000 + 6000 * k)
        opens.append(bench.sample_seeing(await bench.drv.chan_open(chan, cfg), chan))
    await bench.wait_play_done()

    seen = dumps_by_channel(await bench.records())
    problems = compare_dumps(bench.log, 12, run_model(bench, 12, neighbour, starts[12]).dumps,
                             seen.get(12, []))
    expected = []
    for k, cfg in enumerate(steps):
        stop = opens[k + 1] if k + 1 < len(opens) else None
        dumps = run_model(bench, chan, cfg, opens[k], stop).dumps
        # a dump in the last visit before the restart may be discarded with the in-flight visit
        if dumps and stop is not None and dumps[-1].sample == stop - 1:
            bench.log.info("dump at sample %d may be discarded", stop - 1)
            if not any(r.rx_time == stop - 1 for r in seen.get(chan, [])):
                dumps = dumps[:-1]
        expected += dumps
    bench.log.info("re-open start samples %s", opens)
    problems += compare_dumps(bench.log, chan, expected, seen.get(chan, []))
    check(problems)


async def steer_on_edge(bench, chan, cfg, posts, epoch_sample, make, carr, code, slew=0,
                        coh=None, sec=None, wait_states=0):
    """STEER timed so that it completes in the last cycle that makes the epoch, or the first that misses."""
    slot = chan % 9
    target = bench.strobe_cycle(epoch_sample) + slot - (1 if make else 0)
    setup = target - 1 - wait_states
    await bench.drv.stage_steer(carr, code, slew, coh, sec)
    done = await bench.drv.command_at(setup, OP_STEER, chan)
    posts.append((bench.sample_seeing(done, chan), steer_update(carr, code, slew, coh, sec)))
    return done, target


@cocotb.test()
async def test_steer_at_epoch(dut):
    """STEER in the last cycle that makes a dump epoch and in the first cycle that misses it."""
    bench = Bench(dut, seed=4)
    await bench.start()
    samples_i, samples_q = random_samples(24_000, seed=24)
    bench.load(samples_i, samples_q)
    await bench.ring()
    chans = {0: ca(11, 0), 5: l5(1, 2, code_len=2046, short_len=1500), 17: l2c(band=1, short_len=900)}
    starts = await open_all(bench, list(chans.values()), list(chans.keys()))
    await bench.play()

    posts = {chan: [] for chan in chans}
    corner_misses = []

    # calibrate the CMD wait states with a timed OPEN of the first channel
    first = next(iter(chans))
    await bench.drv.stage_cfg(chans[first])
    target = bench.strobe_cycle(bench.current_sample() + 100)
    done = await bench.drv.command_at(target - 1, OP_OPEN, first)
    wait_states = done - target
    starts[first] = bench.sample_seeing(done, first)
    bench.log.info("CMD access phase lasts %d cycles", wait_states + 1)

    for chan, cfg in chans.items():
        plain = run_model(bench, chan, cfg, starts[chan]).dumps
        epochs = [d.sample for d in plain if d.sample > bench.current_sample() + 150]
        make_epoch = epochs[0]
        fcw = cfg.code_fcw
        done, target = await steer_on_edge(bench, chan, cfg, posts[chan], make_epoch, True,
                                           cfg.carr_fcw + 0x1000, fcw + 77, 2.75, wait_states=wait_states)
        if done != target:
            corner_misses.append((chan, "make", done, target))
        # the first STEER moves every later epoch, so the miss target comes from the model with it
        steered = run_model(bench, chan, cfg, starts[chan], posts=posts[chan]).dumps
        miss_epoch = [d.sample for d in steered if d.sample > make_epoch][1]
        done, target = await steer_on_edge(bench, chan, cfg, posts[chan], miss_epoch, False,
                                           cfg.carr_fcw - 0x2000, fcw - 31, -1.5, wait_states=wait_states)
        if done != target:
            corner_misses.append((chan, "miss", done, target))
    await bench.wait_play_done()

    seen = dumps_by_channel(await bench.records())
    problems = []
    for chan, cfg in chans.items():
        result = run_model(bench, chan, cfg, starts[chan], posts=posts[chan])
        applied = [d.sample for d in result.dumps if d.applied]
        bench.log.info("ch%d: posts seen from samples %s, applied at %s", chan,
                       [p[0] for p in posts[chan]], applied)
        problems += compare_dumps(bench.log, chan, result.dumps, seen.get(chan, []))
        applied_epoch = await bench.drv.chan_reg(chan, "APPLIED_EPOCH")
        if result.applied and applied_epoch != result.applied[-1][1]:
            problems.append(f"ch{chan}: APPLIED_EPOCH {applied_epoch}, expected {result.applied[-1][1]}")
    assert not corner_misses, f"commands missed the targeted cycle: {corner_misses}"
    check(problems)


@cocotb.test()
async def test_slews_every_signal(dut):
    """Slews with fractions near one and negative slews on C/A, L2C and L5, an XA short cycle in a slew."""
    bench = Bench(dut, seed=5)
    await bench.start()
    samples_i, samples_q = random_samples(40_000, seed=25)
    bench.load(samples_i, samples_q)
    await bench.ring()
    chans = {
        1: ca(4, 1, code_fcw=0x4000_0000),
        11: l2c(band=2, code_fcw=0x6000_0000, short_len=2000),
        21: l5(1, 0, code_fcw=FAST_L5),
        30: ca(23, 2, code_fcw=FAST_CA, half=0x0CCC_CCCD),
    }
    slews = {
        1: [412.75, (3, 0xFFFF_FFFF), -7.25, (-2, 0xFFFF_FFFF)],
        11: [(5, 0xFFFF_FFFF), -301.5, 1.0 - 2**-32, -0.25],
        21: [2500.5, -3.75, (-1, 0xFFFF_FFFF)],
        30: [-600.0, (0, 0xFFFF_FFFF), 100.125],
    }
    starts = await open_all(bench, list(chans.values()), list(chans.keys()))
    await bench.play()
    posts = {chan: [] for chan in chans}
    # post the next slew of a channel once its previous one has been applied
    next_post = {chan: 1500 for chan in chans}
    last_sample = samples_i.shape[0] - 3000
    while True:
        ready = [chan for chan in chans if len(posts[chan]) < len(slews[chan]) and next_post[chan] < last_sample]
        if not ready:
            break
        chan = min(ready, key=lambda c: next_post[c])
        cfg = chans[chan]
        await bench.wait_sample(next_post[chan])
        round_index = len(posts[chan])
        slew = slews[chan][round_index]
        carr = cfg.carr_fcw + 0x100 * round_index
        code = cfg.code_fcw + 3 * round_index
        done = await bench.drv.chan_steer(chan, carr, code, slew)
        posts[chan].append((bench.sample_seeing(done, chan), steer_update(carr, code, slew)))
        applied = run_model(bench, chan, cfg, starts[chan], posts=posts[chan]).applied
        next_post[chan] = applied[-1][0] + 200 if len(applied) == len(posts[chan]) else last_sample
    await bench.wait_play_done()

    seen = dumps_by_channel(await bench.records())
    problems = []
    for chan, cfg in chans.items():
        result = run_model(bench, chan, cfg, starts[chan], posts=posts[chan], trace=chan == 21)
        if chan == 21:
            trace = result.trace
            slewing = trace["outstanding"] != 0
            crossings = np.nonzero((trace["chip"] % cfg.code_len == cfg.short_len) & slewing)[0]
            bench.log.info("L5 XA short cycles passed while slewing: %d", crossings.size)
            assert crossings.size > 0, "the case does not reach an XA short cycle during a slew"
        bench.log.info("ch%d: %d dumps, %d with the slew flag", chan, len(result.dumps),
                       sum(d.slew for d in result.dumps))
        problems += compare_dumps(bench.log, chan, result.dumps, seen.get(chan, []))
    check(problems)


@cocotb.test()
async def test_l2c_cl_wrap_on_cm_epoch(dut):
    """L2C CL wrap in the same composite chip as a CM reload and an epoch."""
    bench = Bench(dut, seed=6)
    await bench.start()
    samples_i, samples_q = random_samples(24_000, seed=26)
    bench.load(samples_i, samples_q)
    await bench.ring()
    # CM reloads every 2046 composite chips, CL every 6138, both on epochs
    cfg = l2c(0x3C0FFEE, 0x1234567, band=1, code_fcw=0xF000_0000, short_len=1023, code_len=3069,
              half=0x6000_0000)
    other = l2c(0x3C0FFEE, 0x1234567, band=2, code_fcw=0xF000_0000, short_len=1023, code_len=3069,
                half=0x2000_0000)
    starts = await open_all(bench, [cfg, other], [8, 26])
    await bench.play()
    await bench.wait_sample(9000)
    done = await bench.drv.chan_steer(26, other.carr_fcw, other.code_fcw, -11.5)
    posts = [(bench.sample_seeing(done, 26), steer_update(other.carr_fcw, other.code_fcw, -11.5))]
    await bench.wait_play_done()

    seen = dumps_by_channel(await bench.records())
    result = run_model(bench, 8, cfg, starts[8], trace=True)
    chip = result.trace["chip"]
    wraps = np.nonzero((chip > 0) & (chip % 6138 == 0) & (np.diff(chip, prepend=0) == 1))[0]
    bench.log.info("CL wraps on CM epochs at samples %s", wraps.tolist())
    assert wraps.size >= 1
    problems = compare_dumps(bench.log, 8, result.dumps, seen.get(8, []))
    problems += compare_dumps(bench.log, 26, run_model(bench, 26, other, starts[26], posts=posts).dumps,
                              seen.get(26, []))
    check(problems)


@cocotb.test()
async def test_tic_all_channels(dut):
    """TIC snapshots of all 36 channels from one sample, the TIC on an epoch sample, set within 500 cycles."""
    bench = Bench(dut, seed=7)
    await bench.start()
    rng = np.random.default_rng(27)
    cfgs = mixed_channels(rng)
    for cfg in cfgs:
        cfg.rec_en = False
    samples_i, samples_q = random_samples(9_000, seed=27)
    bench.load(samples_i, samples_q)
    await bench.ring()
    starts = await open_all(bench, cfgs)
    # the TIC falls on an epoch sample of channel 0
    plain = run_model(bench, 0, cfgs[0], starts[0]).dumps
    tic_sample = [d.sample for d in plain if d.sample > 4000][0]
    await bench.drv.tic(0, tic_sample)
    await bench.play()
    await bench.wait_play_done()

    records = await bench.records()
    marks = [r for r in records if isinstance(r, cph_records.TicRecord)]
    meas = [r for r in records if isinstance(r, cph_records.MeasRecord)]
    assert len(marks) == 1, f"{len(marks)} TIC records"
    mark = marks[0]
    assert mark.rx_time == tic_sample
    assert mark.count == 37
    assert mark.mask == (1 << 36) - 1
    assert [r.chan for r in meas] == list(range(36))
    problems = []
    for chan, cfg in enumerate(cfgs):
        snaps = run_model(bench, chan, cfg, starts[chan], tics=[tic_sample]).snaps
        want = cph_records.expected_meas(snaps[0], mark.tic_index)
        got = meas[chan]
        if got.rx_time != tic_sample:
            problems.append(f"ch{chan}: snapshot of sample {got.rx_time}, TIC at {tic_sample}")
        if (got.chip, got.code_frac, got.epoch, got.carr_cycles, got.carr_phase, got.code_fcw, got.carr_fcw,
                got.tic_index, got.flags & 3) != (want.chip, want.code_frac, want.epoch, want.carr_cycles,
                                                  want.carr_phase, want.code_fcw, want.carr_fcw,
                                                  want.tic_index, want.flags):
            problems.append(f"ch{chan}: meas {got} expected {want}")
    assert run_model(bench, 0, cfgs[0], starts[0], tics=[tic_sample]).snaps[0].chip == 0
    latency = int(dut.last_bvalid_cycle.value) - bench.strobe_cycle(tic_sample)
    bench.log.info("TIC set of 37 records complete %d cycles after the TIC strobe", latency)
    check(problems, bench.log, 10)
    assert latency <= 500, f"TIC set took {latency} cycles"


@cocotb.test()
async def test_ring_backpressure_full_and_errors(dut):
    """Records through a stalling memory, a full ring, SLVERR in mid traffic and in a TIC set, restart."""
    bench = Bench(dut, seed=8)
    await bench.start()
    rng = np.random.default_rng(28)
    cfgs = mixed_channels(rng, count=12, code_scale=1.0)
    samples_i, samples_q = random_samples(30_000, seed=28)
    bench.load(samples_i, samples_q)
    await bench.ring(size=4096)
    starts = await open_all(bench, cfgs)

    def pauses(seed, duty):
        local = np.random.default_rng(seed)
        while True:
            yield bool(local.random() < duty)

    bench.ram.aw_channel.set_pause_generator(pauses(1, 0.5))
    bench.ram.w_channel.set_pause_generator(pauses(2, 0.6))
    bench.ram.b_channel.set_pause_generator(pauses(3, 0.5))
    await bench.play()
    await bench.wait_sample(12_000)
    for channel in (bench.ram.aw_channel, bench.ram.w_channel, bench.ram.b_channel):
        # clearing the generator keeps its last value, so release the channel as well
        channel.clear_pause_generator()
        channel.pause = False
    records = await bench.records()

    # error response on the third burst from now
    bench.log.info("%d bursts so far, RING_WR %d, STATUS %#x", bench.ram.bursts,
                   await bench.drv.reg("RING_WR"), await bench.drv.reg("STATUS"))
    bench.ram.fail_bursts = {bench.ram.bursts + 3}
    await bench.wait_sample(16_000)
    bench.log.info("%d bursts so far, RING_WR %d", bench.ram.bursts, await bench.drv.reg("RING_WR"))
    status = await bench.drv.reg("STATUS")
    assert status >> ST_RING_ERROR & 1, "no ring error after SLVERR"
    stopped_at = await bench.drv.reg("RING_WR")
    dropped = await bench.drv.reg("DROP_DUMP")
    bench.log.info("ring stopped at write index %d with %d dump records dropped", stopped_at, dropped)
    records += await bench.records()
    await bench.wait_sample(18_000)
    assert await bench.drv.reg("RING_WR") == stopped_at, "ring moved while stopped"
    await bench.drv.ring_restart()
    await bench.wait_play_done()
    records += await bench.records()

    seen = dumps_by_channel(records)
    problems = []
    for chan, cfg in enumerate(cfgs):
        expected = run_model(bench, chan, cfg, starts[chan]).dumps
        got = seen.get(chan, [])
        # records lost to the error must be a gap, never a corruption
        by_sample = {d.sample: d for d in expected}
        for record in got:
            want = by_sample.get(record.rx_time)
            if want is None:
                problems.append(f"ch{chan}: dump record at sample {record.rx_time} not expected")
                continue
            want = cph_records.expected_dump(want)
            if (want.epoch, want.sums, want.flags & 15) != (record.epoch, record.sums, record.flags & 15):
                problems.append(f"ch{chan}: dump at {record.rx_time} differs")
        samples_seen = [r.rx_time for r in got]
        if samples_seen != sorted(samples_seen):
            problems.append(f"ch{chan}: records out of order")
    check(problems)
    assert dropped >= 1


@cocotb.test()
async def test_full_ring(dut):
    """A full ring drops and counts new records and keeps the ones it holds."""
    bench = Bench(dut, seed=9)
    await bench.start()
    cfgs = [ca(5 + k, k % 3, code_fcw=FAST_CA + k) for k in range(4)]
    samples_i, samples_q = random_samples(12_000, seed=29)
    bench.load(samples_i, samples_q)
    await bench.ring(size=8)
    starts = await open_all(bench, cfgs)
    await bench.play()
    await bench.wait_play_done()

    write_index = await bench.drv.reg("RING_WR")
    dropped = await bench.drv.reg("DROP_DUMP")
    status = await bench.drv.reg("STATUS")
    records = await bench.records()
    expected = {chan: run_model(bench, chan, cfg, starts[chan]).dumps for chan, cfg in enumerate(cfgs)}
    total = sum(len(v) for v in expected.values())
    bench.log.info("ring of 8 holds %d, dropped %d of %d", write_index, dropped, total)
    assert write_index == 7
    assert dropped == total - 7
    assert status >> ST_RING_DROP & 1
    seen = dumps_by_channel(records)
    problems = []
    for chan in seen:
        problems += compare_dumps(bench.log, chan, expected[chan][:len(seen[chan])], seen[chan])
    check(problems)


@cocotb.test()
async def test_apb_errors(dut):
    """Unmapped addresses and rejected commands complete with PSLVERR and leave CMD_ERR."""
    bench = Bench(dut, seed=10)
    await bench.start()
    drv = bench.drv
    ident = await drv.reg("ID")
    assert ident >> 16 == 0xC9A5
    assert ident & 0xFF == 1
    assert (ident >> 8) & 0xF == 0xF, f"ID build bits {ident:#x}"
    problems = []
    for addr in (0x03C, 0x058, 0x0FC, 0x164, 0x480, 0x1000 + 0x40 * 36, 0x2000, 0xFFFC):
        for write in (False, True):
            _, error = await drv.probe(addr, write, 0x1234)
            if not error:
                problems.append(f"{'write' if write else 'read'} of unmapped {addr:#06x} completed without PSLVERR")

    async def rejected(word, code, what):
        _, error = await drv.probe(REG["CMD"], True, word)
        err = await drv.reg("CMD_ERR")
        if not error or err & 0xF != code:
            problems.append(f"{what}: PSLVERR {int(error)}, CMD_ERR {err:#x}, expected code {code}")
        await drv.write(REG["CMD_ERR"], 0)
        return err

    await rejected(0, 1, "opcode 0")
    if await drv.reg("CMD_ERR") != 0:
        problems.append("CMD_ERR not cleared by a write")
    await rejected(8, 1, "opcode 8")
    await drv.stage_cfg(ca(1))
    err = await rejected(OP_OPEN | 36 << 8, 2, "OPEN of channel 36")
    if (err >> 4 & 0xF, err >> 8 & 0x3F) != (OP_OPEN, 36):
        problems.append(f"CMD_ERR {err:#x} does not name OPEN of channel 36")
    await drv.stage_steer(0, FAST_CA)
    await rejected(OP_STEER | 3 << 8, 3, "STEER of a closed channel")
    bad = ca(1)
    bad.sig = 3
    await drv.stage_cfg(bad)
    await rejected(OP_OPEN | 4 << 8, 7, "OPEN with signal 3")
    await drv.stage_cfg(ca(1, half=0x8000_0001))
    await rejected(OP_OPEN | 4 << 8, 7, "OPEN with half spacing 0x80000001")
    await drv.chan_open(4, ca(1))
    await drv.stage_steer(0, FAST_CA, coh=6)
    await rejected(OP_STEER | 4 << 8, 7, "STEER with coherent length code 6")
    for p in problems:
        bench.log.error(p)
    state = await drv.chan_reg(4, "STATE")
    if not state & 1:
        problems.append(f"channel 4 STATE {state:#x} after OPEN")
    if not (await drv.reg("STATUS")) >> 3 & 1:
        problems.append("command-error status bit not set")
    check(problems)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset while records are in flight, an access in the first cycle after reset, then a clean run."""
    bench = Bench(dut, seed=11)
    await bench.start()
    cfgs = [ca(2 + k, k % 3, code_fcw=FAST_CA + 17 * k) for k in range(9)]
    samples_i, samples_q = random_samples(8_000, seed=31)
    bench.load(samples_i, samples_q)
    await bench.ring()
    await open_all(bench, cfgs)
    await bench.play()
    # reset while the first dump records of the nine channels are on the bus
    for _ in range(60_000):
        await RisingEdge(dut.clk)
        if int(dut.m_axi_awvalid.value) or int(dut.m_axi_wvalid.value):
            break
    else:
        assert False, "no record burst to interrupt"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    for _ in range(5):
        await RisingEdge(dut.clk)
        assert not int(dut.s_apb_pready.value)
        assert not int(dut.m_axi_awvalid.value) and not int(dut.m_axi_wvalid.value)
        assert not int(dut.m_axi_bready.value)
        assert not int(dut.irq.value) and not int(dut.pps.value)
    await bench.stop_play()
    dut.rst_n.value = 1
    ident = await bench.drv.reg("ID")
    assert ident >> 16 == 0xC9A5
    for name in ("RING_WR", "CTRL", "STATUS", "RING_SIZE"):
        assert await bench.drv.reg(name) == 0, name

    # everything again from power-up
    await bench.ring()
    starts = await open_all(bench, cfgs)
    await bench.play()
    await bench.wait_play_done()
    seen = dumps_by_channel(await bench.records())
    problems = []
    for chan, cfg in enumerate(cfgs):
        problems += compare_dumps(bench.log, chan, run_model(bench, chan, cfg, starts[chan]).dumps,
                                  seen.get(chan, []))
    check(problems)


@cocotb.test()
async def test_strobe_overrun(dut):
    """A strobe inside the nine-cycle spacing is dropped whole and counted."""
    bench = Bench(dut, seed=12)
    await bench.start()
    cfgs = [ca(6, 0), l5(1, 2, code_len=2046, short_len=1500), l2c(band=1, short_len=800)]
    samples_i, samples_q = random_samples(8_000, seed=32)
    bench.load(samples_i, samples_q)
    await bench.ring()
    starts = await open_all(bench, cfgs, [0, 9, 35])
    await bench.play(extra_after=3000, extra_gap=4)
    await bench.wait_play_done()
    assert await bench.drv.reg("OVERRUNS") == 1
    assert (await bench.drv.reg("STATUS")) >> ST_OVERRUN & 1
    assert await bench.drv.rx_time() == samples_i.shape[0] - 1
    seen = dumps_by_channel(await bench.records())
    problems = []
    for chan, cfg in zip([0, 9, 35], cfgs):
        problems += compare_dumps(bench.log, chan, run_model(bench, chan, cfg, starts[chan]).dumps,
                                  seen.get(chan, []))
    check(problems)


@cocotb.test()
async def test_error_in_tic_set(dut):
    """SLVERR in the middle of a TIC set hides the whole set, the PPS goes on, and a restart recovers."""
    bench = Bench(dut, seed=13)
    await bench.start()
    rng = np.random.default_rng(33)
    cfgs = mixed_channels(rng, count=12)
    for cfg in cfgs:
        cfg.rec_en = False
    samples_i, samples_q = random_samples(12_000, seed=33)
    bench.load(samples_i, samples_q)
    await bench.ring()
    starts = await open_all(bench, cfgs)
    tics = [2000, 5000, 8000, 11000]
    await bench.drv.tic(3000, tics[0], pps_offset=100, pps_frac=0x8000, pps_width=3, pps_tics=1)

    pps_edges = []

    async def watch_pps():
        while True:
            await RisingEdge(dut.pps)
            pps_edges.append(int(dut.cycle.value))

    watcher = cocotb.start_soon(watch_pps())
    bench.ram.fail_bursts = {bench.ram.bursts + 5}
    await bench.play()
    await bench.wait_sample(tics[0] + 600)
    assert await bench.drv.reg("RING_WR") == 0, "part of a failed TIC set became visible"
    assert (await bench.drv.reg("STATUS")) >> ST_RING_ERROR & 1
    dropped_first = await bench.drv.reg("DROP_MEAS") + await bench.drv.reg("DROP_MARK")
    await bench.wait_sample(tics[1] + 600)
    dropped_second = await bench.drv.reg("DROP_MEAS") + await bench.drv.reg("DROP_MARK")
    bench.log.info("records dropped after the failing set %d, after the stopped ring %d",
                   dropped_first, dropped_second)
    assert dropped_first >= 13 - 4
    assert dropped_second >= dropped_first + 13
    await bench.drv.ring_restart()
    await bench.wait_play_done()
    watcher.cancel()

    records = await bench.records()
    marks = [r for r in records if isinstance(r, cph_records.TicRecord)]
    assert [m.rx_time for m in marks] == tics[2:], [m.rx_time for m in marks]
    assert all(m.count == 13 and m.pps for m in marks)
    assert all(m.residual == -0x8000 for m in marks), [m.residual for m in marks]
    meas = [r for r in records if isinstance(r, cph_records.MeasRecord)]
    problems = []
    for chan, cfg in enumerate(cfgs):
        snaps = run_model(bench, chan, cfg, starts[chan], tics=tics[2:]).snaps
        got = [r for r in meas if r.chan == chan]
        for snap, record in zip(snaps, got):
            want = cph_records.expected_meas(snap, record.tic_index)
            if (record.rx_time, record.chip, record.code_frac, record.epoch, record.carr_cycles,
                    record.carr_phase) != (want.rx_time, want.chip, want.code_frac, want.epoch,
                                           want.carr_cycles, want.carr_phase):
                problems.append(f"ch{chan}: meas {record} expected {want}")
        if len(got) != 2:
            problems.append(f"ch{chan}: {len(got)} measurement records")
    check(problems)

    # one PPS edge per TIC, ring or no ring
    expected_edges = [bench.strobe_cycle(t) + 4 + 905 for t in tics]
    assert pps_edges == expected_edges, f"PPS at {pps_edges}, expected {expected_edges}"
