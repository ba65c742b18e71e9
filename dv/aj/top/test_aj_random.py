import cocotb
import numpy as np

import aj_model as am
import aj_signals as sig
from aj_bench import REG, Bench, Command, band_reg, check, place, stats_addresses
from aj_cases import band_writes, random_config, random_gaps, random_interference
from test_aj_stream import check_live_reads, check_stats, configure, event_reads

COUNT = 12000


def status_problems(run, expected, enable, problems):
    """Each STATUS read between what must and what may be set, and irq_o matching it."""
    sources = expected.status_sources()
    clears = [(c.done, c.data) for c in run.commands if c.write and c.addr == REG["STATUS"]]
    for cmd in run.commands:
        if cmd.write or cmd.addr != REG["STATUS"]:
            continue
        access = cmd.done
        must = may = 0
        for bit in range(6):
            last_clear = max([done for done, data in clears if done < access and data >> bit & 1], default=-1)
            for source_bit, earliest, latest in sources:
                if source_bit != bit:
                    continue
                # a set in the cycle of a clear survives it, and a read sees its setup cycle
                if earliest >= last_clear and latest <= access - 2:
                    must |= 1 << bit
                if latest >= last_clear and earliest <= access - 2:
                    may |= 1 << bit
        if cmd.rdata & must != must or cmd.rdata & ~may:
            problems.append(f"STATUS read in cycle {access}: {cmd.rdata:#x}, must have {must:#x}, "
                            f"may have {may:#x}")
        levels = {run_irq(run, access + k) for k in (-1, 0, 1)}
        if len(levels) == 1 and levels.pop() != int(cmd.rdata & enable != 0):
            problems.append(f"irq {run_irq(run, access)} with STATUS {cmd.rdata:#x} and IRQ_ENABLE {enable:#x}")


def run_irq(run, cycle):
    level = 0
    for change, value in run.irq_changes:
        if change > cycle:
            break
        level = value
    return level


async def random_run(dut, seed):
    bench = Bench(dut, seed=seed)
    await bench.start()
    rng = np.random.default_rng(seed)
    problems = []

    configs = [random_config(rng) for _ in range(3)]
    await configure(bench, configs)
    enable = int(rng.integers(0, 64))
    window = int(rng.integers(8, 10))
    await bench.write(REG["IRQ_ENABLE"], enable)
    await bench.write(REG["STATS_WINDOW"], window)
    await bench.write(REG["BLANK_FRAC_THRESHOLD"], int(rng.choice([0, 3, 40, 200])))

    signals = [random_interference(COUNT, rng, seed * 10 + band) for band in range(3)]
    adc_i, adc_q = sig.adc_bands(signals)
    gaps = random_gaps(COUNT, rng)
    start = bench.now() + 80
    cycles = start + np.concatenate([[0], np.cumsum(gaps[:-1])])

    # commits of new random configurations at random cycles, staged just before
    fixed = []
    at = start + 500
    while at < cycles[-1] - 3000:
        mask = int(rng.integers(1, 8))
        for band in range(3):
            if mask >> band & 1:
                for addr, data in band_writes(band, random_config(rng)):
                    fixed.append(Command(at, addr, data))
                    at += 2
        at += int(rng.integers(0, 20))
        fixed.append(Command(at, REG["COMMIT"], mask | int(rng.random() < 0.4) << 4))
        at += 2
        if rng.random() < 0.25:
            fixed.append(Command(at + int(rng.integers(0, 40)), REG["STATS_WINDOW"], int(rng.integers(0, 11))))
        at += int(rng.integers(4000, 15000))

    # after each latch: the set, STATUS and its clear, the live registers
    planned = bench.preview(bench.prepare(adc_i, adc_q, gaps, start, fixed))
    reads = []
    for k, stats in enumerate(planned.stats):
        latch = int(planned.frame_cycles[stats.frame - planned.frames[0]]) + am.STATS_LATCH_CYCLES
        reads += [Command(latch + 6, addr, write=False, tag=("stats", k, addr)) for addr in stats_addresses()]
        reads.append(Command(latch + 6, REG["STATUS"], write=False, tag=("status",)))
        reads.append(Command(latch + 6, REG["STATUS"], 0x3F, tag=("clear",)))
        for band in range(3):
            reads.append(Command(latch + 6, band_reg(band, "STATE"), write=False, tag=("state", band)))
            for section in range(3):
                reads += event_reads(band, section, latch + 6)
    commands = place(fixed, reads)
    run = bench.prepare(adc_i, adc_q, gaps, start, commands)
    expected = await bench.play_and_check(run, problems)
    check_stats(run, expected, problems)
    check_live_reads(run, expected, problems)
    status_problems(run, expected, enable, problems)
    # each set must be read before the next one replaces it
    latches = [int(expected.frame_cycles[s.frame - expected.frames[0]]) + am.STATS_LATCH_CYCLES
               for s in expected.stats]
    for cmd in run.commands:
        if cmd.tag and cmd.tag[0] == "stats":
            later = [c for c in latches if c > latches[cmd.tag[1]]]
            if later and cmd.done >= later[0]:
                problems.append(f"set {cmd.tag[1]} read late, in cycle {cmd.done}; the schedule is too tight")
                break
    bench.log.info(f"seed {seed}: {len(expected.frames)} frames, {len(expected.dropped)} dropped strobes, "
                   f"{len(expected.stats)} sets, {len(expected.events)} events, "
                   f"{len(expected.continuous)} blanker runs at max_run, "
                   f"{sum(1 for c in fixed if c.addr == REG['COMMIT'])} commits")
    check(problems, bench.log)


@cocotb.test()
async def test_random_101(dut):
    """Random configurations, commits and interference on seed 101, bit-exact with the model."""
    await random_run(dut, 101)


@cocotb.test()
async def test_random_202(dut):
    """Random configurations, commits and interference on seed 202, bit-exact with the model."""
    await random_run(dut, 202)


@cocotb.test()
async def test_random_303(dut):
    """Random configurations, commits and interference on seed 303, bit-exact with the model."""
    await random_run(dut, 303)


@cocotb.test()
async def test_random_404(dut):
    """Random configurations, commits and interference on seed 404, bit-exact with the model."""
    await random_run(dut, 404)


@cocotb.test()
async def test_random_505(dut):
    """Random configurations, commits and interference on seed 505, bit-exact with the model."""
    await random_run(dut, 505)


@cocotb.test()
async def test_random_606(dut):
    """Random configurations, commits and interference on seed 606, bit-exact with the model."""
    await random_run(dut, 606)
