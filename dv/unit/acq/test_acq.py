import os
import time

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge, Timer

import acq_model as model
import cph_acq
from cph_bench import within

BUILD_DIR = os.environ.get("ACQ_BUILD_DIR", ".")
SAMPLE_FILE = os.path.join(BUILD_DIR, "samples.hex")
DEPTH = 262144
PERIOD_NS = 10
SEARCH_LIMIT = 5_500_000
# limits in clock cycles: a capture with its start-up, the search of one Doppler bin, the done
# pulse after the last record and the tracker's result after its last cell
CAPTURE_CYCLES = 2_000_000
BIN_CYCLES = 16 * 16_400
DONE_CYCLES = 100
RESULT_CYCLES = 200
RAW_NEEDED = model.SNAP_SAMPLES * model.DECIMATION
MASK32 = 0xFFFFFFFF


def pack_cfg(band=0, shift=1, coh=0, ncoh=1, capture=1, g2_init=0x3FF, dopp_start=0, dopp_step=0,
             dopp_count=1):
    value = dopp_count & 0x7F
    value |= (dopp_step & MASK32) << 7
    value |= (dopp_start & MASK32) << 39
    value |= (g2_init & 0x3FF) << 71
    value |= (capture & 1) << 81
    value |= (ncoh & 7) << 82
    value |= (coh & 3) << 85
    value |= (shift & 0xF) << 87
    value |= (band & 3) << 91
    return value


def unpack_status(value):
    value = int(value)
    return {
        "search_cycles": value & MASK32,
        "capture_start": (value >> 32) & ((1 << 64) - 1),
        "snapshot_valid": (value >> 96) & 1,
        "capturing": (value >> 97) & 1,
        "busy": (value >> 98) & 1,
    }


def unpack_record(value):
    value = int(value)
    beats = [(value >> (64 * k)) & ((1 << 64) - 1) for k in range(8)]
    return {
        "beats": beats,
        "count": (value >> 512) & 0xFF,
        "last": (value >> 520) & 1,
        "first": (value >> 521) & 1,
    }


def pack_samples(l1, l2=None, l5=None):
    def byte(raw_i, raw_q):
        return ((np.asarray(raw_i) & 0xF) << 4) | (np.asarray(raw_q) & 0xF)

    words = byte(*l1)
    if l2 is not None:
        words = words | (byte(*l2) << 8)
    if l5 is not None:
        words = words | (byte(*l5) << 16)
    return words


async def load_samples(dut, words):
    assert len(words) <= DEPTH
    padded = np.zeros(DEPTH, dtype=np.int64)
    padded[:len(words)] = words
    with open(SAMPLE_FILE, "w") as handle:
        handle.write("\n".join(f"{int(w):06x}" for w in padded))
        handle.write("\n")
    await FallingEdge(dut.clk_i)
    dut.load_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.load_i.value = 0


async def reset(dut, clock=True):
    dut.rst_ni.value = 0
    if clock:
        await Timer(1, "ns")
        Clock(dut.clk_i, PERIOD_NS, unit="ns").start()
    for name in ("load_i", "play_i", "start_i", "abort_i", "rec_ready_i", "trk_valid_i",
                 "trk_start_i", "trk_final_i"):
        getattr(dut, name).value = 0
    dut.cfg_i.value = 0
    dut.trk_bin_i.value = 0
    dut.trk_value_i.value = 0
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 5)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)


async def pulse(dut, name, cfg=None):
    await FallingEdge(dut.clk_i)
    if cfg is not None:
        dut.cfg_i.value = cfg
    getattr(dut, name).value = 1
    await FallingEdge(dut.clk_i)
    getattr(dut, name).value = 0


async def collect(dut, rng=None, max_wait=8, stop_after=None, hold=None):
    """Take records until the last flag (or stop_after records), with optional backpressure."""
    records = []
    while True:
        if not dut.rec_valid_o.value:
            await RisingEdge(dut.rec_valid_o)
        await ReadOnly()
        record = unpack_record(dut.rec_o.value)
        await FallingEdge(dut.clk_i)
        if hold is not None and len(records) < len(hold):
            await ClockCycles(dut.clk_i, hold[len(records)], rising=False)
        elif rng is not None:
            await ClockCycles(dut.clk_i, int(rng.integers(0, max_wait)), rising=False)
        dut.rec_ready_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.rec_ready_i.value = 0
        records.append(record)
        last = (record["beats"][0] >> 10) & 1
        if last or (stop_after is not None and len(records) >= stop_after):
            return records


async def wait_done(dut):
    if not dut.done_o.value:
        await within(RisingEdge(dut.done_o), DONE_CYCLES, "done pulse", PERIOD_NS)


def expected_records(raw_i, raw_q, capture_start, g2_init, dopp_start, dopp_step, dopp_count, coh,
                     ncoh, shift, cells_out=None):
    snap_i, snap_q = model.decimate(raw_i[capture_start:], raw_q[capture_start:], shift)
    results = model.search(snap_i, snap_q, g2_init, dopp_start, dopp_step, dopp_count, coh, ncoh,
                           cells_out)
    return results, [model.record_words(r, capture_start, g2_init) for r in results]


def check_records(dut, got, want, results):
    assert len(got) == len(want), f"{len(got)} records, expected {len(want)}"
    for index, (record, beats) in enumerate(zip(got, want)):
        assert record["first"] == 1 and record["last"] == 1 and record["count"] == 1
        for beat, (g, w) in enumerate(zip(record["beats"], beats)):
            assert g == w, (f"Doppler bin {index} beat {beat}: got {g:016x} expected {w:016x} "
                            f"(model {results[index]})")


async def search(dut, raw_i, raw_q, rng=None, hold=None, started=False, snap_shift=None,
                 cells_out=None, **cfg):
    """Run one search (with or without capture) and compare its records with the model.

    Band and shift act only at capture, so a search on the old snapshot is modeled with the
    shift of that capture (snap_shift).
    """
    if not started:
        await pulse(dut, "start_i", pack_cfg(**cfg))
    bins = max(cfg["dopp_count"], 1)
    limit = CAPTURE_CYCLES + BIN_CYCLES * bins + sum(hold or [])
    records = await within(collect(dut, rng, hold=hold), limit, f"last record of {bins} Doppler bins", PERIOD_NS)
    await wait_done(dut)
    status = unpack_status(dut.status_o.value)
    start = status["capture_start"]
    assert start + RAW_NEEDED <= len(raw_i)
    results, want = expected_records(raw_i, raw_q, start, cfg["g2_init"], cfg["dopp_start"],
                                     cfg["dopp_step"], cfg["dopp_count"], cfg["coh"], cfg["ncoh"],
                                     cfg["shift"] if snap_shift is None else snap_shift, cells_out)
    check_records(dut, records, want, results)
    return status, results


def search_cfg(**overrides):
    cfg = dict(band=0, shift=1, coh=0, ncoh=1, capture=1, g2_init=model.g2_init_for_delay(5),
               dopp_start=0, dopp_step=0, dopp_count=1)
    cfg.update(overrides)
    return cfg


async def feed_tracker(dut, cells):
    """Drive the stand-alone tracker with (bin, value) pairs in arrival order."""
    for index, (bin_index, value) in enumerate(cells):
        await FallingEdge(dut.clk_i)
        dut.trk_valid_i.value = 1
        dut.trk_bin_i.value = int(bin_index)
        dut.trk_value_i.value = int(value)
        dut.trk_start_i.value = int(index == 0)
        dut.trk_final_i.value = int(index == len(cells) - 1)
        await FallingEdge(dut.clk_i)
        dut.trk_valid_i.value = 0
        dut.trk_start_i.value = 0
        dut.trk_final_i.value = 0
    await within(RisingEdge(dut.trk_result_o), RESULT_CYCLES, "tracker result", PERIOD_NS)
    await ReadOnly()
    return {
        "peak_bin": int(dut.trk_peak_bin_o.value),
        "peak": int(dut.trk_peak_o.value),
        "second_bin": int(dut.trk_second_bin_o.value),
        "second": int(dut.trk_second_o.value),
        "mean": int(dut.trk_mean_o.value),
    }


def noise(rng, count, sigma=2.0):
    raw = np.clip(np.floor(rng.normal(0.0, sigma, (2, count)) + 0.5), -8, 7).astype(np.int64)
    return raw[0], raw[1]



@cocotb.test()
async def test_tracker(dut):
    """peak, second peak outside the four-bin exclusion and mean, for any order of arrival"""
    rng = np.random.default_rng(2)
    await reset(dut)
    bins = np.arange(model.CODE_BINS)
    cases = []

    values = np.zeros(model.CODE_BINS, dtype=np.int64)
    values[[7, 10, 12]] = [9, 10, 11]
    cases.append(("rising cells 9, 10, 11 at bins 7, 10, 12", values, bins))

    values = rng.integers(0, 10, model.CODE_BINS)
    values[[1, 3998, 3997, 3996, 6]] = [100, 90, 80, 70, 60]
    cases.append(("peak at bin 1, exclusion across the wrap", values, bins))

    values = rng.integers(0, 10, model.CODE_BINS)
    values[[3999, 2, 3, 4, 3993]] = [100, 95, 85, 75, 65]
    cases.append(("peak at bin 3999, exclusion across the wrap", values, bins))

    values = rng.integers(0, 40, model.CODE_BINS)
    cases.append(("many ties, arrival in bin order", values, bins))

    values = rng.permutation(model.CODE_BINS) * 1_000_003 % (1 << 32)
    cases.append(("distinct values, random order", values, rng.permutation(model.CODE_BINS)))

    values = np.arange(model.CODE_BINS, dtype=np.int64) * 1000 + (1 << 31)
    cases.append(("rising values, mean near full scale", values, bins))

    for name, values, order in cases:
        got = await feed_tracker(dut, [(b, values[b]) for b in order])
        want = model.track(values)
        dut._log.info("%s: got %s", name, got)
        assert got == want, f"{name}: got {got}, expected {want}"
    assert got["second_bin"] != 0


@cocotb.test()
async def test_configs(dut):
    """capture on L2 with other data on L1 and L5, then reuse the snapshot with each coherent setting"""
    rng = np.random.default_rng(3)
    await reset(dut)
    g2 = model.g2_init_for_delay(7)
    l2 = model.synthesize(rng, g2, 12345.6, 1800.0, 48.0, DEPTH)
    l1 = noise(rng, DEPTH)
    l5 = noise(rng, DEPTH, 3.0)
    await load_samples(dut, pack_samples(l1, l2, l5))
    dut.play_i.value = 1
    raw_i, raw_q = l2

    cfg = search_cfg(band=1, g2_init=g2, coh=0, ncoh=2, dopp_start=model.fcw_of(1000),
                     dopp_step=model.fcw_of(500), dopp_count=3)
    status, results = await search(dut, raw_i, raw_q, rng=rng, **cfg)
    best = max(results, key=lambda r: r["peak"])
    dut._log.info("L2 capture: %d search cycles, peak %s", status["search_cycles"], best)
    assert status["snapshot_valid"] == 1 and status["busy"] == 0

    runs = [
        dict(coh=1, ncoh=2, dopp_count=1, dopp_start=model.fcw_of(2000)),
        dict(coh=2, ncoh=1, dopp_count=1, dopp_start=model.fcw_of(1500)),
        dict(coh=3, ncoh=7, dopp_count=1, dopp_start=model.fcw_of(1700)),
        dict(coh=0, ncoh=0, dopp_count=0, dopp_start=model.fcw_of(-3000)),
        dict(coh=0, ncoh=1, dopp_count=2, dopp_start=model.fcw_of(1500),
             g2_init=model.g2_init_for_delay(9), shift=3),
    ]
    for run in runs:
        cfg = search_cfg(**{"band": 1, "g2_init": g2, "capture": 0, "dopp_step": model.fcw_of(500),
                            **run})
        status, results = await search(dut, raw_i, raw_q, rng=rng, snap_shift=1, **cfg)
        dut._log.info("reuse %s: %d search cycles, peak bin %d", run, status["search_cycles"],
                      results[0]["peak_bin"])

    # a record left waiting stalls the last pass of the next Doppler bin
    cfg = search_cfg(band=1, g2_init=g2, capture=0, coh=0, ncoh=1, dopp_count=3,
                     dopp_start=model.fcw_of(1000), dopp_step=model.fcw_of(500))
    status, _ = await search(dut, raw_i, raw_q, hold=[100_000, 0, 0], **cfg)
    dut._log.info("held record: %d search cycles", status["search_cycles"])
    assert status["search_cycles"] > 3 * 16 * 4000 + 100_000 - 64_000


@cocotb.test()
async def test_abort_and_reset(dut):
    """abort in capture and in search, reset in capture, start in the first cycle after reset, and
    the search cycles of a search on the held snapshot"""
    rng = np.random.default_rng(4)
    await reset(dut)
    raw_i, raw_q = noise(rng, DEPTH)
    await load_samples(dut, pack_samples((raw_i, raw_q)))
    dut.play_i.value = 1

    await pulse(dut, "start_i", pack_cfg(**search_cfg()))
    await ClockCycles(dut.clk_i, 50_000)
    assert unpack_status(dut.status_o.value)["capturing"] == 1
    await pulse(dut, "abort_i")
    await wait_done(dut)
    await ClockCycles(dut.clk_i, 2)
    status = unpack_status(dut.status_o.value)
    assert status["busy"] == 0 and status["snapshot_valid"] == 0

    await pulse(dut, "start_i", pack_cfg(**search_cfg(capture=0)))
    await ClockCycles(dut.clk_i, 20)
    assert unpack_status(dut.status_o.value)["busy"] == 0, "search without a snapshot must not start"

    await pulse(dut, "start_i", pack_cfg(**search_cfg()))
    await ClockCycles(dut.clk_i, 100_000)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3, rising=False)
    status = unpack_status(dut.status_o.value)
    assert status == {"search_cycles": 0, "capture_start": 0, "snapshot_valid": 0, "capturing": 0,
                      "busy": 0}
    assert dut.rec_valid_o.value == 0 and dut.done_o.value == 0
    cfg = search_cfg(g2_init=model.g2_init_for_delay(8), dopp_start=model.fcw_of(250))
    dut.rst_ni.value = 1
    dut.cfg_i.value = pack_cfg(**cfg)
    dut.start_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.start_i.value = 0
    await search(dut, raw_i, raw_q, started=True, **cfg)

    cfg = search_cfg(capture=0, dopp_count=4, dopp_start=model.fcw_of(-1000),
                     dopp_step=model.fcw_of(500))
    await pulse(dut, "start_i", pack_cfg(**cfg))
    records = await within(collect(dut, stop_after=1), CAPTURE_CYCLES + BIN_CYCLES, "first record", PERIOD_NS)
    await ClockCycles(dut.clk_i, 30_000)
    await pulse(dut, "abort_i")
    await wait_done(dut)
    seen = await First(RisingEdge(dut.rec_valid_o), Timer(100_000 * PERIOD_NS, "ns"))
    assert not isinstance(seen, RisingEdge), "record after abort"
    assert unpack_status(dut.status_o.value)["busy"] == 0
    assert len(records) == 1

    cfg = search_cfg(capture=0, g2_init=model.g2_init_for_delay(6), coh=1, ncoh=1)
    status, _ = await search(dut, raw_i, raw_q, **cfg)
    assert status["search_cycles"] == 16 * 8000 + 380, \
        f"{status['search_cycles']} search cycles on a snapshot, expected {16 * 8000 + 380}"


def detection_case(seed):
    rng = np.random.default_rng(1000 + seed)
    g2 = model.g2_init_for_delay(int(rng.integers(5, 1000)))
    delay = float(rng.uniform(0.0, 40_000.0))
    doppler = float(rng.uniform(-5000.0, 5000.0))
    return rng, g2, delay, doppler


DOPP_START_HZ = -5000
DOPP_STEP_HZ = 500
DOPP_BINS = 21
CN0 = 42.0
MODEL_SEEDS = 200
RTL_SEEDS = 8


def detection_samples(seed):
    """The raw samples of a seeded case from the capture start on, delay counted from there."""
    rng, g2, delay, doppler = detection_case(seed)
    raw_i, raw_q = model.synthesize(rng, g2, delay, doppler, CN0, RAW_NEEDED)
    return raw_i, raw_q, g2, delay, doppler


def margin(cells, delay, doppler, start_hz):
    """True peak over the largest cell more than one code bin from the truth, in dB.

    The true peak is the largest cell within one code bin and one Doppler bin of the truth, as in
    the detection rule, so a negative margin is a miss. Also returns the code distance of the
    largest other cell from the truth.
    """
    grid = np.array(cells)
    distance = np.abs(np.arange(model.CODE_BINS) - model.true_bin(delay))
    distance = np.minimum(distance, model.CODE_BINS - distance)
    near = distance <= 1.0
    freqs = start_hz + DOPP_STEP_HZ * np.arange(len(cells))
    true_peak = grid[np.abs(freqs - doppler) <= DOPP_STEP_HZ][:, near].max()
    others = np.where(near, -1, grid)
    _, other_bin = np.unravel_index(np.argmax(others), grid.shape)
    ratio = max(int(true_peak), 1) / max(int(others.max()), 1)
    return 10.0 * np.log10(ratio), float(distance[other_bin])


def model_run(seed):
    """One seeded case captured at time zero and searched over the full grid on the model."""
    raw_i, raw_q, g2, delay, doppler = detection_samples(seed)
    snap_i, snap_q = model.decimate(raw_i, raw_q, 1)
    cells = []
    results = model.search(snap_i, snap_q, g2, model.fcw_of(DOPP_START_HZ),
                           model.fcw_of(DOPP_STEP_HZ), DOPP_BINS, 0, 4, cells)
    ok, best, code_error, dopp_error = model.detected(results, delay, doppler, DOPP_START_HZ,
                                                      DOPP_STEP_HZ)
    margin_db, _ = margin(cells, delay, doppler, DOPP_START_HZ)
    return dict(ok=ok, best=best, code_error=code_error, dopp_error=dopp_error, margin=margin_db,
                delay=delay, doppler=doppler, results={r["fcw"]: r for r in results})


def summary(result):
    return (result["peak_bin"], result["peak"], result["second_bin"], result["second"],
            result["mean"])


def reference_results(raw_i, raw_q, capture_start, g2, cfg):
    """The same search on the project model, in the form of the testbench model."""
    snap_i, snap_q = cph_acq.decimate(raw_i, raw_q, capture_start, cfg["shift"])
    found = cph_acq.search(snap_i, snap_q, g2, cfg["dopp_start"], cfg["dopp_step"],
                           cfg["dopp_count"], cfg["coh"], cfg["ncoh"], capture_start)
    return [dict(index=r.bin_index, bins=r.bins, last=r.last, peak_bin=r.peak_bin, peak=r.peak,
                 second_bin=r.second_bin, second=r.second, fcw=r.bin_fcw, mean=r.mean)
            for r in found]


@cocotb.test()
async def test_full_search(dut):
    """one 21 x 4000 search at 42 dB-Hz in RTL, bit-exact, with the cycle count"""
    await reset(dut)
    rng, g2, delay, doppler = detection_case(0)
    raw_i, raw_q = model.synthesize(rng, g2, delay, doppler, CN0, DEPTH)
    await load_samples(dut, pack_samples((raw_i, raw_q)))
    dut.play_i.value = 1
    cfg = search_cfg(g2_init=g2, coh=0, ncoh=4, dopp_start=model.fcw_of(DOPP_START_HZ),
                     dopp_step=model.fcw_of(DOPP_STEP_HZ), dopp_count=21)
    wall = time.time()
    status, results = await search(dut, raw_i, raw_q, **cfg)
    cycles = status["search_cycles"]
    ok, best, code_error, dopp_error = model.detected(
        results, delay - status["capture_start"], doppler, DOPP_START_HZ, DOPP_STEP_HZ)
    dut._log.info("search of 21 x 4000 bins: %d cycles against a limit of %d (capture of %d "
                  "cycles counted apart), %.0f s wall", cycles, SEARCH_LIMIT, RAW_NEEDED * 9,
                  time.time() - wall)
    dut._log.info("peak at code bin %d, Doppler bin %d, code error %.2f bins, Doppler error %.0f Hz",
                  best["peak_bin"], best["index"], code_error, dopp_error)
    assert cycles <= SEARCH_LIMIT
    assert ok


@cocotb.test()
async def test_detection_rate(dut):
    """detection rate at 42 dB-Hz on the bit-exact model, RTL bit-exact on its closest seeds"""
    wall = time.time()
    runs = {}
    for seed in range(MODEL_SEEDS):
        run = model_run(seed)
        runs[seed] = run
        if not run["ok"]:
            best = run["best"]
            dut._log.info("miss: seed %d, true bin %.2f, Doppler %.0f Hz, found bin %d in Doppler "
                          "bin %d (code error %.2f, Doppler error %.0f Hz)", seed,
                          model.true_bin(run["delay"]), run["doppler"], best["peak_bin"],
                          best["index"], run["code_error"], run["dopp_error"])
    hits = sum(run["ok"] for run in runs.values())
    rate = hits / MODEL_SEEDS
    dut._log.info("detection rate on the bit-exact model: %d of %d seeds (%.1f%%) at %.0f dB-Hz, "
                  "1 ms coherent, 4 non-coherent, %d Doppler bins, %.0f s wall", hits, MODEL_SEEDS,
                  100 * rate, CN0, DOPP_BINS, time.time() - wall)

    # misses first, then the smallest margins
    closest = sorted(runs, key=lambda seed: (runs[seed]["ok"], runs[seed]["margin"]))[:RTL_SEEDS]
    dut._log.info("smallest margins on the model: %s", ", ".join(
        f"seed {seed} {runs[seed]['margin']:.2f} dB" for seed in closest))
    assert rate >= 0.95

    # the model's own samples in RTL, over three Doppler bins around the truth
    wall = time.time()
    for number, seed in enumerate(closest):
        await reset(dut, clock=number == 0)
        model_i, model_q, g2, delay, doppler = detection_samples(seed)
        raw_i = np.zeros(DEPTH, dtype=np.int64)
        raw_q = np.zeros(DEPTH, dtype=np.int64)
        raw_i[:RAW_NEEDED] = model_i
        raw_q[:RAW_NEEDED] = model_q
        await load_samples(dut, pack_samples((raw_i, raw_q)))
        dut.play_i.value = 1
        centre = round((doppler - DOPP_START_HZ) / DOPP_STEP_HZ)
        first = min(max(centre - 1, 0), DOPP_BINS - 3)
        start_hz = DOPP_START_HZ + DOPP_STEP_HZ * first

        # step the start FCW along the grid to land on the model run's FCWs, not on fcw_of(start_hz)
        step = model.fcw_of(DOPP_STEP_HZ)
        grid_start = (model.fcw_of(DOPP_START_HZ) + first * step) & MASK32
        cfg = search_cfg(g2_init=g2, coh=0, ncoh=4, dopp_start=grid_start, dopp_step=step,
                         dopp_count=3)
        cells = []
        status, results = await search(dut, raw_i, raw_q, cells_out=cells, **cfg)
        dut.play_i.value = 0

        # the snapshot must be the one the model run searched
        start = status["capture_start"]
        assert start == 0, f"seed {seed}: capture at {start}, so not on the model run's samples"
        run = runs[seed]
        for result in results:
            assert summary(result) == summary(run["results"][result["fcw"]]), (
                f"seed {seed} Doppler bin {result['index']} differs from the model run")
        reference = reference_results(raw_i, raw_q, start, g2, cfg)
        for index, (result, other) in enumerate(zip(results, reference)):
            words = model.record_words(other, start, g2)
            assert model.record_words(result, start, g2) == words, (
                f"seed {seed} Doppler bin {index}: cph_acq gives {other}, acq_model {result}")

        ok, best, _, _ = model.detected(results, delay, doppler, start_hz, DOPP_STEP_HZ)
        margin_db, other_distance = margin(cells, delay, doppler, start_hz)
        dut._log.info("RTL seed %d: truth at code bin %.2f and %.0f Hz, peak at code bin %d and "
                      "%d Hz, %s, margin %.2f dB to a cell %.2f bins from the truth (%.2f dB over "
                      "%d Doppler bins on the model), bit-exact", seed, model.true_bin(delay),
                      doppler, best["peak_bin"], start_hz + DOPP_STEP_HZ * best["index"],
                      "detected" if ok else "missed", margin_db, other_distance, run["margin"],
                      DOPP_BINS)
    dut._log.info("RTL bit-exact with both models on %d seeds of 3 Doppler bins, %.0f s wall",
                  len(closest), time.time() - wall)
