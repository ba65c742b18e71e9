import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CYCLES_PER_SAMPLE = 9
SYNC_STAGES = 2
AGE_MAX = 255
NUM_BANDS = 3
HIST_BINS = 16
RX_MASK = (1 << 64) - 1

# cycles from the bus valid cycle of the last sample of a window to agc_ready_o
READY_LATENCY = 2
# cycles from the mark edge cycle to mark_valid_o
MARK_LATENCY = SYNC_STAGES + 1


@dataclass
class Stimulus:
    cycles: int
    strobe: list = field(default_factory=list)
    samples: list = field(default_factory=list)
    tic: list = field(default_factory=list)
    mark: list = field(default_factory=list)
    window: list = field(default_factory=list)
    select: list = field(default_factory=list)

    def __post_init__(self):
        n = self.cycles
        self.strobe = [0] * n
        self.samples = [(0, 0, 0)] * n
        self.tic = [0] * n
        self.mark = [0] * n
        self.window = [0] * n
        self.select = [(0, 0, 0)] * n


def random_sample(rng, weights=None):
    if weights is None:
        return rng.randrange(256)
    i = rng.choices(range(16), weights=weights)[0]
    q = rng.choices(range(16), weights=weights)[0]
    return (i << 4) | q


# reference model, written from the unit's rules


def expected_outputs(stim, count0=0, mark_high_at_reset=False):
    n = stim.cycles
    exp = {
        "valid": [0] * n,
        "overrun": [0] * n,
        "bus": [None] * n,
        "mark": [None] * n,
        "ready": [0] * n,
        "windows": [0] * n,
        "hist": [None] * n,
    }

    # strobes, counter and bus
    last = None
    count = count0
    accepted = []
    held = None
    for k in range(n):
        if k > 0 and held is not None:
            exp["bus"][k] = held
        if stim.strobe[k]:
            if last is None or k - last >= CYCLES_PER_SAMPLE:
                last = k
                accepted.append((k, count))
                held = (count, stim.tic[k], stim.samples[k])
                if k + 1 < n:
                    exp["valid"][k + 1] = 1
                    exp["bus"][k + 1] = held
                count = (count + 1) & RX_MASK
            elif k + 1 < n:
                exp["overrun"][k + 1] = 1

    # time marks
    previous = 1 if mark_high_at_reset else None
    for k in range(n):
        level = stim.mark[k]
        rising = level == 1 and previous == 0
        previous = level
        if not rising:
            continue
        stamp = (0, AGE_MAX)
        for t, rx in accepted:
            if t <= k:
                stamp = (rx, min(k - t, AGE_MAX))
        if k + MARK_LATENCY < n:
            exp["mark"][k + MARK_LATENCY] = stamp

    # histograms per window
    live = [[0] * HIST_BINS for _ in range(2 * NUM_BANDS)]
    bank = [[0] * HIST_BINS for _ in range(2 * NUM_BANDS)]
    remaining = 0
    windows = 0
    bank_at = {}
    valid_cycles = {t + 1 for t, _ in accepted}
    for k in range(n):
        w = stim.window[k]
        if w == 0:
            remaining = 0
            live = [[0] * HIST_BINS for _ in range(2 * NUM_BANDS)]
            continue
        if k not in valid_cycles:
            continue
        sample = stim.samples[k - 1]
        for band in range(NUM_BANDS):
            value = sample[band]
            live[2 * band][value >> 4] += 1
            live[2 * band + 1][value & 0xF] += 1
        left = w if remaining == 0 else remaining
        if left == 1:
            remaining = 0
            bank = live
            live = [[0] * HIST_BINS for _ in range(2 * NUM_BANDS)]
            windows += 1
            if k + READY_LATENCY < n:
                exp["ready"][k + READY_LATENCY] = 1
                bank_at[k + READY_LATENCY] = ([row[:] for row in bank], windows)
        else:
            remaining = left - 1

    current = ([[0] * HIST_BINS for _ in range(2 * NUM_BANDS)], 0)
    for k in range(n):
        if k in bank_at:
            current = bank_at[k]
        exp["windows"][k] = current[1]
        if k + 1 < n:
            band, q, b = stim.select[k]
            exp["hist"][k + 1] = current[0][2 * band + q][b] if band < NUM_BANDS else 0
    return exp


# testbench


def unpack_bus(value):
    samples = value & 0xFFFFFF
    rx = (value >> 24) & RX_MASK
    tic = (value >> 88) & 1
    valid = (value >> 89) & 1
    return valid, tic, rx, (samples & 0xFF, (samples >> 8) & 0xFF, (samples >> 16) & 0xFF)


async def reset(dut, mark_level=0):
    dut.rst_ni.value = 0
    dut.sample_strobe_i.value = 0
    dut.sample_l1_i.value = 0
    dut.sample_l2_i.value = 0
    dut.sample_l5_i.value = 0
    dut.time_mark_i.value = mark_level
    dut.tic_next_i.value = 0
    dut.agc_window_i.value = 0
    dut.hist_band_i.value = 0
    dut.hist_q_i.value = 0
    dut.hist_bin_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    for _ in range(4):
        await FallingEdge(dut.clk_i)


async def run(dut, stim, before_first=None):
    """Release reset and play the stimulus, one cycle per falling edge; returns the output trace."""
    trace = []
    dut.rst_ni.value = 1
    for k in range(stim.cycles):
        if k > 0:
            await FallingEdge(dut.clk_i)
        elif before_first is not None:
            before_first()
        valid, tic, rx, samples = unpack_bus(int(dut.bus_o.value))
        mark = int(dut.mark_o.value)
        trace.append(
            {
                "valid": valid,
                "bus": (rx, tic, samples),
                "overrun": int(dut.overrun_o.value),
                "mark_valid": int(dut.mark_valid_o.value),
                "mark": (mark >> 8, mark & 0xFF),
                "ready": int(dut.agc_ready_o.value),
                "windows": int(dut.agc_windows_o.value),
                "hist": int(dut.hist_count_o.value),
            }
        )
        dut.sample_strobe_i.value = stim.strobe[k]
        s1, s2, s5 = stim.samples[k]
        dut.sample_l1_i.value = s1
        dut.sample_l2_i.value = s2
        dut.sample_l5_i.value = s5
        dut.tic_next_i.value = stim.tic[k]
        dut.time_mark_i.value = stim.mark[k]
        dut.agc_window_i.value = stim.window[k]
        band, q, b = stim.select[k]
        dut.hist_band_i.value = band
        dut.hist_q_i.value = q
        dut.hist_bin_i.value = b
    return trace


def compare(stim, trace, exp, check_hist=True):
    errors = []
    for k in range(stim.cycles):
        got = trace[k]
        if got["valid"] != exp["valid"][k]:
            errors.append(f"cycle {k}: bus valid {got['valid']}, expected {exp['valid'][k]}")
        if exp["bus"][k] is not None and got["bus"] != exp["bus"][k]:
            errors.append(f"cycle {k}: bus {got['bus']}, expected {exp['bus'][k]}")
        if got["overrun"] != exp["overrun"][k]:
            errors.append(f"cycle {k}: overrun {got['overrun']}, expected {exp['overrun'][k]}")
        want_mark = exp["mark"][k]
        if got["mark_valid"] != (want_mark is not None):
            errors.append(f"cycle {k}: mark valid {got['mark_valid']}, expected {want_mark}")
        elif want_mark is not None and got["mark"] != want_mark:
            errors.append(f"cycle {k}: mark {got['mark']}, expected {want_mark}")
        if got["ready"] != exp["ready"][k]:
            errors.append(f"cycle {k}: agc ready {got['ready']}, expected {exp['ready'][k]}")
        if got["windows"] != exp["windows"][k]:
            errors.append(f"cycle {k}: windows {got['windows']}, expected {exp['windows'][k]}")
        if check_hist and exp["hist"][k] is not None and got["hist"] != exp["hist"][k]:
            errors.append(f"cycle {k}: hist {got['hist']}, expected {exp['hist'][k]} sel {stim.select[k - 1]}")
    return errors


def check(dut, stim, trace, exp, **kwargs):
    errors = compare(stim, trace, exp, **kwargs)
    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"


def regular_strobes(stim, rng, start, spacing_choices, end=None):
    k = start
    end = stim.cycles - 2 if end is None else end
    while k < end:
        stim.strobe[k] = 1
        stim.samples[k] = (rng.randrange(256), rng.randrange(256), rng.randrange(256))
        stim.tic[k] = rng.randrange(2)
        k += rng.choice(spacing_choices)


# tests


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def strobe_overrun(dut):
    rng = random.Random(101)
    stim = Stimulus(4000)
    k = 3
    while k < stim.cycles - 2:
        stim.strobe[k] = 1
        stim.samples[k] = (rng.randrange(256), rng.randrange(256), rng.randrange(256))
        stim.tic[k] = rng.randrange(2)
        k += rng.choice([1, 2, 5, 8, 9, 9, 9, 10, 13])
    await reset(dut)
    trace = await run(dut, stim)
    exp = expected_outputs(stim)
    assert sum(exp["overrun"]) > 50 and sum(exp["valid"]) > 200
    check(dut, stim, trace, exp)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def strobe_first_cycle(dut):
    rng = random.Random(102)
    stim = Stimulus(200)
    regular_strobes(stim, rng, 0, [9])
    stim.strobe[4] = 1
    await reset(dut)
    trace = await run(dut, stim)
    check(dut, stim, trace, expected_outputs(stim))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def counter_carry(dut):
    rng = random.Random(103)
    stim = Stimulus(300)
    regular_strobes(stim, rng, 2, [9, 10])
    start = 0xFFFFFFFB

    def preload():
        dut.count_lo_q.value = start

    await reset(dut)
    trace = await run(dut, stim, before_first=preload)
    exp = expected_outputs(stim, count0=start)
    check(dut, stim, trace, exp)
    last_rx = max(t["bus"][0] for t in trace)
    assert last_rx > (1 << 32), "the count never crossed 2^32"


def histogram_stimulus(rng, cycles, windows_by_cycle):
    stim = Stimulus(cycles)
    band_weights = [
        [1] * 16,
        [16 - abs(b - 8) for b in range(16)],
        [1 + (b % 4) * 3 for b in range(16)],
    ]
    k = 2
    while k < cycles - 2:
        stim.strobe[k] = 1
        stim.samples[k] = tuple(random_sample(rng, band_weights[band]) for band in range(NUM_BANDS))
        k += rng.choice([9, 9, 9, 11])
    w = 0
    for k in range(cycles):
        w = windows_by_cycle.get(k, w)
        stim.window[k] = w
    selects = [(band, q, b) for band in range(4) for q in range(2) for b in range(HIST_BINS)]
    for k in range(cycles):
        stim.select[k] = selects[k % len(selects)]
    return stim


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def histograms_all_bands(dut):
    rng = random.Random(104)
    stim = histogram_stimulus(rng, 12000, {0: 37})
    await reset(dut)
    trace = await run(dut, stim)
    exp = expected_outputs(stim)
    assert sum(exp["ready"]) >= 25
    check(dut, stim, trace, exp)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def window_boundaries(dut):
    rng = random.Random(105)
    # start late, change length mid-window, switch off mid-window, back on, one-sample windows
    changes = {0: 0, 100: 20, 1000: 7, 1700: 0, 2000: 12, 3000: 1, 3400: 3, 4000: 0}
    stim = histogram_stimulus(rng, 4600, changes)
    await reset(dut)
    trace = await run(dut, stim)
    exp = expected_outputs(stim)
    assert sum(exp["ready"]) > 40
    check(dut, stim, trace, exp)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def readout_during_window_change(dut):
    rng = random.Random(106)
    stim = histogram_stimulus(rng, 3000, {0: 15})
    for k in range(stim.cycles):
        stim.select[k] = (1, 0, 8)
    await reset(dut)
    trace = await run(dut, stim)
    exp = expected_outputs(stim)
    check(dut, stim, trace, exp)

    # every read returns a whole window, switching in the cycle after agc_ready_o
    ready_cycles = [k for k in range(stim.cycles) if exp["ready"][k]]
    assert len(ready_cycles) > 10
    for r in ready_cycles[1:-1]:
        before = trace[r]["hist"]
        after = trace[r + 1]["hist"]
        assert before == exp["hist"][r] and after == exp["hist"][r + 1]
        assert all(trace[j]["hist"] == after for j in range(r + 1, r + 20))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def time_mark_capture(dut):
    rng = random.Random(107)
    stim = Stimulus(6000)
    k = 40
    while k < stim.cycles - 300:
        stim.strobe[k] = 1
        stim.samples[k] = (rng.randrange(256), rng.randrange(256), rng.randrange(256))
        k += rng.choice([9, 9, 10, 12])
        if rng.random() < 0.01:
            k += 300
    # a mark before the first sample, then marks at every offset from the strobes
    edges = [5, 20]
    k = 50
    while k < stim.cycles - 10:
        edges.append(k)
        k += rng.choice([3, 4, 5, 7, 11, 17, 23])
    for e in edges:
        width = rng.choice([1, 1, 2, 3])
        for j in range(e, min(e + width, stim.cycles)):
            stim.mark[j] = 1
    await reset(dut)
    trace = await run(dut, stim)
    exp = expected_outputs(stim)
    marks = [m for m in exp["mark"] if m is not None]
    cycles_seen = {m[1] for m in marks}
    assert len(marks) > 500
    assert set(range(CYCLES_PER_SAMPLE)) <= cycles_seen and AGE_MAX in cycles_seen
    check(dut, stim, trace, exp)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def time_mark_high_through_reset(dut):
    rng = random.Random(108)
    stim = Stimulus(400)
    regular_strobes(stim, rng, 3, [9])
    for k in range(0, 100):
        stim.mark[k] = 1
    for k in range(150, 160):
        stim.mark[k] = 1
    await reset(dut, mark_level=1)
    trace = await run(dut, stim)
    exp = expected_outputs(stim, mark_high_at_reset=True)
    assert sum(1 for m in exp["mark"] if m is not None) == 1
    check(dut, stim, trace, exp)
