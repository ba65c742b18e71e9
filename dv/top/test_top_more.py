import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer

import cph_acq
import cph_records
from cph_bench import PERIOD_NS, Bench, check, compare_dumps, dumps_by_channel, run_model
from cph_cases import FAST_CA, FAST_L5, ca, l2c, l5, mixed_channels
from cph_chan import Update
from cph_codes import CA_G2_DELAY, SIG_CA, ca_g2_init
from cph_driver import (OP_ACQ, OP_ACQ_ABORT, REG, ST_ACQ_DONE, ST_AGC, ST_CMD_ERROR,
                        ST_DUMP_LOST, ST_MARK, ST_OVERRUN, ST_RECORD, ST_RING_DROP, ST_TIC, ST_TIC_SKIP,
                        cmd_word, slew_words)
from cph_synth import Satellite, carr_fcw, code_fcw, random_samples, synthesize

MARK_SATURATION = 255
PPS_LATENCY = 4


def steer_update(carr, code, slew=0, coh=None, sec=None):
    whole, frac = slew_words(slew)
    whole = whole - (1 << 32) if whole & (1 << 31) else whole
    return Update(carr, code, slew_chips=whole, slew_frac=frac, coh=coh, sec=sec)


def expected_mark(bench, edge_cycle, count):
    """Receiver time and cycle offset that a time-mark edge in edge_cycle must report."""
    first = bench.first_strobe if bench.playing else None
    if first is None or first == 0 or edge_cycle < first:
        return 0, MARK_SATURATION
    sample = min((edge_cycle - first) // bench.spacing, count - 1)
    return sample, min(edge_cycle - bench.strobe_cycle(sample), MARK_SATURATION)


def pps_expected(offset, frac):
    """PPS delay after the TIC strobe in whole cycles and the residual in 2^-16 cycle."""
    exact = 9 * ((offset << 16) + frac)
    rounded = (exact + (1 << 15)) >> 16
    return rounded, exact - (rounded << 16)


class EdgeLog:
    """First and last high cycle of every pulse on a testbench output."""

    def __init__(self, dut, name):
        self.dut = dut
        self.signal = getattr(dut, name)
        self.rise = getattr(dut, f"{name}_rise_cycle")
        self.fall = getattr(dut, f"{name}_fall_cycle")
        self.pulses = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.signal)
            await FallingEdge(self.signal)
            await RisingEdge(self.dut.clk)
            await RisingEdge(self.dut.clk)
            self.pulses.append((int(self.rise.value), int(self.fall.value)))

    def stop(self):
        self.task.cancel()


async def wait_irq(bench, limit):
    """Wait until irq_o is high; returns the first cycle it was high, or None after limit cycles."""
    dut = bench.dut
    if not int(dut.irq.value):
        await First(RisingEdge(dut.irq), Timer(limit * PERIOD_NS, unit="ns"))
    if not int(dut.irq.value):
        return None
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    return int(dut.irq_rise_cycle.value)


async def wait_bresp_exact(bench, count, limit=200_000):
    """Return in the cycle after the count-th write response, with its cycle."""
    dut = bench.dut
    deadline = bench.now() + limit
    while int(dut.bresp_count.value) < count:
        assert bench.now() < deadline, f"write response {count} never came"
        if int(dut.m_axi_bvalid.value):
            await RisingEdge(dut.clk)
        else:
            await First(RisingEdge(dut.m_axi_bvalid), Timer(limit * PERIOD_NS, unit="ns"))
    assert int(dut.bresp_count.value) == count, f"write response {count} passed unseen"
    await RisingEdge(dut.clk)
    return int(dut.last_bvalid_cycle.value)


# time marks


@cocotb.test()
async def test_time_marks(dut):
    """Time-mark edges before, on and between strobes and long after the last one."""
    bench = Bench(dut, seed=51)
    await bench.start()
    drv = bench.drv
    count = 3000
    samples_i, samples_q = random_samples(count, seed=51)
    bench.load(samples_i, samples_q)
    await bench.ring()
    await drv.write(REG["IRQ_ENABLE"], 1 << ST_MARK)

    edges = []
    edge = bench.now() + 40
    await bench.mark_at(edge)
    edges.append(edge)
    assert (await drv.reg("STATUS")) >> ST_MARK & 1, "mark status bit not set"
    assert await wait_irq(bench, 50) is not None, "irq_o low with the mark bit enabled"
    await drv.write(REG["STATUS"], 1 << ST_MARK)

    await bench.play()
    for k, offset in enumerate((0, 1, 2, 4, 5, 7, 8, 0)):
        edge = bench.strobe_cycle(300 + 170 * k) + offset
        await bench.mark_at(edge, width=2 + k % 4)
        edges.append(edge)
    last_strobe = bench.strobe_cycle(count - 1)
    await drv.wait_cycle(last_strobe - 20)
    for delay in (100, MARK_SATURATION, 600):
        await bench.mark_at(last_strobe + delay)
        edges.append(last_strobe + delay)
    await bench.cycles(500)

    records = [r for r in await drv.read_records() if r.rtype == cph_records.REC_MARK]
    assert await drv.reg("MARK_COUNT") == len(edges)
    assert await drv.reg("MARK_OVERRUN") == 0
    problems = []
    if len(records) != len(edges):
        problems.append(f"{len(records)} time-mark records for {len(edges)} edges")
    for index, (edge, record) in enumerate(zip(edges, records)):
        mark = cph_records.decode(record)
        want = expected_mark(bench, edge, count)
        got = (record.flags, record.chan, mark.mark_index, mark.rx_time, mark.cycle, mark.lost,
               record.beats[2] >> 8, record.beats[4:])
        if got != (0, 0, index, want[0], want[1], 0, 0, [0, 0, 0, 0]):
            problems.append(f"edge in cycle {edge}: flags {record.flags:#x} chan {record.chan} index "
                            f"{mark.mark_index} rx_time {mark.rx_time} cycle {mark.cycle} lost {mark.lost}"
                            f" tail {record.beats[4:]}, expected index {index} rx_time {want[0]}"
                            f" cycle {want[1]}")
    check(problems, bench.log)


@cocotb.test()
async def test_mark_queue_overrun(dut):
    """Marks pile up behind a stalled ring, the fifth one on is lost and counted, a disabled ring drops."""
    bench = Bench(dut, seed=52)
    await bench.start()
    drv = bench.drv
    count = 12_000
    samples_i, samples_q = random_samples(count, seed=52)
    bench.load(samples_i, samples_q)
    await bench.ring()
    await bench.play()

    # stall the write address channel
    bench.ram.aw_channel.pause = True
    bench.ram.w_channel.pause = True
    edges = []
    for k in range(12):
        edge = bench.strobe_cycle(200 + 40 * k) + k % 9
        await bench.mark_at(edge)
        edges.append(edge)
    await bench.cycles(200)
    lost = await drv.reg("MARK_OVERRUN")
    bench.log.info("12 marks behind a stalled ring, %d lost", lost)
    bench.ram.aw_channel.pause = False
    bench.ram.w_channel.pause = False
    await bench.cycles(2000)

    # a disabled ring drops the records but loses no mark
    await drv.write(REG["CTRL"], 0)
    dropped = await drv.reg("DROP_MARK")
    for k in range(3):
        edge = bench.strobe_cycle(1500 + 60 * k) + 3
        await bench.mark_at(edge)
        edges.append(edge)
    await bench.cycles(200)
    assert await drv.reg("DROP_MARK") == dropped + 3, "marks offered to a disabled ring not dropped"
    assert await drv.reg("MARK_OVERRUN") == lost, "a disabled ring lost marks in the queue"

    records = [r for r in await drv.read_records() if r.rtype == cph_records.REC_MARK]
    await drv.write(REG["CTRL"], 1)
    drv.ring_rd = 0
    await drv.write(REG["RING_RD"], 0)
    edge = bench.strobe_cycle(2000) + 6
    await bench.mark_at(edge)
    edges.append(edge)
    await bench.cycles(500)
    records += [r for r in await drv.read_records() if r.rtype == cph_records.REC_MARK]

    assert await drv.reg("MARK_COUNT") == len(edges)
    assert lost >= 1, "no mark lost behind a stalled ring"
    problems = []
    indices = [cph_records.decode(r).mark_index for r in records]
    kept = 12 - lost
    if len(records) != kept + 1:
        problems.append(f"{len(records)} records, expected {kept} from the stall and one after")
    if indices != sorted(set(indices)) or indices[-1:] != [len(edges) - 1]:
        problems.append(f"mark indices {indices}")
    for record in records:
        mark = cph_records.decode(record)
        want = expected_mark(bench, edges[mark.mark_index], count)
        missing = sum(1 for i in range(min(mark.mark_index, 12)) if i not in indices)
        if (mark.rx_time, mark.cycle, mark.lost) != (want[0], want[1], missing):
            problems.append(f"mark {mark.mark_index}: rx_time {mark.rx_time} cycle {mark.cycle} lost "
                            f"{mark.lost}, expected {want[0]} {want[1]} lost {missing}")
    bench.log.info("mark indices written %s", indices)
    check(problems, bench.log)


# interrupts


@cocotb.test()
async def test_coalescing(dut):
    """Record interrupt from COAL_TIMEOUT, COAL_THRESHOLD and both, RING_RD written around the expiry."""
    bench = Bench(dut, seed=53)
    await bench.start()
    drv = bench.drv
    samples_i, samples_q = random_samples(60_000, seed=53)
    bench.load(samples_i, samples_q)
    timeout = 3000
    await bench.ring(threshold=0, timeout=timeout)
    await drv.write(REG["IRQ_ENABLE"], 1 << ST_RECORD)
    cfg = ca(9, 0, code_fcw=FAST_CA)
    start = bench.sample_seeing(await drv.chan_open(0, cfg), 0)
    responses = int(dut.bresp_count.value)
    await bench.play()
    dump_cycles = [bench.strobe_cycle(d.sample) for d in run_model(bench, 0, cfg, start).dumps]
    bench.log.info("dump epochs %d cycles apart", dump_cycles[1] - dump_cycles[0])

    async def consume():
        await drv.read_records()
        # leave a few cycles after RING_RD, see test_clear_after_ring_rd
        await bench.cycles(4)
        await drv.write(REG["STATUS"], 1 << ST_RECORD)
        await bench.cycles(4)
        assert not int(dut.irq.value), "irq_o high with no unread record"

    # timeout alone, which gives the delay from the write response to irq_o
    responses += 1
    response = await wait_bresp_exact(bench, responses)
    assert await wait_irq(bench, timeout - 8) is None, "irq_o before COAL_TIMEOUT"
    rise = await wait_irq(bench, 100)
    assert rise is not None, "no irq_o after COAL_TIMEOUT"
    delay = rise - response
    bench.log.info("irq_o %d cycles after the write response with COAL_TIMEOUT %d", delay, timeout)
    assert timeout <= delay <= timeout + 8
    assert (await drv.reg("STATUS")) >> ST_RECORD & 1
    await consume()

    # RING_RD written around the expiry, the cycle at whose end the timer sets the status bit
    outcomes = []
    for offset in (-300, -1, 0, 1, 2):
        responses += 1
        response = await wait_bresp_exact(bench, responses)
        expiry = response + delay - 2
        done = await bench.write_at(expiry + offset - 1, REG["RING_RD"], drv.ring_rd)
        rise = await wait_irq(bench, timeout + 200)
        outcomes.append((done - expiry, rise - done if rise else None))
        restarted = done <= expiry
        want = done + timeout if restarted else expiry + 2
        if rise is None or not (want - 2 <= rise <= want + 6 if restarted else rise == want):
            bench.log.error("RING_RD written %d cycles from the expiry: irq_o in cycle %s, expected %s",
                            done - expiry, rise, f"about {want}" if restarted else want)
            outcomes[-1] += ("bad",)
        await consume()
    bench.log.info("RING_RD write offset from expiry and irq_o delay after it: %s", outcomes)

    # threshold alone
    await drv.write(REG["COAL_TIMEOUT"], 0)
    await drv.write(REG["COAL_THRESHOLD"], 3)
    for k in range(3):
        responses += 1
        response = await wait_bresp_exact(bench, responses)
        rise = await wait_irq(bench, 40)
        if k < 2:
            assert rise is None, f"irq_o with {k + 1} unread records and COAL_THRESHOLD 3"
        else:
            assert rise is not None and rise - response <= 8, "no irq_o at COAL_THRESHOLD"
    # the condition still holds, so a clear is undone at once
    await drv.write(REG["STATUS"], 1 << ST_RECORD)
    assert (await drv.reg("STATUS")) >> ST_RECORD & 1, "record bit stayed clear at the threshold"
    assert int(dut.irq.value)
    await consume()

    # both, whichever comes first
    await drv.write(REG["COAL_TIMEOUT"], 40_000)
    await drv.write(REG["COAL_THRESHOLD"], 2)
    responses += 1
    await wait_bresp_exact(bench, responses)
    assert await wait_irq(bench, 3000) is None
    responses += 1
    response = await wait_bresp_exact(bench, responses)
    rise = await wait_irq(bench, 40)
    assert rise is not None and rise - response <= 8, "threshold did not win over a long timeout"
    await consume()
    await drv.write(REG["COAL_TIMEOUT"], timeout)
    await drv.write(REG["COAL_THRESHOLD"], 5)
    responses += 1
    response = await wait_bresp_exact(bench, responses)
    rise = await wait_irq(bench, timeout + 100)
    assert rise is not None and timeout <= rise - response <= timeout + 8, "timeout did not win"
    await consume()
    assert not [o for o in outcomes if "bad" in o], f"RING_RD against the expiry: {outcomes}"


@cocotb.test()
async def test_irq_sources(dut):
    """IRQ_ENABLE masks, STATUS write-one-to-clear, and each source reaching irq_o."""
    bench = Bench(dut, seed=54)
    await bench.start()
    drv = bench.drv
    problems = []
    ident = await drv.reg("ID")
    if ident != 0xC9A5_4F01:
        problems.append(f"ID {ident:#010x}, expected 0xc9a54f01")
    samples_i, samples_q = random_samples(16_000, seed=54)
    bench.load(samples_i, samples_q)
    await bench.ring()

    async def expect(bit, what):
        status = await drv.reg("STATUS")
        if not status >> bit & 1:
            problems.append(f"{what}: STATUS {status:#x} without bit {bit}")
            return
        if int(dut.irq.value):
            problems.append(f"{what}: irq_o high with IRQ_ENABLE 0")
        done = await bench.write_at(bench.now() + 10, REG["IRQ_ENABLE"], 1 << bit)
        rise = await wait_irq(bench, 20)
        if rise is None or rise - done > 3:
            problems.append(f"{what}: enable written in cycle {done}, irq_o rose in {rise}")
        await bench.cycles(50)
        if not int(dut.irq.value):
            problems.append(f"{what}: irq_o not held")
        await drv.write(REG["STATUS"], 0)
        before = await drv.reg("STATUS")
        if not before >> bit & 1:
            problems.append(f"{what}: cleared by a write of zero")
        await drv.write(REG["STATUS"], 1 << bit)
        await bench.cycles(3)
        after = await drv.reg("STATUS")
        if after >> bit & 1 or int(dut.irq.value):
            problems.append(f"{what}: bit or irq_o not cleared by a write of one")
        if after & before & ~(1 << bit) != before & ~(1 << bit):
            problems.append(f"{what}: clearing bit {bit} took STATUS from {before:#x} to {after:#x}")
        await drv.write(REG["IRQ_ENABLE"], 0)

    await drv.write(REG["IRQ_ENABLE"], 0x7FF)
    await bench.cycles(3)
    if await drv.reg("STATUS") != 0 or int(dut.irq.value):
        problems.append("status or irq_o set after reset")
    await drv.write(REG["IRQ_ENABLE"], 0)

    _, error = await drv.probe(REG["CMD"], True, cmd_word(0))
    if not error:
        problems.append("opcode 0 completed without PSLVERR")
    await expect(ST_CMD_ERROR, "command error")
    await drv.write(REG["AGC_WINDOW"], 200)
    await bench.play(extra_after=500, extra_gap=3)
    await bench.wait_sample(900)
    await drv.write(REG["AGC_WINDOW"], 0)
    await expect(ST_OVERRUN, "sample overrun")
    await expect(ST_AGC, "AGC window")
    await drv.tic(0, bench.current_sample() + 300)
    await bench.wait_sample(bench.current_sample() + 400)
    await expect(ST_TIC, "TIC")
    await bench.mark_at(bench.now() + 30)
    await expect(ST_MARK, "time mark")

    # a stalled ring keeps the record flag set, so the next dump is lost
    cfg = ca(12, 1, code_fcw=0xF000_0000)
    await drv.chan_open(7, cfg)
    bench.ram.aw_channel.pause = True
    for _ in range(40):
        await bench.cycles(2000)
        if (await drv.reg("STATUS")) >> ST_DUMP_LOST & 1:
            break
    lost = await drv.chan_reg(7, "LOST")
    bench.ram.aw_channel.pause = False
    await expect(ST_DUMP_LOST, "dump lost")
    await drv.chan_close(7)
    await bench.cycles(3000)
    if lost == 0:
        problems.append("LOST still zero after the dump-lost status bit")
    dumps = [cph_records.decode(r) for r in await drv.read_records() if r.rtype == cph_records.REC_DUMP]
    if not any(d.lost for d in dumps):
        problems.append("no dump record carries the lost flag")
    check(problems, bench.log)



@cocotb.test()
async def test_clear_after_ring_rd(dut):
    """A STATUS clear right after the RING_RD write that empties the ring stays cleared."""
    bench = Bench(dut, seed=60)
    await bench.start()
    drv = bench.drv
    samples_i, samples_q = random_samples(12_000, seed=60)
    bench.load(samples_i, samples_q)
    await bench.ring(threshold=1)
    await drv.write(REG["IRQ_ENABLE"], 1 << ST_RECORD)
    cfg = ca(3, 0, code_fcw=0xF000_0000)
    start = bench.sample_seeing(await drv.chan_open(0, cfg), 0)
    await bench.play()
    dumps = run_model(bench, 0, cfg, start).dumps
    problems = []
    for gap, dump in zip((0, 1, 2, 0), dumps):
        await bench.wait_sample(dump.sample + 200)
        write_index = await drv.reg("RING_WR")
        if not (await drv.reg("STATUS")) >> ST_RECORD & 1:
            problems.append(f"no record bit with {write_index - drv.ring_rd} unread records")
        done = await bench.apb_writes([(REG["RING_RD"], write_index), (REG["STATUS"], 1 << ST_RECORD)], gap)
        drv.ring_rd = write_index
        await bench.cycles(4)
        status = await drv.reg("STATUS")
        bench.log.info("RING_RD written in cycle %d, STATUS cleared in %d: STATUS %#x irq_o %d", done[0],
                       done[1], status, int(dut.irq.value))
        if status >> ST_RECORD & 1 or int(dut.irq.value):
            problems.append(f"clear {done[1] - done[0]} cycles after RING_RD left STATUS {status:#x}")
            await drv.write(REG["STATUS"], 1 << ST_RECORD)
    check(problems, bench.log)


@cocotb.test()
async def test_ring_rd_every_access(dut):
    """RING_RD written in every APB access for 10,000 cycles while dump, TIC and acquisition records flow."""
    bench = Bench(dut, seed=62)
    await bench.start()
    drv = bench.drv
    samples_i, samples_q = random_samples(169_000, seed=62)
    bench.load(samples_i, samples_q)
    await bench.ring()
    await bench.play()
    await bench.wait_sample(100)

    # capture, then a search of one Doppler bin whose record is taken 64,380 cycles after the capture
    step = cph_acq.doppler_fcw(500.0)
    search = dict(g2=ca_g2_init(CA_G2_DELAY[11]), dopp_start=step, dopp_step=step, dopp_count=1,
                  coh=0, ncoh=1, shift=1)
    await drv.acq(band=0, capture=True, **search)
    await bench.cycles(100)
    capture_start = await drv.reg("ACQ_CAP_LO") | (await drv.reg("ACQ_CAP_HI")) << 32
    record_due = bench.strobe_cycle(capture_start + 160_000) + acq_search_cycles(1, 4000)
    window_start = record_due - 4000
    window_sample = (window_start - bench.first_strobe) // bench.spacing

    # dumps of twelve channels and a TIC set every 400 samples from shortly before the window
    await bench.wait_sample(window_sample - 3000)
    cfgs = mixed_channels(np.random.default_rng(62), count=12)
    starts = {}
    for chan, cfg in enumerate(cfgs):
        starts[chan] = bench.sample_seeing(await drv.chan_open(chan, cfg), chan)
    tics = list(range(window_sample - 1000, samples_i.shape[0], 400))
    await drv.tic(400, tics[0])
    records = await drv.read_records()

    await drv.wait_cycle(window_start)
    window_from = await drv.reg("RING_WR")
    done = await bench.apb_writes([(REG["RING_RD"], drv.ring_rd)] * 5000)
    window_to = await drv.reg("RING_WR")
    problems = []
    if any(b - a != 2 for a, b in zip(done, done[1:])):
        problems.append("RING_RD writes not back to back")
    in_window = []
    index = window_from
    while index != window_to:
        in_window.append(cph_records.decode(cph_records.parse(drv.ring_slot(index))))
        index = (index + 1) % drv.ring_size
    kinds = {kind.__name__: sum(isinstance(r, kind) for r in in_window)
             for kind in (cph_records.DumpRecord, cph_records.TicRecord, cph_records.MeasRecord,
                          cph_records.AcqRecord)}
    bench.log.info("RING_RD written from cycle %d to %d, acquisition record due in cycle %d, "
                   "records visible meanwhile: %s", done[0], done[-1], record_due, kinds)
    if not all(kinds.values()):
        problems.append(f"records made visible while RING_RD was written: {kinds}")

    await bench.wait_play_done()
    records += await drv.read_records()
    decoded = [cph_records.decode(r) for r in records]

    # dumps
    seen = dumps_by_channel(decoded)
    for chan, cfg in enumerate(cfgs):
        problems += compare_dumps(bench.log, chan, run_model(bench, chan, cfg, starts[chan]).dumps,
                                  seen.get(chan, []))

    # TIC sets
    marks = [r for r in decoded if isinstance(r, cph_records.TicRecord)]
    meas = [r for r in decoded if isinstance(r, cph_records.MeasRecord)]
    if [m.rx_time for m in marks] != tics or any(m.count != 13 for m in marks):
        problems.append(f"TIC records at {[m.rx_time for m in marks]}, expected {tics}")
    for chan, cfg in enumerate(cfgs):
        snaps = run_model(bench, chan, cfg, starts[chan], tics=tics).snaps
        got = [r for r in meas if r.chan == chan]
        if len(got) != len(tics):
            problems.append(f"ch{chan}: {len(got)} measurement records, expected {len(tics)}")
        for snap, record in zip(snaps, got):
            want = cph_records.expected_meas(snap, record.tic_index)
            fields = ("rx_time", "chip", "code_frac", "epoch", "carr_cycles", "carr_phase", "code_fcw",
                      "carr_fcw")
            if ([getattr(record, f) for f in fields] != [getattr(want, f) for f in fields]
                    or record.flags & 3 != want.flags):
                problems.append(f"ch{chan}: meas {record} expected {want}")

    # acquisition
    snap_i, snap_q = cph_acq.decimate(samples_i[:, 0], samples_q[:, 0], capture_start, 1)
    expected = cph_acq.search(snap_i, snap_q, search["g2"], step, step, 1, capture_start=capture_start)
    problems += compare_acq(bench.log, expected, acq_records(records))

    drops = [await drv.reg(name) for name in ("DROP_DUMP", "DROP_MEAS", "DROP_ACQ", "DROP_MARK")]
    status = await drv.reg("STATUS")
    skipped = await drv.reg("TIC_SKIPPED")
    if any(drops) or skipped or status & (1 << ST_RING_DROP | 1 << ST_TIC_SKIP | 1 << ST_DUMP_LOST):
        problems.append(f"drops {drops}, TICs skipped {skipped}, STATUS {status:#x}")
    check(problems, bench.log, 12)


# PPS


@cocotb.test()
async def test_pps_offsets(dut):
    """pps_o rise cycle and width for whole and fractional offsets, the residual in the TIC record."""
    bench = Bench(dut, seed=55)
    await bench.start()
    drv = bench.drv
    samples_i, samples_q = random_samples(7_000, seed=55)
    bench.load(samples_i, samples_q)
    await bench.ring()
    log = EdgeLog(dut, "pps")
    await bench.play()
    tics = []
    expected = []

    # every other TIC index places an edge
    sample = 400
    await drv.tic(500, sample, pps_offset=20, pps_frac=0x1234, pps_width=6, pps_tics=2)
    delay, residual = pps_expected(20, 0x1234)
    for k in range(4):
        tic = sample + 500 * k
        has_pps = k % 2 == 0
        tics.append((tic, k, residual if has_pps else None))
        if has_pps:
            rise = bench.strobe_cycle(tic) + PPS_LATENCY + delay
            expected.append((rise, rise + 5))
    await bench.wait_sample(sample + 1600)
    tic_count = await drv.reg("TIC_COUNT")
    await drv.tic(0, 0, enable=False)

    # single TICs, their index is left to test_tic_index_rearm
    settings = [(0, 0, 1), (3, 0x8000, 2), (10, 0x2000, 0), (7, 0xE000, 5), (100, 0x5555, 17),
                (40, 0x0001, 3), (0, 0xFFFF, 1)]
    sample += 2000
    for offset, frac, width in settings:
        await drv.tic(0, sample, pps_offset=offset, pps_frac=frac, pps_width=width, pps_tics=1)
        delay, residual = pps_expected(offset, frac)
        rise = bench.strobe_cycle(sample) + PPS_LATENCY + delay
        expected.append((rise, rise + max(width, 1) - 1))
        tics.append((sample, None, residual))
        await bench.wait_sample(sample + offset + 40)
        sample += offset + 300
    await bench.cycles(2000)
    log.stop()

    problems = []
    if tic_count != 4:
        problems.append(f"TIC_COUNT {tic_count} after four TICs of the last schedule")
    if log.pulses != expected:
        problems.append(f"pps_o pulses {log.pulses}, expected {expected}")
    marks = [r for r in await bench.records() if isinstance(r, cph_records.TicRecord)]
    if len(marks) != len(tics):
        problems.append(f"{len(marks)} TIC records for {len(tics)} TICs")
    for mark, (tic, index, residual) in zip(marks, tics):
        if index is None:
            index = mark.tic_index
        want = (index, tic, residual is not None, residual or 0, (residual is not None) << 1 | 1, 1)
        got = (mark.tic_index, mark.rx_time, mark.pps, mark.residual, mark.flags, mark.count)
        if got != want:
            problems.append(f"TIC {index}: (index, rx_time, pps, residual, flags, count) {got}, expected {want}")
    check(problems, bench.log)


@cocotb.test()
async def test_pps_ring_stopped(dut):
    """The PPS keeps its cycle while the ring is stalled, disabled and back, and stalled TICs are skipped."""
    bench = Bench(dut, seed=56)
    await bench.start()
    drv = bench.drv
    rng = np.random.default_rng(56)
    cfgs = [ca(1 + k, k % 3, code_fcw=int(rng.integers(0x5000_0000, 0xF000_0000))) for k in range(6)]
    for cfg in cfgs:
        cfg.rec_en = False
    chans = [0, 8, 9, 20, 27, 35]
    samples_i, samples_q = random_samples(9_000, seed=56)
    bench.load(samples_i, samples_q)
    await bench.ring()
    await drv.write(REG["IRQ_ENABLE"], 1 << ST_TIC_SKIP)
    starts = {}
    for chan, cfg in zip(chans, cfgs):
        starts[chan] = bench.sample_seeing(await drv.chan_open(chan, cfg), chan)
    log = EdgeLog(dut, "pps")
    period = 400
    tics = [600 + period * k for k in range(20)]
    await drv.tic(period, tics[0], pps_offset=50, pps_frac=0x4000, pps_width=4, pps_tics=1)
    bench.ram.aw_channel.pause = True
    await bench.play()

    await bench.wait_sample(tics[5] + 10)
    skipped = await drv.reg("TIC_SKIPPED")
    assert skipped >= 3, f"TIC_SKIPPED {skipped} with a stalled ring"
    assert int(dut.irq.value), "TIC-skipped status did not reach irq_o"
    bench.ram.aw_channel.pause = False
    await bench.wait_sample(tics[7] + 10)
    await drv.write(REG["CTRL"], 0)
    await bench.wait_sample(tics[11] + 10)
    dropped = await drv.reg("DROP_MARK")
    assert dropped >= 3, f"DROP_MARK {dropped} with the ring disabled"
    await drv.write(REG["CTRL"], 1)
    drv.ring_rd = 0
    await drv.write(REG["RING_RD"], 0)
    await bench.wait_sample(tics[-1] + 200)
    await drv.tic(0, 0, enable=False)
    log.stop()

    delay, residual = pps_expected(50, 0x4000)
    rises = [bench.strobe_cycle(t) + PPS_LATENCY + delay for t in tics]
    expected = [(rise, rise + 3) for rise in rises]
    assert log.pulses == expected, f"pps_o pulses {log.pulses}, expected {expected}"

    records = await bench.records()
    marks = [r for r in records if isinstance(r, cph_records.TicRecord)]
    meas = [r for r in records if isinstance(r, cph_records.MeasRecord)]
    problems = []
    late = [m for m in marks if m.rx_time >= tics[12]]
    if [m.rx_time for m in late] != tics[12:]:
        problems.append(f"TIC records after the ring came back at {[m.rx_time for m in late]}")
    for mark in late:
        index = tics.index(mark.rx_time)
        if (mark.tic_index, mark.pps, mark.residual, mark.count) != (index, True, residual, 7):
            problems.append(f"TIC {index}: {mark}")
        rows = [r for r in meas if r.tic_index == mark.tic_index]
        if [r.chan for r in rows] != chans:
            problems.append(f"TIC {index}: measurement records of channels {[r.chan for r in rows]}")
        for row in rows:
            snap = run_model(bench, row.chan, cfgs[chans.index(row.chan)], starts[row.chan],
                             tics=[mark.rx_time]).snaps[0]
            want = cph_records.expected_meas(snap, mark.tic_index)
            if (row.rx_time, row.chip, row.code_frac, row.epoch, row.carr_cycles, row.carr_phase) != (
                    want.rx_time, want.chip, want.code_frac, want.epoch, want.carr_cycles, want.carr_phase):
                problems.append(f"ch{row.chan} TIC {index}: {row} expected {want}")
    skipped_total = await drv.reg("TIC_SKIPPED")
    bench.log.info("%d TICs skipped behind the stalled ring, %d in all", skipped, skipped_total)
    for mark in marks:
        if mark.skipped > skipped_total:
            problems.append(f"TIC {mark.tic_index} reports {mark.skipped} skipped")
    check(problems, bench.log, 10)



@cocotb.test()
async def test_tic_index_rearm(dut):
    """The TIC index restarts at each arm and PPS_TICS follows it, while TIC_COUNT counts on from reset."""
    bench = Bench(dut, seed=61)
    await bench.start()
    drv = bench.drv
    samples_i, samples_q = random_samples(3_600, seed=61)
    bench.load(samples_i, samples_q)
    await bench.ring()
    log = EdgeLog(dut, "pps")
    await bench.play()
    delay, residual = pps_expected(10, 0)
    tics = []
    for first in (400, 1600):
        await drv.tic(300, first, pps_offset=10, pps_width=2, pps_tics=2)
        for k in range(3):
            tic = first + 300 * k
            await bench.wait_sample(tic - 100)
            tics.append((tic, k, await drv.reg("TIC_COUNT")))
        await bench.wait_sample(first + 700)
        await drv.tic(0, 0, enable=False)
    await bench.cycles(500)
    log.stop()

    expected = []
    for tic, index, _ in tics:
        if index % 2 == 0:
            rise = bench.strobe_cycle(tic) + PPS_LATENCY + delay
            expected.append((rise, rise + 1))
    marks = [r for r in await bench.records() if isinstance(r, cph_records.TicRecord)]
    got = [(m.rx_time, m.tic_index, m.pps) for m in marks]
    want = [(tic, index, index % 2 == 0) for tic, index, _ in tics]
    counts = [count for _, _, count in tics]
    bench.log.info("TIC_COUNT before each TIC %s", counts)
    problems = []
    if counts != list(range(len(tics))):
        problems.append(f"TIC_COUNT before each TIC {counts}, expected {list(range(len(tics)))}")
    if got != want:
        problems.append(f"TIC records (rx_time, index, pps) {got}, expected {want}")
    if log.pulses != expected:
        problems.append(f"pps_o pulses {log.pulses}, expected {expected}")
    check(problems, bench.log)


# coherent length and secondary index


@cocotb.test()
async def test_steer_coherent_secondary(dut):
    """STEER through every coherent length and to new secondary indices with NH codes, bit-exact."""
    bench = Bench(dut, seed=57)
    await bench.start()
    drv = bench.drv
    samples_i, samples_q = random_samples(40_000, seed=57)
    bench.load(samples_i, samples_q)
    await bench.ring(size=2048)
    chans = {
        2: l5(1, 2, code_fcw=FAST_L5, code_len=400, short_len=300, nh_data=0x35035, nh_pilot=0x4D3CA),
        15: l5(2, 0, code_fcw=0xB000_0000, code_len=330, short_len=200, nh_data=0xA5F0F, nh_pilot=0x0FF05,
               half=0x1000_0000),
        19: ca(6, 1, code_fcw=0xF000_0000, half=0x2000_0000),
        28: l2c(band=2, code_fcw=0xF800_0000, short_len=600, code_len=1500),
    }
    chans[19].code_len = 420
    chans[19].nh_data = 0x6B2C1
    chans[28].nh_data = 0xC3A55
    chans[28].nh_pilot = 0x1E0F7
    plans = {
        2: [(1, None, 0), (2, None, 3.5), (3, None, 0), (4, None, -2.25), (5, None, 0), (2, 7, 0),
            (None, 13, 1.0), (0, 19, 0), (3, 0, 0)],
        15: [(5, 4, 0), (1, None, 0), (4, 15, 0), (None, 3, 0.75), (2, None, 0)],
        19: [(2, 1, 0), (3, None, 0), (None, 18, -0.5), (1, None, 0), (4, 5, 0)],
        28: [(1, None, 0), (3, 11, 0), (None, 2, 2.0)],
    }
    starts = {}
    for chan, cfg in chans.items():
        starts[chan] = bench.sample_seeing(await drv.chan_open(chan, cfg), chan)
    await bench.play()

    posts = {chan: [] for chan in chans}
    next_post = {chan: 800 for chan in chans}
    last_sample = samples_i.shape[0] - 2500
    while True:
        ready = [c for c in chans if len(posts[c]) < len(plans[c]) and next_post[c] < last_sample]
        if not ready:
            break
        chan = min(ready, key=lambda c: next_post[c])
        cfg = chans[chan]
        await bench.wait_sample(next_post[chan])
        step = len(posts[chan])
        coh, sec, slew = plans[chan][step]
        carr = cfg.carr_fcw - 0x300 * (step + 1)
        code = cfg.code_fcw + 5 * (step + 1)
        done = await drv.chan_steer(chan, carr, code, slew, coh=coh, sec=sec)
        posts[chan].append((bench.sample_seeing(done, chan), steer_update(carr, code, slew, coh, sec)))
        applied = run_model(bench, chan, cfg, starts[chan], posts=posts[chan]).applied
        next_post[chan] = applied[-1][0] + 100 if len(applied) == len(posts[chan]) else last_sample
    await bench.wait_play_done()

    seen = dumps_by_channel(await bench.records())
    problems = []
    for chan, cfg in chans.items():
        result = run_model(bench, chan, cfg, starts[chan], posts=posts[chan])
        if len(result.applied) != len(plans[chan]):
            problems.append(f"ch{chan}: only {len(result.applied)} of {len(plans[chan])} updates applied "
                            "inside the run")
        bench.log.info("ch%d: %d dumps, updates applied at samples %s", chan, len(result.dumps),
                       [a[0] for a in result.applied])
        problems += compare_dumps(bench.log, chan, result.dumps, seen.get(chan, []))
        applied_epoch = await drv.chan_reg(chan, "APPLIED_EPOCH")
        if result.applied and applied_epoch != result.applied[-1][1]:
            problems.append(f"ch{chan}: APPLIED_EPOCH {applied_epoch}, expected {result.applied[-1][1]}")
    check(problems)


# acquisition


def acq_records(records):
    return [cph_records.decode(r) for r in records if r.rtype == cph_records.REC_ACQ]


def compare_acq(log, expected, seen):
    problems = []
    if len(seen) != len(expected):
        problems.append(f"{len(seen)} acquisition records, expected {len(expected)}")
    for want, got in zip(expected, seen):
        fields = ("bin_index", "bins", "capture_start", "peak_bin", "peak", "second_bin", "second",
                  "bin_fcw", "mean", "g2_init")
        diff = [f"{name} {getattr(got, name)} expected {getattr(want, name)}" for name in fields
                if getattr(got, name) != getattr(want, name)]
        if got.flags != int(want.last):
            diff.append(f"flags {got.flags:#x} expected {int(want.last):#x}")
        if diff:
            problems.append(f"Doppler bin {want.bin_index}: " + ", ".join(diff))
    for p in problems[:8]:
        log.error(p)
    return problems


def acq_search_cycles(bins, length):
    """cycles of a search of `bins` Doppler bins with passes of `length` cycles, records accepted at once"""
    return 16 * bins * length + 380


async def records_until_search_ends(bench, drv):
    records = []
    for _ in range(100):
        await bench.cycles(5000)
        records += await drv.read_records()
        if not (await drv.reg("ACQ_STATUS")) & 1:
            break
    return records


def signed32(value):
    value &= 0xFFFF_FFFF
    return value - (1 << 32) if value >> 31 else value


@cocotb.test()
async def test_acquisition_handover(dut):
    """Capture a C/A satellite, search three Doppler bins bit-exact, then track it from the found code bin."""
    bench = Bench(dut, seed=58)
    await bench.start()
    drv = bench.drv
    prn = 7
    doppler = 1100.0
    delay_chips = 611.37
    sat = Satellite(SIG_CA, 0, 0x3FF, ca_g2_init(CA_G2_DELAY[prn]), delay_chips=delay_chips,
                    doppler_hz=doppler, cn0_dbhz=50.0, seed=58)
    count = 232_000
    samples_i, samples_q = synthesize([sat], count, seed=58)
    bench.load(samples_i, samples_q)
    await bench.ring()
    await drv.write(REG["IRQ_ENABLE"], 1 << ST_ACQ_DONE)
    await bench.play()
    await bench.wait_sample(100)

    # capture and search
    step = cph_acq.doppler_fcw(500.0)
    search = dict(g2=ca_g2_init(CA_G2_DELAY[prn]), dopp_start=step, dopp_step=step, dopp_count=3,
                  coh=0, ncoh=1, shift=1)
    await drv.acq(band=0, capture=True, **search)
    status = await drv.reg("ACQ_STATUS")
    assert status & 7 == 3, f"ACQ_STATUS {status:#x} during the capture"
    await drv.acq(band=0, capture=True, error=True, **search)
    err = await drv.reg("CMD_ERR")
    assert (err & 0xF, err >> 4 & 0xF) == (6, OP_ACQ), f"CMD_ERR {err:#x} for ACQ during a capture"
    capture_start = await drv.reg("ACQ_CAP_LO") | (await drv.reg("ACQ_CAP_HI")) << 32
    assert 100 <= capture_start <= 140, f"capture start {capture_start}"

    # open the tracking channel before the search ends so that its first epoch comes soon after
    chan = 22
    cfg = ca(prn, 0, code_fcw(SIG_CA, 0), 0, 0x8000_0000)
    await bench.wait_sample(capture_start + 150_000)
    start = bench.sample_seeing(await drv.chan_open(chan, cfg), chan)

    records = await records_until_search_ends(bench, drv)
    search_cycles = await drv.reg("ACQ_CYCLES")
    status = await drv.reg("ACQ_STATUS")
    seen = acq_records(records)
    snap_i, snap_q = cph_acq.decimate(samples_i[:, 0], samples_q[:, 0], capture_start, 1)
    expected = cph_acq.search(snap_i, snap_q, search["g2"], step, step, 3, capture_start=capture_start)
    problems = compare_acq(bench.log, expected, seen)
    if status & 7 != 4:
        problems.append(f"ACQ_STATUS {status:#x} after the search")
    if search_cycles != acq_search_cycles(3, 4000):
        problems.append(f"ACQ_CYCLES {search_cycles}, expected {acq_search_cycles(3, 4000)}")
    if not (await drv.reg("STATUS")) >> ST_ACQ_DONE & 1 or not int(dut.irq.value):
        problems.append("acquisition-done status did not reach irq_o")

    # detection against the truth
    rate = 1.023e6 / 40e6 * (1 + doppler / 1575.42e6)
    chip0_delay = ((-delay_chips - capture_start * rate) % 1023) / rate
    true_bin = cph_acq.true_code_bin(chip0_delay)
    best = max(expected, key=lambda r: r.peak)
    bin_error = min(abs(best.peak_bin - true_bin), 4000 - abs(best.peak_bin - true_bin))
    bench.log.info("peak %d at code bin %d Doppler bin %d, second %d, mean %d; truth code bin %.1f",
                   best.peak, best.peak_bin, best.bin_index, best.second, best.mean, true_bin)
    if bin_error > 1 or best.bin_index != 1:
        problems.append(f"search found code bin {best.peak_bin} Doppler bin {best.bin_index}, "
                        f"truth {true_bin:.1f} and 1")
    if not best.peak > 4 * best.second > 0 or not best.second > best.mean:
        problems.append(f"peak {best.peak}, second {best.second}, mean {best.mean} not consistent")

    # hand over with the found Doppler and code phase
    found_hz = signed32(best.bin_fcw) / 2**32 * cph_acq.ACQ_RATE
    track_rate = 1.023e6 / 40e6 * (1 + found_hz / 1575.42e6)
    slew = ((start - capture_start - (10 * best.peak_bin + 4.5)) * track_rate) % 1023
    carr = carr_fcw(found_hz)
    code = code_fcw(SIG_CA, 0, found_hz)
    done = await drv.chan_steer(chan, carr, code, slew)
    posts = [(bench.sample_seeing(done, chan), steer_update(carr, code, slew))]
    bench.log.info("STEER with %.1f Hz and a slew of %.3f chips posted at sample %d", found_hz, slew,
                   posts[0][0])

    # search one Doppler bin of the held snapshot
    await drv.acq(band=0, capture=False, **dict(search, dopp_count=1))
    new = await records_until_search_ends(bench, drv)
    records += new
    reuse = acq_records(new)
    search_cycles = await drv.reg("ACQ_CYCLES")
    problems += compare_acq(bench.log, cph_acq.search(snap_i, snap_q, search["g2"], step, step, 1,
                                                      capture_start=capture_start), reuse)
    if search_cycles != acq_search_cycles(1, 4000):
        problems.append(f"ACQ_CYCLES {search_cycles} on the snapshot, expected {acq_search_cycles(1, 4000)}")

    # search the same snapshot for another satellite and abort it after its first record
    other = dict(search, g2=ca_g2_init(CA_G2_DELAY[19]), dopp_count=8)
    await drv.acq(band=0, capture=False, **other)
    aborted = []
    for _ in range(100):
        await bench.cycles(4000)
        records += await drv.read_records()
        aborted = [r for r in acq_records(records) if r.g2_init == other["g2"]]
        if aborted:
            break
    await drv.command(OP_ACQ_ABORT)
    await bench.cycles(50)
    status = await drv.reg("ACQ_STATUS")
    if status & 7 != 4:
        problems.append(f"ACQ_STATUS {status:#x} after ACQ_ABORT")
    await bench.cycles(150_000)
    await bench.wait_play_done()
    records += await drv.read_records()
    aborted = [r for r in acq_records(records) if r.g2_init == other["g2"]]
    if not 1 <= len(aborted) <= 2 or any(r.flags for r in aborted):
        problems.append(f"aborted search wrote {len(aborted)} records, flags {[r.flags for r in aborted]}")
    want = cph_acq.search(snap_i, snap_q, other["g2"], step, step, 8, capture_start=capture_start)
    problems += compare_acq(bench.log, want[:len(aborted)], aborted)

    # the tracking dumps are bit-exact and the prompt shows the peak once the slew is done
    result = run_model(bench, chan, cfg, start, posts=posts)
    dumps = dumps_by_channel([cph_records.decode(r) for r in records if r.rtype == cph_records.REC_DUMP])
    problems += compare_dumps(bench.log, chan, result.dumps, dumps.get(chan, []))
    assert len(result.dumps) >= 2 and result.applied, "the run ends before the steered dump"
    power = [[s[0] ** 2 + s[1] ** 2 for s in d.sums[:3]] for d in result.dumps]
    bench.log.info("dump powers early, prompt, late: %s", power)
    before, after = power[0], power[-1]
    if not (after[1] > 20 * before[1] and after[1] > after[0] and after[1] > after[2]):
        problems.append(f"prompt power {after} after the handover, {before} before")
    check(problems)


@cocotb.test()
async def test_acq_commands(dut):
    """ACQ argument checks, ACQ while capturing, and ACQ_ABORT of a capture."""
    bench = Bench(dut, seed=59)
    await bench.start()
    drv = bench.drv
    samples_i, samples_q = random_samples(6000, seed=59)
    bench.load(samples_i, samples_q)
    await bench.ring()
    problems = []

    async def rejected(code, what, **kwargs):
        await drv.acq(error=True, **kwargs)
        err = await drv.reg("CMD_ERR")
        if (err & 0xF, err >> 4 & 0xF) != (code, OP_ACQ):
            problems.append(f"{what}: CMD_ERR {err:#x}, expected code {code}")
        await drv.write(REG["CMD_ERR"], 0)

    await rejected(7, "search without a snapshot", capture=False, dopp_count=1)
    await rejected(7, "no Doppler bins", capture=True, dopp_count=0)
    await rejected(7, "8 ms of coherent and non-coherent length", capture=True, coh=2, ncoh=2,
                   dopp_count=1)
    if await drv.reg("ACQ_STATUS") != 0:
        problems.append("a rejected ACQ changed ACQ_STATUS")

    await bench.play()
    await bench.wait_sample(200)
    await drv.write(REG["STATUS"], 0x7FF)
    await drv.acq(band=2, capture=True, dopp_count=2)
    await rejected(6, "ACQ during a capture", band=0, capture=True, dopp_count=1)
    await rejected(6, "search during a capture", band=0, capture=False, dopp_count=1)
    await bench.wait_sample(2000)
    if (await drv.reg("ACQ_STATUS")) & 7 != 3:
        problems.append("capture not running")
    await drv.command(OP_ACQ_ABORT)
    await bench.cycles(20)
    status = await drv.reg("ACQ_STATUS")
    if status & 7:
        problems.append(f"ACQ_STATUS {status:#x} after aborting the capture")
    if not (await drv.reg("STATUS")) >> ST_ACQ_DONE & 1:
        problems.append("no acquisition-done status after the abort")
    await rejected(7, "search of an aborted capture", capture=False, dopp_count=1)
    await bench.wait_play_done()
    if acq_records(await drv.read_records()):
        problems.append("an aborted capture wrote acquisition records")
    if await drv.reg("DROP_ACQ"):
        problems.append("acquisition records dropped")
    check(problems, bench.log)
