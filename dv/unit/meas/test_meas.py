import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

NUM_ENGINES = 4
NUM_SLOTS = 9
NUM_CHANNELS = NUM_ENGINES * NUM_SLOTS
CYCLES_PER_SAMPLE = 9
PPS_LATENCY = 4
MASK64 = (1 << 64) - 1
MASK32 = (1 << 32) - 1

# unit timing rules
CMD_SETTLE = 3  # a command in cycle C decides the TIC flag of strobes from C + 3 on
FIRST_RECORD_LATENCY = 18  # bus valid cycle of the TIC to the first offer of the mark record
MARK_FIFO_DEPTH = 4
SET_DRAIN_CYCLES = 500
REC_BEATS = 8
REC_READ_LATENCY = 2  # a beat read in cycle k is on the beat output in cycle k + 2
LOOP_STATUS_LATENCY = 1  # the loop answers a status select in the next cycle

REC_MEAS = 2
REC_MARK = 4

SNAP_FIELDS = [
    ("chip", 20),
    ("code_frac", 32),
    ("epoch", 32),
    ("carr_cycles", 32),
    ("carr_phase", 32),
    ("carr_fcw", 32),
    ("code_fcw", 32),
    ("slewing", 1),
    ("loop_mode", 1),
]
SNAP_WR_BITS = 1 + 4 + sum(w for _, w in SNAP_FIELDS)
# loop_status_t from its top bit down, cn0 in the low bits as in LOOP_STATUS
STATUS_FIELDS = [
    ("rsvd", 5),
    ("pilot_inv", 1),
    ("bit_phase", 5),
    ("fll_on", 1),
    ("sec_sync", 1),
    ("bit_sync", 1),
    ("code_lock", 1),
    ("phase_lock", 1),
    ("cn0", 16),
]


def pack(fields):
    value = 0
    for v, width in fields:
        value = (value << width) | (v & ((1 << width) - 1))
    return value


def pack_cfg(period=0, start=0, pps_offset=0, pps_frac=0, pps_width=0, pps_tics=0):
    return pack([(period, 32), (start, 64), (pps_offset, 32), (pps_frac, 16), (pps_width, 32), (pps_tics, 16)])


def random_snap(rng):
    return {name: rng.getrandbits(width) for name, width in SNAP_FIELDS}


def random_status(rng):
    return {name: rng.getrandbits(width) for name, width in STATUS_FIELDS}


def status_word(st):
    return pack([(st[name], width) for name, width in STATUS_FIELDS])


def header(rtype, chan, flags, word):
    return rtype | (chan << 4) | (flags << 10) | (word << 32)


def pps_edge(offset, frac):
    e = 9 * ((offset << 16) | frac)
    cycles = (e + 0x8000) >> 16
    residual = e - (cycles << 16)
    assert -0x8000 <= residual < 0x8000
    return cycles, residual


class Scenario:
    """Inputs of one run: strobes, TIC commands, snapshot sources, consumers."""

    def __init__(self, seed, cycles):
        self.rng = random.Random(seed)
        self.cycles = cycles
        self.strobes = []
        self.cmds = {}
        self.latency = [3] * NUM_ENGINES
        self.enabled = lambda sample: set(range(NUM_CHANNELS))
        self.ready = lambda k: 1
        self.mark_ready = lambda k: 1
        # beats the host reads of record n, one a cycle; every beat in order unless a test says
        self.plan = lambda n: list(range(REC_BEATS))
        self.marks = {}
        self.status_change = {}

    def regular_strobes(self, first, spacing=(9,), end=None):
        k = first
        end = self.cycles - 4 if end is None else end
        while k < end:
            self.strobes.append(k)
            k += self.rng.choice(spacing)


class Trace:
    def __init__(self):
        self.tic_flags = {}
        self.sets = []
        self.offers = []
        self.pps = []
        self.events = []
        self.skips = []
        self.mark_records = []
        self.snaps = {}
        self.status_at = []
        self.selects = []
        self.counters = {}


async def reset(dut):
    dut.rst_ni.value = 0
    dut.bus_i.value = 0
    dut.tic_cmd_i.value = 0
    dut.tic_enable_i.value = 0
    dut.tic_cfg_i.value = 0
    dut.snap_i.value = 0
    dut.loop_status_i.value = 0
    dut.mark_valid_i.value = 0
    dut.mark_i.value = 0
    dut.tic_ready_i.value = 0
    dut.tic_rd_i.value = 0
    dut.mark_ready_i.value = 0
    dut.mark_rd_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    for _ in range(4):
        await FallingEdge(dut.clk_i)


def decode_meta(value):
    return {"count": value & 0xFF, "last": (value >> 8) & 1, "first": (value >> 9) & 1}


class Reader:
    """Host side of a beat-read record source. It reads the beats that plan(n) lists for record
    n, one a cycle from the cycle the record is offered, and takes the record in the cycle of its
    last read or later, when ready(k) allows. A record is complete when its last beat is back."""

    def __init__(self, ready, plan):
        self.ready = ready
        self.plan = plan
        self.taken = 0
        self.head = None
        self.inflight = []
        self.records = []

    def step(self, k, valid, meta, beat):
        """Outputs of cycle k in, read request and ready of cycle k out."""
        for record, index in [(r, i) for c, r, i in self.inflight if c == k]:
            record["beats"][index] = beat
        self.inflight = [item for item in self.inflight if item[0] != k]
        if self.head is not None:
            assert valid, f"cycle {k}: valid dropped before the take"
            assert meta == self.head["meta"], f"cycle {k}: meta changed before the take"
        elif valid:
            self.head = {"meta": meta, "beats": {}, "offer": k, "reads": list(self.plan(self.taken))}
        read = None
        take = False
        if self.head is not None:
            if self.head["reads"]:
                read = self.head["reads"].pop(0)
                self.inflight.append((k + REC_READ_LATENCY, self.head, read))
            if not self.head["reads"] and self.ready(k):
                take = True
                self.head["take"] = k
                self.records.append(self.head)
                self.head = None
                self.taken += 1
        return read, take

    def complete(self, record):
        return all(r is not record for _, r, _ in self.inflight)


def shuffled_plan(seed):
    """Every beat once in a random order, with up to two beats read again."""

    def plan(n):
        rng = random.Random(seed * 100003 + n)
        beats = list(range(REC_BEATS))
        rng.shuffle(beats)
        for _ in range(rng.randrange(3)):
            beats.insert(rng.randrange(len(beats) + 1), rng.randrange(REC_BEATS))
        return beats

    return plan


def drive_read(port, read):
    port.value = 0 if read is None else (1 << 3) | read


async def run(dut, sc):
    """Play a scenario; the bus and the snapshot ports behave as cph_fe and the engines would."""
    trace = Trace()
    strobe_set = set(sc.strobes)
    rx = 0
    bus = 0
    pending_snaps = {}
    status = [random_status(sc.rng) for _ in range(NUM_CHANNELS)]
    answer = 0
    tic_host = Reader(sc.ready, sc.plan)
    mark_host = Reader(sc.mark_ready, lambda n: list(range(REC_BEATS)))
    sample_index = 0
    dut.rst_ni.value = 1
    for k in range(sc.cycles):
        if k > 0:
            await FallingEdge(dut.clk_i)

        # outputs of this cycle, and the host's reads and takes
        valid = int(dut.tic_valid_o.value)
        trace.pps.append(int(dut.pps_o.value))
        if int(dut.tic_event_o.value):
            trace.events.append(k)
        if int(dut.tic_skip_o.value):
            trace.skips.append(k)
        if valid:
            trace.offers.append(k)
        read, take = tic_host.step(k, valid, decode_meta(int(dut.tic_meta_o.value)), int(dut.tic_beat_o.value))
        drive_read(dut.tic_rd_i, read)
        dut.tic_ready_i.value = int(take)
        read, take = mark_host.step(
            k, int(dut.mark_valid_o.value), decode_meta(int(dut.mark_meta_o.value)), int(dut.mark_beat_o.value)
        )
        drive_read(dut.mark_rd_i, read)
        dut.mark_ready_i.value = int(take)

        # loop status: the answer to the select of the last cycle, from the status of that cycle
        if k in sc.status_change:
            status = [random_status(sc.rng) for _ in range(NUM_CHANNELS)]
        trace.status_at.append(status)
        select = int(dut.loop_status_sel_o.value)
        trace.selects.append(select)
        dut.loop_status_i.value = answer
        answer = status_word(status[select]) if select < NUM_CHANNELS else 0

        # inputs of this cycle
        if k in sc.cmds:
            enable, cfg = sc.cmds[k]
            dut.tic_cmd_i.value = 1
            dut.tic_enable_i.value = enable
            dut.tic_cfg_i.value = pack_cfg(**cfg)
        else:
            dut.tic_cmd_i.value = 0
            dut.tic_enable_i.value = 0
        if k in sc.marks:
            dut.mark_valid_i.value = 1
            dut.mark_i.value = (sc.marks[k][0] << 8) | sc.marks[k][1]
        else:
            dut.mark_valid_i.value = 0
        snaps = pending_snaps.pop(k, {})
        word = 0
        for e, (slot, snap) in snaps.items():
            fields = [(1, 1), (slot, 4)] + [(snap[n], w) for n, w in SNAP_FIELDS]
            word |= pack(fields) << (SNAP_WR_BITS * e)
        dut.snap_i.value = word
        if k - 1 in strobe_set:
            dut.bus_i.value = bus | (1 << 89)
        else:
            dut.bus_i.value = bus

        # fe samples tic_next_o in the strobe cycle
        if k in strobe_set:
            await Timer(1, unit="ns")
            tic = int(dut.tic_next_o.value)
            trace.tic_flags[k] = (rx, tic)
            bus = (tic << 88) | (rx << 24) | sc.rng.getrandbits(24)
            if tic:
                v = k + 1
                for ch in sorted(sc.enabled(sample_index)):
                    e, s = divmod(ch, NUM_SLOTS)
                    snap = random_snap(sc.rng)
                    trace.snaps[(v, ch)] = snap
                    at = v + s + sc.latency[e]
                    assert e not in pending_snaps.setdefault(at, {})
                    pending_snaps[at][e] = (s, snap)
            rx += 1
            sample_index += 1

    # sets from the taken records, each complete once its last beat is back
    current_set = None
    for record in tic_host.records:
        if not tic_host.complete(record):
            break
        meta = record["meta"]
        if meta["first"]:
            current_set = {"records": [], "take_cycles": [], "offer_cycles": []}
        if current_set is None:
            continue
        current_set["records"].append({"beats": record["beats"], **meta})
        current_set["take_cycles"].append(record["take"])
        current_set["offer_cycles"].append(record["offer"])
        if meta["last"]:
            trace.sets.append(current_set)
            current_set = None
    trace.mark_records = [
        (record["take"], {"beats": [record["beats"][b] for b in range(REC_BEATS)], **record["meta"]})
        for record in mark_host.records
        if mark_host.complete(record)
    ]

    trace.counters = {
        "tic_count": int(dut.tic_count_o.value),
        "tic_skipped": int(dut.tic_skipped_o.value),
        "mark_count": int(dut.mark_count_o.value),
        "mark_lost": int(dut.mark_lost_o.value),
    }
    return trace


# reference model


def expected_tics(sc):
    """TIC strobes with their index and PPS placement, from the schedule rules."""
    armed = False
    next_tic = 0
    index = 0
    pps_phase = 0
    cfg = {}
    tics = []
    strobe_set = set(sc.strobes)
    pending = sorted(sc.cmds.items())
    rx = 0
    for k in range(sc.cycles):
        # a strobe before a command has settled is decided by the schedule before it
        while pending and pending[0][0] + CMD_SETTLE <= k:
            _, (enable, new_cfg) = pending.pop(0)
            armed = bool(enable)
            if enable:
                cfg = dict(new_cfg)
                next_tic = cfg.get("start", 0)
                index = 0
                pps_phase = 0
        if k not in strobe_set:
            continue
        if armed and rx >= next_tic:
            tics_pps = cfg.get("pps_tics", 0)
            place = tics_pps != 0 and pps_phase == 0
            if tics_pps:
                pps_phase = (pps_phase + 1) % tics_pps
            tics.append({"strobe": k, "rx": rx, "index": index, "pps": place, "cfg": dict(cfg)})
            index += 1
            if cfg.get("period", 0) == 0:
                armed = False
            else:
                next_tic = rx + cfg["period"]
        rx += 1
    return tics


def expected_pps(sc, tics):
    """pps_o level per cycle; a later PPS TIC cancels an edge still counting down."""
    rises = []
    for t in tics:
        if not t["pps"]:
            continue
        cycles, _ = pps_edge(t["cfg"].get("pps_offset", 0), t["cfg"].get("pps_frac", 0))
        rises = [r for r in rises if r[0] <= t["strobe"] + 3]
        rises.append((t["strobe"] + PPS_LATENCY + cycles, max(1, t["cfg"].get("pps_width", 0))))
    level = [0] * sc.cycles
    for rise, width in rises:
        for k in range(rise, min(rise + width, sc.cycles)):
            level[k] = 1
    return level, [r for r, _ in rises]


def expected_set(t, enabled, snaps, status_options, skipped_before):
    """Records of the set, each as the list of beat lists it may hold, one per loop status that
    its channel may have been read with."""
    v = t["strobe"] + 1
    mask = sum(1 << ch for ch in enabled)
    count = 1 + len(enabled)
    residual = 0
    if t["pps"]:
        _, residual = pps_edge(t["cfg"].get("pps_offset", 0), t["cfg"].get("pps_frac", 0))
    flags = 1 | (int(t["pps"]) << 1)
    mark = [
        header(REC_MARK, 0, flags, t["index"]),
        t["rx"],
        (int(t["pps"]) << 40) | (count << 32) | (residual & MASK32),
        mask,
        skipped_before,
        0,
        0,
        0,
    ]
    records = [[mark]]
    for position, ch in enumerate(sorted(enabled)):
        snap = snaps[(v, ch)]
        candidates = []
        for st in status_options(position, ch):
            flags = (
                snap["slewing"]
                | (snap["loop_mode"] << 1)
                | (st["phase_lock"] << 2)
                | (st["code_lock"] << 3)
                | ((st["bit_sync"] | st["sec_sync"]) << 4)
            )
            candidates.append(
                [
                    header(REC_MEAS, ch, flags, snap["epoch"]),
                    t["rx"],
                    (snap["chip"] << 32) | snap["code_frac"],
                    (snap["carr_cycles"] << 32) | snap["carr_phase"],
                    (snap["code_fcw"] << 32) | snap["carr_fcw"],
                    status_word(st),
                    t["index"],
                    0,
                ]
            )
        records.append(candidates)
    return records, count


def check_run(dut, sc, trace, check_pps=True):
    errors = []
    tics = expected_tics(sc)

    # tic flags seen by the front end
    want = {t["strobe"] for t in tics}
    got = {k for k, (_, tic) in trace.tic_flags.items() if tic}
    if want != got:
        errors.append(f"TIC strobes differ: missing {sorted(want - got)[:8]}, extra {sorted(got - want)[:8]}")

    # events, skips and sets
    if trace.events != [t["strobe"] + 2 for t in tics]:
        errors.append(f"tic_event_o cycles {trace.events[:8]}, expected {[t['strobe'] + 2 for t in tics][:8]}")
    busy_until = -1
    skipped = 0
    sets = iter(trace.sets)
    sample_of = {k: i for i, k in enumerate(sc.strobes)}
    expected_skips = []
    for t in tics:
        v = t["strobe"] + 1
        if v <= busy_until:
            skipped += 1
            expected_skips.append(v + 1)
            continue
        observed = next(sets, None)
        if observed is None:
            # a set started near the end of the run is still going out and keeps later TICs skipped
            if t["strobe"] < sc.cycles - SET_DRAIN_CYCLES:
                errors.append(f"no record set for the TIC at strobe {t['strobe']}")
            busy_until = sc.cycles
            continue
        enabled = sc.enabled(sample_of[t["strobe"]])
        # A measurement record holds the status that the loop gave for a select of its channel
        # made after the TIC, early enough for the answer to be in before the record is offered.
        offers = observed["offer_cycles"]

        def status_options(position, ch, offers=offers, v=v):
            offer = offers[min(position + 1, len(offers) - 1)]
            options = []
            for c in range(v, offer - LOOP_STATUS_LATENCY):
                if trace.selects[c] == ch and trace.status_at[c][ch] not in options:
                    options.append(trace.status_at[c][ch])
            return options

        records, count = expected_set(t, enabled, trace.snaps, status_options, skipped)
        got_records = [r["beats"] for r in observed["records"]]
        for i, (g, candidates) in enumerate(zip(got_records, records)):
            if not candidates:
                errors.append(f"TIC {t['index']} record {i}: its channel was never selected before the record")
                break
            if not any(all(w[b] == value for b, value in g.items()) for w in candidates):
                got = {b: hex(value) for b, value in sorted(g.items())}
                errors.append(f"TIC {t['index']} record {i}: got {got}, want {[hex(x) for x in candidates[-1]]}")
                break
        if len(got_records) != len(records):
            errors.append(f"TIC {t['index']}: {len(got_records)} records, expected {len(records)}")
        if any(r["count"] != count for r in observed["records"]):
            errors.append(f"TIC {t['index']}: count field wrong")
        if observed["records"][0]["first"] != 1 or any(r["first"] for r in observed["records"][1:]):
            errors.append(f"TIC {t['index']}: first flags wrong")
        first_offer = min(k for k in trace.offers if k >= v)
        if first_offer != v + FIRST_RECORD_LATENCY:
            errors.append(f"TIC {t['index']}: first record offered in cycle {first_offer}, expected {v + FIRST_RECORD_LATENCY}")
        busy_until = observed["take_cycles"][-1]
        observed["tic"] = t
    if next(sets, None) is not None:
        errors.append("more record sets than expected")
    if trace.skips != expected_skips:
        errors.append(f"tic_skip_o cycles {trace.skips[:8]}, expected {expected_skips[:8]}")
    if trace.counters["tic_count"] != len(tics) or trace.counters["tic_skipped"] != skipped:
        errors.append(f"counters {trace.counters}, expected {len(tics)} TICs and {skipped} skipped")

    # pps
    if check_pps:
        level, _ = expected_pps(sc, tics)
        bad = [k for k in range(sc.cycles) if level[k] != trace.pps[k]]
        if bad:
            errors.append(f"pps_o differs in cycles {bad[:10]}")

    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches"
    return tics


# tests


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def tic_schedule(dut):
    sc = Scenario(201, 9000)
    sc.regular_strobes(20, spacing=(9, 9, 10, 13))
    strobes = sc.strobes
    # start in the future, stop, re-arm with start in the past, single shot, commands in and near strobe cycles
    sc.cmds[5] = (1, {"period": 8, "start": 30})
    sc.cmds[strobes[200]] = (0, {})
    sc.cmds[strobes[230] - 1] = (1, {"period": 10, "start": 0})
    sc.cmds[strobes[420]] = (1, {"period": 9, "start": 0})
    sc.cmds[strobes[520] - 2] = (1, {"period": 0, "start": 560})
    sc.cmds[strobes[600] - 3] = (1, {"period": 0, "start": 0})
    sc.cmds[strobes[640] + 1] = (1, {"period": 12, "start": 650})
    await reset(dut)
    trace = await run(dut, sc)
    tics = check_run(dut, sc, trace)
    assert len(tics) > 60
    starts = [t["rx"] for t in tics if t["index"] == 0]
    assert 30 in starts and 560 in starts and 650 in starts


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def tic_command_before_strobe(dut):
    # a rearm or stop up to two cycles before a TIC strobe leaves that TIC to the old schedule
    first = 10
    period = 200
    pps = {"pps_tics": 1, "pps_offset": 3, "pps_frac": 0x2000, "pps_width": 3}
    cases = [(lead, enable) for lead in range(CMD_SETTLE + 1) for enable in (1, 0)]
    sc = Scenario(209, 3000 * len(cases))
    sc.regular_strobes(first)
    targets = []
    arm = 100
    for lead, enable in cases:
        start = (arm - first) // CYCLES_PER_SAMPLE + 4
        rx = start + period
        strobe = first + CYCLES_PER_SAMPLE * rx
        sc.cmds[arm] = (1, {"period": period, "start": start, **pps})
        sc.cmds[strobe - lead] = (enable, {"period": period, "start": rx + 50, **pps, "pps_offset": 5})
        targets.append((lead, enable, rx, strobe))
        arm = strobe + 1000
    await reset(dut)
    trace = await run(dut, sc)
    labels = {}
    for lead, enable, rx, strobe in targets:
        labels[rx] = f"command {lead} cycles before the strobe of sample {rx}, enable {enable}"
        assert trace.tic_flags[strobe] == (rx, int(lead < CMD_SETTLE)), labels[rx]
    check_run(dut, sc, trace)

    marks = {s["records"][0]["beats"][1]: s["records"][0]["beats"] for s in trace.sets}
    cycles, _ = pps_edge(pps["pps_offset"], pps["pps_frac"])
    for lead, enable, rx, strobe in targets:
        if lead < CMD_SETTLE:
            assert marks[rx][0] >> 32 == 1 and (marks[rx][2] >> 40) & 1, labels[rx]
            rise = strobe + PPS_LATENCY + cycles
            assert trace.pps[rise - 1 : rise + 1] == [0, 1], labels[rx]
        else:
            assert rx not in marks, labels[rx]
    # the first TIC of each arm, the TICs left to the old schedule and the first of each rearm
    assert trace.counters["tic_count"] == sum(1 + int(lead < CMD_SETTLE) + enable for lead, enable in cases)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def skip_when_busy(dut):
    sc = Scenario(202, 9000)
    sc.regular_strobes(10)
    sc.cmds[3] = (1, {"period": 2, "start": 4, "pps_tics": 3, "pps_offset": 1, "pps_frac": 0x4000, "pps_width": 2})
    sc.ready = lambda k: int(k % 8 == 0)
    await reset(dut)
    trace = await run(dut, sc)
    tics = check_run(dut, sc, trace)
    assert trace.counters["tic_skipped"] > 100
    assert sum(1 for t in tics if t["pps"]) > 100


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def capture_mask_missing_slots(dut):
    sc = Scenario(203, 24000)
    sc.regular_strobes(10, spacing=(9, 10))
    sc.latency = [0, 8, 3, 5]
    sc.plan = shuffled_plan(2032)
    masks = []
    rng = random.Random(2031)
    for _ in range(2600):
        kind = rng.randrange(5)
        if kind == 0:
            masks.append(set())
        elif kind == 1:
            masks.append({c for c in range(NUM_CHANNELS) if c // NUM_SLOTS != 1})
        elif kind == 2:
            masks.append({8, 9, 35})
        else:
            masks.append({c for c in range(NUM_CHANNELS) if rng.random() < 0.6})
    sc.enabled = lambda sample: masks[sample]
    # every sample a TIC, so the next sample's snapshots arrive while a set is captured
    sc.cmds[3] = (1, {"period": 1, "start": 0})
    sc.status_change = {k: True for k in range(0, sc.cycles, 97)}
    sc.ready = lambda k: int((k * 7) % 5 != 0)
    await reset(dut)
    trace = await run(dut, sc)
    check_run(dut, sc, trace)
    assert len(trace.sets) > 100
    assert any(len(s["records"]) == 1 for s in trace.sets)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def pps_placement(dut):
    sc = Scenario(204, 16000)
    sc.regular_strobes(10)
    offsets = [
        (0, 0x0000, 0),
        (0, 0x8000, 1),
        (0, 0x7FFF, 0),
        (1, 0x0001, 5),
        (3, 0xFFFF, 2),
        (7, 0x1C72, 0),
        (12, 0xE38E, 3),
        (20, 0x5555, 1),
    ]
    k = 5
    for offset, frac, width in offsets:
        sc.cmds[k] = (1, {"period": 30, "start": 0, "pps_tics": 2, "pps_offset": offset, "pps_frac": frac, "pps_width": width})
        k += 1900
    await reset(dut)
    trace = await run(dut, sc)
    tics = check_run(dut, sc, trace)
    residuals = {pps_edge(o, f)[1] for o, f, _ in offsets}
    assert len(residuals) >= 5
    placed = [t for t in tics if t["pps"]]
    assert len(placed) >= 2 * len(offsets)
    # the rising edges, counted from each PPS TIC's strobe
    _, rises = expected_pps(sc, tics)
    for t in placed:
        cycles, _ = pps_edge(t["cfg"]["pps_offset"], t["cfg"]["pps_frac"])
        rise = t["strobe"] + PPS_LATENCY + cycles
        assert trace.pps[rise] == 1 and trace.pps[rise - 1] == 0, f"no rise in cycle {rise}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def pps_rounding_carry(dut):
    # near 113.78 samples the rounding of the low half of 9 * offset carries into the high half
    sc = Scenario(206, 8000)
    sc.regular_strobes(10)
    offsets = [(113, 47332, 0), (113, 47400, 1)]
    # the second arm comes after the third edge of the first, so no edge is pending at the re-arm
    for k, (offset, frac, width) in zip((5, 3800), offsets):
        sc.cmds[k] = (1, {"period": 30, "start": 0, "pps_tics": 5, "pps_offset": offset, "pps_frac": frac, "pps_width": width})
    await reset(dut)
    trace = await run(dut, sc)
    tics = check_run(dut, sc, trace)
    placed = [t for t in tics if t["pps"]]
    checked = 0
    for t in placed:
        cycles, residual = pps_edge(t["cfg"]["pps_offset"], t["cfg"]["pps_frac"])
        assert cycles == 1024 and residual < 0
        rise = t["strobe"] + PPS_LATENCY + cycles
        if rise < len(trace.pps):
            assert trace.pps[rise] == 1 and trace.pps[rise - 1] == 0, f"no rise in cycle {rise}"
            checked += 1
    assert checked >= 2 * len(offsets)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def streaming_500_cycles(dut):
    sc = Scenario(205, 3000)
    sc.regular_strobes(10)
    sc.cmds[3] = (1, {"period": 60, "start": 2})
    # the ring writer takes one record per eight cycles
    sc.ready = lambda k: int(k % 8 == 0)
    await reset(dut)
    trace = await run(dut, sc)
    tics = check_run(dut, sc, trace)
    worst = 0
    for s in trace.sets:
        assert len(s["records"]) == 1 + NUM_CHANNELS
        worst = max(worst, s["take_cycles"][-1] - s["tic"]["strobe"])
        # a record is on offer in every cycle of the set, so every ready cycle takes one
        first, last = s["take_cycles"][0], s["take_cycles"][-1]
        waiting = [k for k in range(first, last + 1) if sc.ready(k) and k not in s["take_cycles"]]
        assert not waiting, f"ready cycles without a record: {waiting[:5]}"
    dut._log.info(f"last TIC record taken {worst} cycles after the TIC strobe at one record per 8 cycles")
    assert len(tics) >= 3 and worst < 500 - 8


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def streaming_back_to_back(dut):
    sc = Scenario(206, 1500)
    sc.regular_strobes(10)
    sc.cmds[3] = (1, {"period": 40, "start": 0})
    # the host reads one beat of each record, in the cycle it takes the record
    sc.plan = lambda n: [n % REC_BEATS]
    await reset(dut)
    trace = await run(dut, sc)
    check_run(dut, sc, trace)
    for s in trace.sets:
        cycles = s["take_cycles"]
        assert cycles == list(range(cycles[0], cycles[0] + 1 + NUM_CHANNELS))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def input_marks(dut):
    sc = Scenario(207, 1200)
    sc.regular_strobes(10)
    rng = random.Random(2071)
    mark_cycles = sorted(rng.sample(range(20, 1100), 60))
    sc.marks = {k: (rng.getrandbits(64), rng.getrandbits(8)) for k in mark_cycles}
    # stall the consumer for a while so the FIFO fills and marks are lost
    sc.mark_ready = lambda k: int(not (200 <= k < 700) and k % 3 == 0)
    await reset(dut)
    trace = await run(dut, sc)

    # model: every mark gets the next index, one that finds the FIFO full is lost, and the host
    # takes a record once it has read its eight beats, one a cycle
    fifo = []
    lost = 0
    taken = []
    reads = 0
    for k in range(sc.cycles):
        full = len(fifo) >= MARK_FIFO_DEPTH
        if fifo:
            reads = min(reads + 1, REC_BEATS)
            if reads == REC_BEATS and sc.mark_ready(k):
                taken.append(fifo.pop(0))
                reads = 0
        if k in sc.marks:
            index = mark_cycles.index(k)
            if full:
                lost += 1
            else:
                fifo.append((index, sc.marks[k], lost))
    assert lost > 5
    expected = [
        [header(REC_MARK, 0, 0, index), mark[0], mark[1], lost_before, 0, 0, 0, 0]
        for index, mark, lost_before in taken
    ]
    got = [rec["beats"] for _, rec in trace.mark_records]
    assert got == expected, f"mark records differ, first got {got[:2]}, want {expected[:2]}"
    assert all(rec["first"] and rec["last"] and rec["count"] == 1 for _, rec in trace.mark_records)
    assert trace.counters["mark_count"] == len(mark_cycles)
    assert trace.counters["mark_lost"] == lost


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def open_during_set(dut):
    sc = Scenario(208, 9000)
    sc.regular_strobes(10, spacing=(9, 9, 11))
    sc.latency = [0, 8, 3, 5]

    # restarting on even samples, so their first snapshot belongs to the next sample
    late = {0, 8, 17, 22, 35}
    everyone = set(range(NUM_CHANNELS))
    sc.enabled = lambda sample: everyone - late if sample % 2 == 0 else everyone
    sc.cmds[3] = (1, {"period": 1, "start": 0})
    rng = random.Random(2081)
    stalls = {k for k in range(sc.cycles) if rng.random() < 0.3}
    sc.ready = lambda k: int(k not in stalls)
    sc.plan = shuffled_plan(2082)
    await reset(dut)
    trace = await run(dut, sc)
    check_run(dut, sc, trace)

    sample_of = {k: i for i, k in enumerate(sc.strobes)}
    parities = set()
    for s in trace.sets:
        sample = sample_of[s["tic"]["strobe"]]
        parities.add(sample % 2)
        chans = [(r["beats"][0] >> 4) & 0x3F for r in s["records"][1:]]
        mask = s["records"][0]["beats"][3]
        if sample % 2 == 0:
            assert not late & set(chans), f"TIC {s['tic']['index']}: records for {sorted(late & set(chans))}"
            assert all(not (mask >> ch) & 1 for ch in late), f"TIC {s['tic']['index']}: mask {mask:#x}"
            assert len(s["records"]) == 1 + NUM_CHANNELS - len(late)
        else:
            assert len(s["records"]) == 1 + NUM_CHANNELS
    assert parities == {0, 1}, f"sets only on sample parity {parities}"
    assert trace.counters["tic_skipped"] > 0
