import cocotb
import numpy as np

import aj_model as am
from aj_bench import (LIVE_CYCLES, REG, Bench, Command, band_reg, check, event_reg, merge, place,
                      stats_addresses)
import aj_signals as sig
from aj_cases import MODES, OFF, QUICK_NOTCH, band_writes, mixed, mixed_band


async def configure(bench, fields_by_band, load_gain=True):
    for band, fields in enumerate(fields_by_band):
        for addr, data in band_writes(band, fields):
            await bench.write(addr, data)
    await bench.write(REG["COMMIT"], 0x7 | int(load_gain) << 4)


def direct_output(adc_i, adc_q, gain):
    """Output of a band with every stage off: the gain stage alone, on the ADC sample."""
    shift = 25 - (gain >> 4)
    mantissa = am.MANTISSA[gain & 15]
    half = 1 << (shift - 1)
    out_i = np.clip(((adc_i << 3) * mantissa + half) >> shift, -8, 7)
    out_q = np.clip(((adc_q << 3) * mantissa + half) >> shift, -8, 7)
    return (out_i & 0xF) << 4 | (out_q & 0xF)


async def run_and_check(bench, adc_i, adc_q, gaps, start, commands):
    """Run the commands over the samples and check the accesses, the outputs and the bench."""
    run = bench.prepare(adc_i, adc_q, gaps, start, commands)
    problems = []
    await bench.play_and_check(run, problems)
    check(problems, bench.log)


@cocotb.test()
async def test_latency_every_mode(dut):
    """Every mode puts sample m out at output index m + 15, bit-exact with the model."""
    bench = Bench(dut, seed=10)
    await bench.start()
    problems = []
    count = 1200
    for k, (mode, fields) in enumerate(MODES.items()):
        await configure(bench, [fields] * 3)
        adc_i, adc_q = mixed(count, seed=100 + k)
        # an impulse well above everything else on L1
        adc_i[600, 0], adc_q[600, 0] = 2000, -1500
        run = await bench.play(adc_i, adc_q, np.full(count, 9 + k % 2))
        expected = bench.expect(run)
        before = len(problems)
        bench.check_outputs(run, expected, problems)
        if mode == "all off":
            # independent of the model: the gain stage alone, fifteen samples late
            want = direct_output(adc_i[:, 0], adc_q[:, 0], fields["gain"])
            seen = run.out_words[am.LATENCY:, ] & 0xFF if len(run.out_words) == count else None
            if seen is None or not np.array_equal(seen, want[:count - am.LATENCY]):
                problems.append("all off: L1 output is not the gain stage of the input 15 samples earlier")
        if len(problems) > before:
            problems.insert(before, f"mode {mode}:")
    bench.check_tb(problems)
    check(problems, bench.log)


@cocotb.test()
async def test_mode_changes_mid_stream(dut):
    """Commits at random cycles change every mode while samples stream; LATENCY and the data hold."""
    bench = Bench(dut, seed=11)
    await bench.start()
    await configure(bench, [MODES["three notch sections"], MODES["adaptive blanker"], MODES["dc removal"]])
    count = 9000
    adc_i, adc_q = mixed(count, seed=11)
    gaps = np.where(np.arange(count) % 7 == 3, 10, 9)
    start = bench.now() + 60
    steps = [
        (0, dict(QUICK_NOTCH, dc_en=1)), (1, dict(OFF, blank_en=1, fixed_mode=1, fixed_threshold=800)),
        (2, dict(OFF, notch_en=5, m=6, mu_shift=7, pow_shift=1, min_dwell=20)),
        (0, dict(QUICK_NOTCH, notch_en=3)), (1, dict(OFF, blank_en=1, clip_blank=1, pre=8, post=40)),
        (2, dict(OFF, dc_en=1, gain_loop=1, gw=7)), (0, dict(QUICK_NOTCH, notch_en=6, m=9)),
        (1, dict(OFF, blank_en=0, gain_loop=1, gw=8, target=90)), (2, dict(OFF, dc_en=0, blank_en=1)),
        (0, dict(OFF)), (1, {}), (2, dict(QUICK_NOTCH, gain_loop=1)), (0, dict(QUICK_NOTCH)),
    ]
    commands = []
    cycle = start + 300
    for k, (band, fields) in enumerate(steps):
        for addr, data in band_writes(band, fields):
            commands.append(Command(cycle, addr, data))
            cycle += 2
        load_gain = k % 3 == 0
        commands.append(Command(cycle + int(bench.rng.integers(0, 9)), REG["COMMIT"], 1 << band | load_gain << 4))
        cycle += int(bench.rng.integers(3000, 5000))
    await run_and_check(bench, adc_i, adc_q, gaps, start, commands)


@cocotb.test()
async def test_commit_at_strobe_edge(dut):
    """A commit applies from the first frame whose strobe comes after its access phase."""
    bench = Bench(dut, seed=12)
    await bench.start()
    await configure(bench, [MODES["all off"]] * 3)
    count = 400
    adc_i, adc_q = mixed(count, seed=12)
    gaps = np.full(count, 9)
    gaps[::5] = 10
    start = bench.now() + 60
    cycles = start + np.concatenate([[0], np.cumsum(gaps[:-1])])
    commands = []
    codes = [40, 210, 90, 250, 10, 170]
    for k, offset in enumerate((-1, 0, 1, -1, 0, 1)):
        strobe = int(cycles[60 + 40 * k])
        # the commit's access phase is in strobe + offset, so its setup phase one cycle earlier
        commands.append(Command(strobe + offset - 6, band_reg(k % 3, "GAIN"), codes[k]))
        commands.append(Command(strobe + offset - 1, REG["COMMIT"], 1 << (k % 3) | 1 << 4))
    # staging writes after the commit count up to the end of the strobe cycle, not after it
    for k, offset in enumerate((0, 1, -1)):
        strobe = int(cycles[300 + 20 * k])
        commands.append(Command(strobe - 4, REG["COMMIT"], 1 << k | 1 << 4))
        commands.append(Command(strobe + offset - 1, band_reg(k, "GAIN"), 60 + 70 * k))
    # two commits before one frame add up, and only the first loads its gain code
    strobe = int(cycles[370])
    commands.append(Command(strobe - 12, band_reg(0, "GAIN"), 5))
    commands.append(Command(strobe - 10, band_reg(1, "GAIN"), 6))
    commands.append(Command(strobe - 8, REG["COMMIT"], 0x11))
    commands.append(Command(strobe - 4, REG["COMMIT"], 0x02))
    await run_and_check(bench, adc_i, adc_q, gaps, start, commands)


@cocotb.test()
async def test_strobe_spacing(dut):
    """Strobes nine and ten cycles apart and with gaps come out with the same spacing, six cycles late."""
    bench = Bench(dut, seed=13)
    await bench.start()
    await configure(bench, [MODES["three notch sections"], MODES["fixed blanker and clip"], {}])
    pattern = [np.full(600, 9), np.full(600, 10), bench.rng.integers(9, 40, size=600),
               np.array([9] * 50 + [2000] + [9] * 50 + [40000] + [10] * 50)]
    gaps = np.concatenate(pattern)
    adc_i, adc_q = mixed(len(gaps), seed=13)
    run = await bench.play(adc_i, adc_q, gaps)
    expected = bench.expect(run)
    problems = []
    bench.check_outputs(run, expected, problems)
    spacing_in = np.diff(expected.frame_cycles)
    spacing_out = np.diff(run.out_cycles)
    if len(spacing_out) != len(spacing_in) or (spacing_out != spacing_in).any():
        problems.append("output strobe spacing differs from the input spacing")
    bench.check_tb(problems)
    check(problems, bench.log)


@cocotb.test()
async def test_overrun(dut):
    """A strobe inside the nine-cycle spacing is dropped whole, sets OVERRUN and gives no output strobe."""
    bench = Bench(dut, seed=14)
    await bench.start()
    await configure(bench, [MODES["three notch sections"], MODES["adaptive blanker"], MODES["gain loop"]])
    await bench.write(REG["IRQ_ENABLE"], 1 << am.ST_OVERRUN)
    count = 600
    gaps = np.full(count, 9)
    # one strobe too soon at every spacing from 1 to 8, then two in a row, then one in the next cycle
    # of a dropped strobe
    for k, gap in enumerate(range(1, 9)):
        gaps[50 + 30 * k] = gap
    gaps[400], gaps[401], gaps[402] = 3, 3, 3
    gaps[450], gaps[451] = 4, 5
    adc_i, adc_q = mixed(count, seed=14)
    problems = []
    if (await bench.read(REG["STATUS"])) >> am.ST_OVERRUN & 1:
        problems.append("OVERRUN set before any strobe")
    run = await bench.play(adc_i, adc_q, gaps)
    expected = bench.expect(run)
    dropped = count - len(expected.frames)
    if dropped != 11:
        problems.append(f"the reference drops {dropped} strobes, the test meant 11")
    bench.check_outputs(run, expected, problems)
    status = await bench.read(REG["STATUS"])
    if not status >> am.ST_OVERRUN & 1 or not int(dut.irq.value):
        problems.append(f"after the overruns STATUS {status:#x}, irq {int(dut.irq.value)}")
    first_drop = int(run.strobe_cycles[51])
    rises = [c for c, level in run.irq_changes if level]
    if not rises or rises[0] < first_drop:
        problems.append(f"irq rose in cycle {rises[:1]}, before the first dropped strobe in cycle {first_drop}")
    await bench.write(REG["STATUS"], 1 << am.ST_OVERRUN)
    await bench.cycles(2)
    if (await bench.read(REG["STATUS"])) >> am.ST_OVERRUN & 1 or int(dut.irq.value):
        problems.append("OVERRUN or irq still set after the write-one-to-clear")
    bench.check_tb(problems)
    check(problems, bench.log)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-stream with accesses in flight; the block starts over, and an access in the first
    cycle after rst_ni rises completes once the internal reset ends."""
    bench = Bench(dut, seed=16)
    await bench.start()
    await configure(bench, [MODES["three notch sections"], MODES["adaptive blanker"], MODES["gain loop"]])
    await bench.write(REG["STATS_WINDOW"], 8)
    await bench.write(REG["IRQ_ENABLE"], 0x3F)
    count = 4000
    adc_i, adc_q = mixed(count, seed=16)
    gaps = np.where(np.arange(count) % 3 == 0, 10, 9)
    start = bench.now() + 60
    reset_cycle = start + 1500 * 9 + 4
    rise = reset_cycle + 7
    commands = [Command(start + 200 + 40 * k, band_reg(k % 3, "GAIN"), 30 + k) for k in range(20)]
    commands.append(Command(start + 1100, REG["COMMIT"], 0x17))
    # an access whose setup phase is the first cycle after rst_n rises, and one right behind it
    commands.append(Command(rise, REG["BLANK_FRAC_THRESHOLD"], 0x1234, tag="after reset"))
    commands.append(Command(rise + 2, REG["BLANK_FRAC_THRESHOLD"], write=False, tag="after reset"))
    commands += [Command(rise + 300 + 4 * k, band_reg(k % 3, "CTRL"), 0x0F, tag="late") for k in range(3)]
    commands.append(Command(rise + 400, REG["COMMIT"], 0x7))
    run = bench.prepare(adc_i, adc_q, gaps, start, commands)
    await bench.arm(run)
    await bench.wait_cycle(reset_cycle)
    dut.rst_n.value = 0
    problems = []
    for _ in range(rise - reset_cycle):
        await bench.edge()
        if int(dut.sample_strobe.value) or int(dut.irq.value) or int(dut.s_apb_pready.value):
            problems.append(f"cycle {bench.now()}: an output is high in reset")
    await bench.wait_cycle(rise)
    dut.rst_n.value = 1
    await bench.finish(run)

    before = bench.expect(run, until=reset_cycle)
    bench.after_reset(rise)
    after = bench.expect(run, since=reset_cycle)
    expected = merge(before, after, reset_cycle)
    bench.check_outputs(run, expected, problems)
    held = [c for c in run.commands if c.tag == "after reset"]
    if held[0].done < rise + 2 or held[0].pslverr:
        problems.append(f"write after reset: access completed in cycle {held[0].done}, rst_n rose in {rise}")
    if held[1].rdata != 0x1234 or held[1].pslverr:
        problems.append(f"read after reset: {held[1].rdata:#x}, pslverr {int(held[1].pslverr)}")
    bench.check_commands([c for c in run.commands if c.tag != "after reset"], problems)
    # everything not written after the reset is back at its reset value
    fresh = am.Block()
    for addr in (REG["IRQ_ENABLE"], REG["STATS_WINDOW"], band_reg(0, "GAIN"), band_reg(1, "NOTCH"),
                 band_reg(2, "GAIN_LOOP")):
        value = await bench.read(addr)
        want = fresh.read(addr)[0]
        if value != want:
            problems.append(f"{addr:#x} reads {value:#x} after the reset, expected {want:#x}")
    bench.check_tb(problems)
    check(problems, bench.log)


@cocotb.test()
async def test_status_and_irq(dut):
    """Each status bit sets from its own source, drives irq_o only when enabled and clears by writing one."""
    bench = Bench(dut, seed=17)
    await bench.start()
    await configure(bench, [
        dict(QUICK_NOTCH, blank_en=0, gain=150),
        dict(OFF, blank_en=1, factor=0x40, floor_shift=4, pre=2, post=6, gain=150),
        dict(OFF, blank_en=1, fixed_mode=1, fixed_threshold=600, max_run=64, gain=150),
    ])
    await bench.write(REG["STATS_WINDOW"], 8)
    await bench.write(REG["BLANK_FRAC_THRESHOLD"], 3)
    count = 3000
    adc_i, adc_q = mixed(count, seed=17, cw_db=35)
    # a CW above the fixed threshold on L5 from sample 1000 gives a run longer than max_run
    adc_i[1000:, 2] = np.clip(adc_i[1000:, 2] + 900, -2048, 2047)
    gaps = np.full(count, 9)
    gaps[2000] = 4
    problems = []
    run = await bench.play(adc_i, adc_q, gaps)
    expected = bench.expect(run)
    bench.check_outputs(run, expected, problems)
    if run.irq_changes:
        problems.append(f"irq changed with IRQ_ENABLE zero: {run.irq_changes[:4]}")
    sources = {am.ST_STATS_READY: bool(expected.stats), am.ST_ENGAGE: any(e.engage for e in expected.events),
               am.ST_RELEASE: any(not e.engage for e in expected.events),
               am.ST_BLANK_FRAC: any(s.blank_frac for s in expected.stats),
               am.ST_OVERRUN: True, am.ST_CONTINUOUS: bool(expected.continuous)}
    missing = [bit for bit, present in sources.items() if not present]
    if missing:
        problems.append(f"the stimulus does not set status bits {missing}")
    status = await bench.read(REG["STATUS"])
    if status != 0x3F:
        problems.append(f"STATUS {status:#x} after every source, expected 0x3f")
    for bit in range(6):
        await bench.write(REG["IRQ_ENABLE"], 1 << bit)
        await bench.cycles(1)
        if not int(dut.irq.value):
            problems.append(f"irq low with status bit {bit} set and enabled")
        await bench.write(REG["STATUS"], 0)
        await bench.cycles(1)
        if not int(dut.irq.value):
            problems.append(f"writing zero to status bit {bit} cleared it")
        await bench.write(REG["STATUS"], 1 << bit)
        await bench.cycles(1)
        if int(dut.irq.value):
            problems.append(f"irq high after status bit {bit} was cleared")
    status = await bench.read(REG["STATUS"])
    if status:
        problems.append(f"STATUS {status:#x} after clearing every bit")
    await bench.write(REG["IRQ_ENABLE"], 0)
    bench.check_tb(problems)
    check(problems, bench.log)


@cocotb.test()
async def test_stats_ready_collision(dut):
    """STATS_READY sets in cycle a + 24 of a window's last frame and wins over a clear in that cycle."""
    bench = Bench(dut, seed=18)
    await bench.start()
    await configure(bench, [MODES["gain loop"], MODES["adaptive blanker"], MODES["three notch sections"]])
    await bench.write(REG["STATS_WINDOW"], 8)
    await bench.write(REG["IRQ_ENABLE"], 1 << am.ST_STATS_READY)
    count = 256 * 4 + 20
    adc_i, adc_q = mixed(count, seed=18)
    gaps = np.full(count, 9)
    start = bench.now() + 60
    cycles = start + np.concatenate([[0], np.cumsum(gaps[:-1])])
    latches = [int(cycles[256 * (k + 1) - 1]) + am.STATS_LATCH_CYCLES for k in range(4)]
    clear = 1 << am.ST_STATS_READY
    commands = []
    # window 0: a clear whose access phase is the latch cycle, so the bit stays; window 1: one cycle later
    for k in (0, 1):
        access = latches[k] + k
        commands.append(Command(access - 1, REG["STATUS"], clear))
        commands.append(Command(access + 3, REG["STATUS"], write=False, tag=("ready", k)))
        commands.append(Command(access + 5, REG["STATUS"], clear))
    # windows 2 and 3: STATS_SEQ polled with access phases from two cycles before the latch cycle
    for k, offsets in ((2, (-2, 0, 2, 4)), (3, (-1, 1, 3))):
        for offset in offsets:
            commands.append(Command(latches[k] + offset - 1, REG["STATS_SEQ"], write=False,
                                    tag=("seq", k, offset)))
    run = bench.prepare(adc_i, adc_q, gaps, start, commands)
    problems = []
    expected = await bench.play_and_check(run, problems)
    if [s.frame for s in expected.stats] != [255, 511, 767, 1023]:
        problems.append(f"window ends at frames {[s.frame for s in expected.stats]}")
    for cmd in run.commands:
        if cmd.tag is None:
            continue
        if cmd.tag[0] == "ready":
            want = 1 - cmd.tag[1]
            if cmd.rdata & 1 != want:
                problems.append(f"STATS_READY {cmd.rdata & 1} after a clear "
                                f"{'in' if want else 'one cycle after'} the latch cycle")
        else:
            _, k, offset = cmd.tag
            # a read returns the value held in its setup cycle
            want = {k} if offset <= 1 else {k + 1}
            if cmd.rdata not in want:
                problems.append(f"STATS_SEQ read with its access phase {offset:+d} from the latch cycle: "
                                f"{cmd.rdata}, expected {sorted(want)}")
    rises = [c for c, level in run.irq_changes if level]
    if not rises or rises[0] != latches[0] + 1:
        problems.append(f"irq rose in cycle {rises[:1]}, expected {latches[0] + 1}, the cycle after the latch")
    check(problems, bench.log)


def latch_cycles(planned):
    """The cycle in which each planned statistics set is latched."""
    return [int(planned.frame_cycles[s.frame]) + am.STATS_LATCH_CYCLES for s in planned.stats]


def stats_commands(latches, tag="stats"):
    """A full set read after each latch, starting six cycles after it."""
    commands = []
    for k, latch in enumerate(latches):
        for j, addr in enumerate(stats_addresses()):
            commands.append(Command(latch + 6 + 2 * j, addr, write=False, tag=(tag, k, addr)))
    return commands


def check_stats(run, expected, problems):
    """Every read of a set against the model, and STATS_SEQ unchanged over the reads."""
    sets = {}
    for cmd in run.commands:
        if isinstance(cmd.tag, tuple) and cmd.tag[0] == "stats":
            sets.setdefault(cmd.tag[1], []).append(cmd)
    if len(sets) != len(expected.stats):
        problems.append(f"{len(sets)} statistics sets read, the model latched {len(expected.stats)}")
    for k, reads in sets.items():
        if k >= len(expected.stats):
            break
        stats = expected.stats[k]
        want = {REG["STATS_SEQ"]: stats.seq, REG["STATS_INDEX_LO"]: stats.index & 0xFFFFFFFF,
                REG["STATS_INDEX_HI"]: stats.index >> 32}
        for band, band_stats in enumerate(stats.bands):
            for offset, word in band_stats.words().items():
                want[am.STATS_BASE + am.BAND_STRIDE * band + offset] = word
        for cmd in reads:
            if cmd.pslverr or cmd.rdata != want[cmd.addr]:
                problems.append(f"set {k} (frame {stats.frame}) {cmd.addr:#05x}: {cmd.rdata:#x}, "
                                f"expected {want[cmd.addr]:#x}")


@cocotb.test()
async def test_stats_sets(dut):
    """Every statistics set bit-exact, with its sequence and index; a window restart moves the windows."""
    bench = Bench(dut, seed=19)
    await bench.start()
    await configure(bench, [MODES["three notch sections"], MODES["fixed blanker and clip"],
                            dict(MODES["gain loop"], dc_en=1, blank_en=1)])
    await bench.write(REG["STATS_WINDOW"], 8)
    await bench.write(REG["BLANK_FRAC_THRESHOLD"], 100)
    count = 4000
    adc_i, adc_q = mixed(count, seed=19)
    gaps = np.where(np.arange(count) % 5 == 0, 10, 9)
    start = bench.now() + 60
    cycles = start + np.concatenate([[0], np.cumsum(gaps[:-1])])
    # a STATS_WINDOW write inside the sixth window restarts it at nine bits
    restart = [Command(int(cycles[1400]) + 3, REG["STATS_WINDOW"], 9)]
    planned = bench.preview(bench.prepare(adc_i, adc_q, gaps, start, restart))
    latches = latch_cycles(planned)
    commands = restart + stats_commands(latches)
    for k, latch in enumerate(latches):
        commands.append(Command(latch + 100, REG["STATUS"], write=False, tag=("status", k)))
        commands.append(Command(latch + 102, REG["STATUS"], 0x3F))
    run = bench.prepare(adc_i, adc_q, gaps, start, commands)
    problems = []
    expected = await bench.play_and_check(run, problems)
    frames = [s.frame for s in expected.stats]
    want = [255, 511, 767, 1023, 1279] + [1401 + 512 * k - 1 for k in range(1, 6) if 1400 + 512 * k <= count]
    if frames != want:
        problems.append(f"windows end at frames {frames}, expected {want}")
    check_stats(run, expected, problems)
    for cmd in run.commands:
        if isinstance(cmd.tag, tuple) and cmd.tag[0] == "status":
            stats = expected.stats[cmd.tag[1]]
            seen = cmd.rdata >> am.ST_STATS_READY & 1, cmd.rdata >> am.ST_BLANK_FRAC & 1
            if seen != (1, int(stats.blank_frac)):
                problems.append(f"set {cmd.tag[1]}: STATS_READY, BLANK_FRAC {seen}, expected "
                                f"(1, {int(stats.blank_frac)})")
    if not any(s.blank_frac for s in expected.stats) or all(s.blank_frac for s in expected.stats):
        problems.append("BLANK_FRAC is not exercised both ways")
    check(problems, bench.log)



@cocotb.test()
async def test_restart_while_latching(dut):
    """A STATS_WINDOW write while the set of a finished window is being latched restarts the next
    window and leaves that set as the model has it."""
    bench = Bench(dut, seed=23)
    await bench.start()
    await configure(bench, [MODES["three notch sections"], MODES["fixed blanker and clip"],
                            dict(MODES["gain loop"], dc_en=1, blank_en=1)])
    await bench.write(REG["STATS_WINDOW"], 8)
    count = 1600
    adc_i, adc_q = mixed(count, seed=23)
    gaps = np.full(count, 9)
    start = bench.now() + 60
    cycles = start + np.concatenate([[0], np.cumsum(gaps[:-1])])
    # the write lands between the strobe of frame 255 and the latch of its set
    restart = [Command(int(cycles[255]) + 8, REG["STATS_WINDOW"], 9)]
    planned = bench.preview(bench.prepare(adc_i, adc_q, gaps, start, restart))
    latches = latch_cycles(planned)
    commands = restart + stats_commands(latches)
    run = bench.prepare(adc_i, adc_q, gaps, start, commands)
    problems = []
    expected = await bench.play_and_check(run, problems)
    if not expected.stats or expected.stats[0].frame != 255:
        problems.append(f"the model latched no set at frame 255: {[s.frame for s in expected.stats]}")
    check_stats(run, expected, problems)
    check(problems, bench.log)

def check_live_reads(run, expected, problems):
    """Reads of STATE and the event registers against every state the model allows at their cycle."""
    for cmd in run.commands:
        if not (isinstance(cmd.tag, tuple) and cmd.tag[0] in ("event", "state")):
            continue
        low, high = expected.live_range(cmd.done)
        if cmd.tag[0] == "state":
            band = cmd.tag[1]
            allowed = {expected.state_word(band, n) for n in range(low, high + 1)}
            what = f"band {band} STATE"
        else:
            _, band, section, name = cmd.tag
            offset = am.EVENT_REGS[name]
            allowed = {expected.event_word(band, section, offset, n) for n in range(low, high + 1)}
            what = f"band {band} section {section} {name}"
        if cmd.pslverr or cmd.rdata not in allowed:
            problems.append(f"{what} read in cycle {cmd.done}: {cmd.rdata:#x}, expected "
                            f"{' or '.join(f'{w:#x}' for w in sorted(allowed))}")


def event_reads(band, section, cycle):
    names = ("EVENT", "EVENT_Z0_I", "EVENT_Z0_Q", "EVENT_INDEX_LO", "EVENT_INDEX_HI", "EVENT")
    return [Command(cycle, event_reg(band, section, name), write=False, tag=("event", band, section, name))
            for name in names]


def reads_after_events(planned):
    """The event record and STATE of each planned event, read 40 cycles after its frame."""
    reads = []
    for event in planned.events:
        at = int(planned.frame_cycles[event.frame]) + 40
        reads += event_reads(event.band, event.section, at)
        reads.append(Command(at, band_reg(event.band, "STATE"), write=False, tag=("state", event.band)))
    return reads


async def run_with_event_reads(bench, adc_i, adc_q, gaps, start, planned, problems):
    """Run with every statistics set and the registers of each planned event read, then check all."""
    fixed = stats_commands(latch_cycles(planned))
    run = bench.prepare(adc_i, adc_q, gaps, start, place(fixed, reads_after_events(planned)))
    expected = await bench.play_and_check(run, problems)
    check_stats(run, expected, problems)
    check_live_reads(run, expected, problems)
    check(problems, bench.log)


@cocotb.test()
async def test_events(dut):
    """Every engage and release record: z0, the first output index it affects, the count and the state."""
    bench = Bench(dut, seed=20)
    await bench.start()
    await configure(bench, [dict(QUICK_NOTCH, min_dwell=200, gain=150), dict(QUICK_NOTCH, min_dwell=300),
                            dict(OFF, gain=150)])
    count = 9000
    adc_i, adc_q = mixed(count, seed=20, cw_db=35, cw_hz=2.5e6)
    # the L1 tone stops and comes back elsewhere, so sections release and engage again
    l1 = np.concatenate([mixed_band(3000, 20, cw_db=35, cw_hz=2.5e6), mixed_band(2000, 21),
                         mixed_band(4000, 22, cw_db=35, cw_hz=-6e6)])
    adc_i[:, 0], adc_q[:, 0] = sig.quantize(l1)
    gaps = np.full(count, 9)
    start = bench.now() + 60
    planned = bench.preview(bench.prepare(adc_i, adc_q, gaps, start))
    problems = []
    if len(planned.events) < 6 or all(e.engage for e in planned.events):
        problems.append(f"{len(planned.events)} events in the stimulus, too few or no release")
    reads = reads_after_events(planned)
    run = bench.prepare(adc_i, adc_q, gaps, start, place([], reads))
    expected = await bench.play_and_check(run, problems)
    check_live_reads(run, expected, problems)
    # each event was read alone, so every record was seen
    for event in expected.events:
        cycle = int(expected.frame_cycles[event.frame]) + LIVE_CYCLES
        seen = [c for c in run.commands if c.tag[0] == "event" and c.tag[1:3] == (event.band, event.section)
                and c.tag[3] == "EVENT_INDEX_LO" and c.done >= cycle and c.rdata == event.index & 0xFFFFFFFF]
        if not seen:
            problems.append(f"event at frame {event.frame} (band {event.band} section {event.section}) never read")
    check(problems, bench.log)


@cocotb.test()
async def test_notch_at_reset_settings(dut):
    """At the reset settings a CW engages section 0 of its band, and at J/N 50 dB section 1 for a while; bit-exact."""
    bench = Bench(dut, seed=21)
    await bench.start()
    await bench.write(REG["STATS_WINDOW"], 10)
    count = 14000
    sigma = 4.0
    signals = [sig.cw(count, 50, 0.5e6, sigma, phase=1.0) + sig.thermal_noise(count, sigma, 31),
               sig.cw(count, 35, -18e6, sigma, phase=2.0) + sig.thermal_noise(count, sigma, 33),
               sig.thermal_noise(count, sigma, 32)]
    adc_i, adc_q = sig.adc_bands(signals)
    gaps = np.where(np.arange(count) % 4 == 0, 10, 9)
    start = bench.now() + 60
    planned = bench.preview(bench.prepare(adc_i, adc_q, gaps, start))
    problems = []

    # the stimulus must engage section 0 of L1 and L2, engage and release section 1 of L1, and nothing else
    wanted = {(0, 0): {True}, (1, 0): {True}, (0, 1): {True, False}}
    for band in range(3):
        for section in range(3):
            kinds = {e.engage for e in planned.events if (e.band, e.section) == (band, section)}
            if kinds != wanted.get((band, section), set()):
                problems.append(f"band {band} section {section}: engage and release {sorted(kinds)} in the stimulus")

    await run_with_event_reads(bench, adc_i, adc_q, gaps, start, planned, problems)


@cocotb.test()
async def test_notch_cascade_order(dut):
    """A CW switched on mid-run, two CWs taken one per section, and a disabled section 0; bit-exact."""
    bench = Bench(dut, seed=22)
    await bench.start()
    await bench.write(REG["STATS_WINDOW"], 10)
    await bench.write(band_reg(2, "CTRL"), am.BAND_REG_RESETS[0x00] & ~(1 << 4))
    await bench.write(REG["COMMIT"], 1 << 2)
    count = 14000
    sigma = 4.0
    signals = [sig.cw(count, 40, 7e6, sigma, phase=0.7, on_sample=3000) + sig.thermal_noise(count, sigma, 35),
               sig.cw(count, 40, -18e6, sigma, phase=2.0) + sig.cw(count, 30, 5e6, sigma, phase=0.5)
               + sig.thermal_noise(count, sigma, 33),
               sig.cw(count, 35, 3e6, sigma, phase=3.0) + sig.thermal_noise(count, sigma, 32)]
    adc_i, adc_q = sig.adc_bands(signals)
    gaps = np.where(np.arange(count) % 4 == 0, 10, 9)
    start = bench.now() + 60
    planned = bench.preview(bench.prepare(adc_i, adc_q, gaps, start))
    problems = []

    # L1 engages section 0 after the switch-on, L2 takes one tone per section, and L5 engages
    # section 1 without waiting because section 0 is disabled
    seen = [(e.band, e.section, e.engage) for e in planned.events]
    if sorted(seen) != [(0, 0, True), (1, 0, True), (1, 1, True), (2, 1, True)]:
        problems.append(f"events of the stimulus: {seen}")

    await run_with_event_reads(bench, adc_i, adc_q, gaps, start, planned, problems)


@cocotb.test()
async def test_pulses_on_an_engaged_notch(dut):
    """Pulses on a CW that section 0 has taken, on the CW without section 0, and in fixed mode; bit-exact."""
    bench = Bench(dut, seed=23)
    await bench.start()
    await bench.write(REG["STATS_WINDOW"], 10)
    await configure(bench, [dict(dc_shift=10, gain=150), dict(dc_shift=10, gain=150, notch_en=6),
                            dict(dc_shift=10, gain=150, fixed_mode=1, fixed_threshold=150)])
    count = 10000
    sigma = 20.0
    pulses_on = 4600
    signals = []
    for band in range(3):
        pulses, _, _ = sig.dme_pulses(count, 30, sigma, 40 + band, pair_rate=40000)
        pulses[:pulses_on] = 0.0
        tone = sig.cw(count, 32, 2e6, sigma, phase=0.3 * band) if band < 2 else 0.0
        signals.append(tone + pulses + sig.thermal_noise(count, sigma, 50 + band) + complex(40, -25))
    adc_i, adc_q = sig.adc_bands(signals)
    gaps = np.where(np.arange(count) % 3 == 0, 10, 9)
    start = bench.now() + 60
    planned = bench.preview(bench.prepare(adc_i, adc_q, gaps, start))
    problems = []

    # L1 blanks and counts the pulses on its prediction error, L2 measures them against the CW and
    # blanks none, and L5 counts them in fixed mode
    engaged = [e.frame for e in planned.events if (e.band, e.section, e.engage) == (0, 0, True)]
    if not engaged or engaged[0] >= pulses_on:
        problems.append(f"section 0 of L1 engages at frames {engaged}, not before the pulses")
    counted = [sum(s.bands[band].pulses for s in planned.stats) for band in range(3)]
    blanked = [sum(s.bands[band].blanked for s in planned.stats) for band in range(3)]
    if counted[0] == 0 or counted[2] == 0 or blanked[1] != 0:
        problems.append(f"pulses counted {counted} and samples blanked {blanked} in the stimulus")

    latches = latch_cycles(planned)
    run = bench.prepare(adc_i, adc_q, gaps, start, stats_commands(latches))
    expected = await bench.play_and_check(run, problems)
    check_stats(run, expected, problems)
    check(problems, bench.log)


@cocotb.test()
async def test_gain_loop_band_edges(dut):
    """A window count of exactly 7/8 or 9/8 of the target holds the gain code, and one below 7/8 raises it."""
    bench = Bench(dut, seed=24)
    await bench.start()
    loop = dict(OFF, gain_loop=1, gw=7, target=8, mag_threshold=4, gain=150)
    await configure(bench, [loop, loop, loop])

    # every run of 128 samples holds the same number of over-threshold components, so the count of
    # each window is exact whatever its first sample
    count = 2048
    period = 128
    hits = (7, 9, 6)
    adc_i = np.zeros((count, am.NUM_BANDS), dtype=np.int64)
    adc_q = np.zeros((count, am.NUM_BANDS), dtype=np.int64)
    for band, number in enumerate(hits):
        for k in range(number):
            # 222 LSB gives |o| of 4 or 5 at code 150, so one code step shows in the output
            value = 222 if k % 2 == 0 else -222
            column = adc_i if k % 3 else adc_q
            column[k * (period // number)::period, band] = value

    gaps = np.full(count, 9)
    run = await bench.play(adc_i, adc_q, gaps)
    expected = bench.expect(run)
    problems = []
    gains = expected.gain
    if not (np.all(gains[:, 0] == 150) and np.all(gains[:, 1] == 150) and gains[-1, 2] > 150):
        problems.append(f"model gain codes at the end {gains[-1].tolist()}, expected 150, 150 and above 150")
    bench.check_outputs(run, expected, problems)
    for band in range(am.NUM_BANDS):
        state = await bench.read(band_reg(band, "STATE"))
        want = expected.state_word(band, len(expected.frames))
        if state != want:
            problems.append(f"band {band} STATE {state:#x}, expected {want:#x}")
    bench.check_tb(problems)
    check(problems, bench.log)


@cocotb.test()
async def test_release_ratio_edge(dut):
    """At pow_shift 0 and a release ratio of 1 an engaged section whose input and error envelopes are
    equal stays engaged; impulses on L1, noise bursts on L2 and noise on L5, bit-exact."""
    bench = Bench(dut, seed=25)
    await bench.start()
    edge = dict(OFF, notch_en=1, m=3, mu_shift=12, pow_shift=0, min_dwell=8, engage_ratio=0,
                release_ratio=0x10, gain=150)
    await configure(bench, [edge, edge, edge])

    # between the L1 impulses both envelopes fall to zero, which is the equal case
    count = 3000
    rng = np.random.default_rng(25)
    adc_i = np.zeros((count, am.NUM_BANDS), dtype=np.int64)
    adc_q = np.zeros((count, am.NUM_BANDS), dtype=np.int64)
    adc_i[::50, 0] = 400
    for first in range(0, count, 200):
        adc_i[first:first + 20, 1] = rng.integers(-300, 300, 20)
        adc_q[first:first + 20, 1] = rng.integers(-300, 300, 20)
    adc_i[:, 2] = rng.integers(-50, 50, count)
    adc_q[:, 2] = rng.integers(-50, 50, count)

    gaps = np.full(count, 9)
    run = await bench.play(adc_i, adc_q, gaps)
    expected = bench.expect(run)
    problems = []
    l1 = [e for e in expected.events if e.band == 0]
    if len(l1) != 1 or not l1[0].engage:
        problems.append(f"model: {len(l1)} L1 events, expected one engage and no release")
    bench.check_outputs(run, expected, problems)
    frames = len(expected.frames)
    for band in range(am.NUM_BANDS):
        state = await bench.read(band_reg(band, "STATE"))
        want = expected.state_word(band, frames)
        if state != want:
            problems.append(f"band {band} STATE {state:#x}, expected {want:#x}")
        for name, offset in am.EVENT_REGS.items():
            data = await bench.read(event_reg(band, 0, name))
            want = expected.event_word(band, 0, offset, frames)
            if data != want:
                problems.append(f"band {band} section 0 {name} {data:#x}, expected {want:#x}")
    bench.check_tb(problems)
    check(problems, bench.log)
