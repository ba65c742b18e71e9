import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from corr_model import (CHAN_CMD, FLAGS, LOOP_EPOCH_MASK, LOOP_HDR, LOOP_POST, MASK32, MASK64,
                        MBOX_ENTRY_WIDTH, NUM_SLOTS, OP_CLOSE, OP_LOOPS_OFF, OP_LOOPS_ON, OP_OPEN,
                        OP_STEER, PIPE_COMMIT, SEC_PERIOD, SIG_CA, SIG_L2C, SIG_L5, SNAP_WR, STATUS,
                        CorrModel, Event, Update, unpack_entry)

NUM_ENGINES = 2
CHANS = NUM_ENGINES * NUM_SLOTS
FIRST_STROBE = 20
REC_BEATS = 8
REC_DUMP = 1


def unpack_sums(word):
    return [((word >> (64 * k)) & MASK32, ((word >> (64 * k)) >> 32) & MASK32) for k in range(6)]


def unpack_record(word):
    """Dump record read beat by beat: (header fields, sums), channel, type and sequence."""
    beats = [(word >> (64 * k)) & MASK64 for k in range(REC_BEATS)]
    head = beats[0]
    hdr = dict(epoch=head >> 32, rx_time=beats[1], flags=FLAGS.unpack((head >> 10) & 0x3F))
    sums = [(b & MASK32, b >> 32) for b in beats[2:]]
    return (hdr, sums), (head >> 4) & 0x3F, head & 0xF, (head >> 16) & 0xFFFF


def unpack_loop(word):
    return LOOP_HDR.unpack(word >> (6 * 64)), unpack_sums(word)


def make_cfg(rng, sig, band, rec_en=1):
    cfg = dict(sig=sig, band=band, rec_en=rec_en,
               half_spacing=rng.randint(0x0CCCCCCD, 0x80000000),
               nh_data=0, nh_pilot=0, code0=0, code1=0, code2=0)
    if sig == SIG_CA:
        cfg.update(code0=0x3FF, code1=rng.randint(1, 0x3FF), code_len=rng.choice([31, 63, 1023]),
                   short_len=0)
    elif sig == SIG_L5:
        short_len = rng.randint(40, 49)
        cfg.update(code0=0x1FFF, code1=rng.randint(1, 0x1FFF), code2=rng.randint(1, 0x1FFF),
                   code_len=rng.randint(short_len + 5, 2 * short_len), short_len=short_len,
                   nh_data=rng.getrandbits(20), nh_pilot=rng.getrandbits(20))
    else:
        cfg.update(code0=rng.randint(1, (1 << 27) - 1), code1=rng.randint(1, (1 << 27) - 1),
                   short_len=rng.randint(150, 400), code_len=rng.randint(100, 300))
    return cfg


def open_event(rng, cycle, chan, sig=None, band=None, rec_en=1, code_len=None):
    sig = rng.choice([SIG_CA, SIG_L2C, SIG_L5]) if sig is None else sig
    band = rng.randint(0, 2) if band is None else band
    cfg = make_cfg(rng, sig, band, rec_en)
    if code_len is not None:
        cfg["code_len"] = code_len
    update = Update(carr_fcw=rng.getrandbits(32),
                    code_fcw=rng.randint(int(0.55 * 2**32), int(0.97 * 2**32)))
    return Event(cycle, "cmd", chan, OP_OPEN, cfg, update)


def steer_event(rng, cycle, chan, slew_chips=0, slew_frac=0, coh=None, sec=None):
    update = Update(carr_fcw=rng.getrandbits(32),
                    code_fcw=rng.randint(int(0.55 * 2**32), int(0.97 * 2**32)),
                    slew_chips=slew_chips, slew_frac=slew_frac)
    if coh is not None:
        update.coh_valid, update.coh = 1, coh
    if sec is not None:
        update.sec_valid, update.sec_phase = 1, sec
    return Event(cycle, "cmd", chan, OP_STEER, update=update)


def loop_post(rng, cycle, chan, offset=None, coh=None):
    update = Update(carr_fcw=rng.getrandbits(32),
                    code_fcw=rng.randint(int(0.55 * 2**32), int(0.97 * 2**32)))
    if coh is not None:
        update.coh_valid, update.coh = 1, coh
    if offset is not None:
        update.sec_valid, update.sec_phase = 1, offset
    return Event(cycle, "post", chan, update=update)


def free_cycle(used, cycle):
    while cycle in used:
        cycle += 1
    used.add(cycle)
    return cycle


COH_EPOCHS = [1, 2, 4, 5, 10, 20]


def expect_align(chan, hdr, offset, coh, epochs, what):
    """Alignment of an entry whose secondary index is its epoch count plus offset, modulo 20, and
    whose interval holds the given number of epochs."""
    epoch = hdr["epoch"]
    want = dict(epoch_mod=epoch % SEC_PERIOD, sec_index=(epoch + offset) % SEC_PERIOD, coh=coh,
                epochs=epochs)
    assert hdr["align"] == want, f"chan {chan} epoch {epoch} ({what}): align {hdr['align']} != {want}"


def epochs_since(entries, at):
    """Epochs from the dump before entry at, read from the epoch counts of the two entries."""
    return entries[at]["epoch"] - entries[at - 1]["epoch"]


def expect_schedule(chan, entries, land, offset, coh, what):
    """Dumps after the landing epoch: every dump epoch whose index is a multiple of the length.
    The first interval starts at the landing epoch, so it is shorter when the landing index is not
    a multiple of the length."""
    epoch = land
    for hdr in entries:
        previous = epoch
        epoch += 1
        while (epoch + offset) % SEC_PERIOD % COH_EPOCHS[coh]:
            epoch += 1
        assert hdr["epoch"] == epoch, \
            f"chan {chan} ({what}): dump at epoch {hdr['epoch']}, expected {epoch}"
        expect_align(chan, hdr, offset, coh, epoch - previous, what)


def loop_offsets(seen, chan, first):
    """Offset and length that the loops would find in each read of a dump epoch after first."""
    return [((hdr["align"]["sec_index"] - hdr["align"]["epoch_mod"]) % SEC_PERIOD, hdr["align"]["coh"])
            for hdr, _ in seen["loop"][chan] if hdr["epoch"] > first]


class Scenario:
    def __init__(self, seed, samples, tic_period=0, manual=()):
        self.rng = random.Random(seed)
        self.strobes = []
        cycle = FIRST_STROBE
        for _ in range(samples):
            self.strobes.append(cycle)
            cycle += 9 if self.rng.random() < 0.9 else self.rng.randint(10, 12)
        self.samples = [(self.rng.getrandbits(8), self.rng.getrandbits(8), self.rng.getrandbits(8))
                        for _ in range(samples)]
        self.tics = [tic_period and n % tic_period == tic_period // 2 for n in range(samples)]
        self.events = []
        self.manual = set(manual)
        # windows of cycles, per channel, in which the loop reader takes nothing of that channel
        self.loop_hold = {}
        self.last_cycle = cycle + 20

    def model(self):
        model = CorrModel(NUM_ENGINES, self.manual)
        model.run(self.strobes, self.samples, self.tics, self.events, self.last_cycle)
        return model

    def visit_cycle(self, n, chan):
        return self.strobes[n] + 1 + chan % NUM_SLOTS


def loop_scenario(seed, samples, manual=(), l5=()):
    """Every channel open on a 31-chip C/A code (or L5) and in loop mode, and the model's run of it."""
    sc = Scenario(seed=seed, samples=samples, manual=manual)
    for chan in range(CHANS):
        if chan in l5:
            sc.events.append(open_event(sc.rng, 2 + chan, chan, sig=SIG_L5))
        else:
            sc.events.append(open_event(sc.rng, 2 + chan, chan, sig=SIG_CA, code_len=31))
        sc.events.append(Event(40 + chan, "cmd", chan, OP_LOOPS_ON))
    return sc, sc.model()


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for name in ("strobe_i", "l1_i", "l2_i", "l5_i", "tic_i", "cmd_valid_i", "cmd_i", "post_i",
                 "status_sel_i", "rec_sel_i", "rec_take_i", "loop_sel_i", "loop_take_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def run_dut(dut, scenario):
    """Plays the scenario cycle by cycle and collects mailbox entries, snapshots and events."""
    strobe_at = {cycle: n for n, cycle in enumerate(scenario.strobes)}
    events = {}
    for event in scenario.events:
        events.setdefault(event.cycle, []).append(event)
    seen = dict(rec={c: [] for c in range(CHANS)}, loop={c: [] for c in range(CHANS)},
                snaps=[], takes=[], loop_events=0, lost_pulses=0, modes=[], both=0, during=[])
    seen["written"] = {c: [] for c in range(CHANS)}
    seen["written_cycles"] = {c: [] for c in range(CHANS)}
    seen["loop_takes"] = {c: [] for c in range(CHANS)}
    seen["loop_event_cycles"] = {c: [] for c in range(CHANS)}
    rec_next = None
    loop_next = None
    loop_fetch = None
    snap_width = SNAP_WR.width
    entry_width = MBOX_ENTRY_WIDTH

    # A record read holds the reader for eight cycles and the port for one more, so automatic reads
    # keep out of the way of the scenario's own takes.
    manual_cycles = sorted(e.cycle for e in scenario.events if e.kind == "take")
    reading = deque()
    read_end = -1
    read_chan = None

    def manual_soon(first, last):
        return any(first <= c <= last for c in manual_cycles)

    def loop_held(chan, cycle):
        return any(first <= cycle <= last for first, last in scenario.loop_hold.get(chan, ()))

    for cycle in range(scenario.last_cycle + 1):
        n = strobe_at.get(cycle)
        dut.strobe_i.value = int(n is not None)
        if n is not None:
            dut.l1_i.value, dut.l2_i.value, dut.l5_i.value = scenario.samples[n]
            dut.tic_i.value = int(bool(scenario.tics[n]))
        now = events.get(cycle, [])
        cmds = [e for e in now if e.kind == "cmd"]
        posts = [e for e in now if e.kind == "post"]
        takes = [e for e in now if e.kind == "take"]
        assert len(cmds) <= 1 and len(posts) <= 1 and len(takes) <= 1
        dut.cmd_valid_i.value = int(bool(cmds))
        if cmds:
            e = cmds[0]
            dut.cmd_i.value = CHAN_CMD.pack(dict(op=e.op, chan=e.chan, cfg=e.cfg or {},
                                                 update=e.update.fields() if e.update else {}))
        if posts:
            e = posts[0]
            u = e.update
            dut.post_i.value = LOOP_POST.pack(dict(valid=1, chan=e.chan, gen=e.gen,
                                                   carr_fcw=u.carr_fcw, code_fcw=u.code_fcw,
                                                   coh_valid=u.coh_valid, coh=u.coh,
                                                   sec_valid=u.sec_valid, sec_offset=u.sec_phase))
        else:
            dut.post_i.value = 0
        rec_take = takes[0].chan if takes else rec_next
        assert rec_take is None or cycle > read_end, f"cycle {cycle}: take while a record is read"
        dut.rec_take_i.value = int(rec_take is not None)
        dut.rec_sel_i.value = rec_take if rec_take is not None else 0
        dut.loop_take_i.value = int(loop_next is not None)
        dut.loop_sel_i.value = loop_next if loop_next is not None else 0

        await ReadOnly()
        if rec_take is not None:
            item = [cycle, rec_take, None]
            if takes:
                seen["takes"].append(item)
            held = int(dut.rec_hold_o.value)
            assert not (takes and held), f"cycle {cycle}: take of chan {rec_take} held"
            if int(dut.rec_read_o.value):
                reading.append((item, not takes))
                read_end = cycle + REC_BEATS - 1
                read_chan = rec_take
            else:
                assert takes or held, f"cycle {cycle}: automatic take of chan {rec_take} not read"
        if int(dut.rec_done_o.value):
            (item, auto) = reading.popleft()
            entry, chan, rtype, seq = unpack_record(int(dut.rec_record_o.value))
            assert (chan, rtype, seq) == (item[1], REC_DUMP, 0), \
                f"record header of chan {item[1]}: chan {chan} type {rtype} sequence {seq}"
            if auto:
                seen["rec"][chan].append(entry)
            else:
                item[2] = entry
        if loop_fetch is not None:
            seen["loop"][loop_fetch].append(unpack_loop(int(dut.loop_entry_o.value)))
        loop_fetch = loop_next if loop_next is not None and int(dut.loop_taken_o.value) else None
        if loop_fetch is not None:
            seen["loop_takes"][loop_fetch].append(cycle)
        if loop_fetch is not None and loop_fetch == rec_take and int(dut.rec_read_o.value):
            seen["both"] += 1
        wr_valid = int(dut.wr_valid_o.value)
        for engine in range(NUM_ENGINES):
            if (wr_valid >> engine) & 1:
                slot = (int(dut.wr_slot_o.value) >> (4 * engine)) & 0xF
                word = (int(dut.wr_entry_o.value) >> (engine * entry_width)) & ((1 << entry_width) - 1)
                entry = unpack_entry(word)
                seen["written"][engine * NUM_SLOTS + slot].append(entry)
                seen["written_cycles"][engine * NUM_SLOTS + slot].append(cycle)
                if engine * NUM_SLOTS + slot == read_chan and read_end - REC_BEATS < cycle <= read_end:
                    seen["during"].append((cycle, read_chan, entry[0]["flags"]["lost"]))
        snaps = int(dut.snap_o.value)
        for engine in range(NUM_ENGINES):
            snap = SNAP_WR.unpack(snaps >> (engine * snap_width))
            if snap["valid"]:
                seen["snaps"].append((cycle, engine * NUM_SLOTS + snap["slot"], snap["snap"]))
        seen["loop_events"] += bin(int(dut.loop_dump_valid_o.value)).count("1")
        loop_valid = int(dut.loop_dump_valid_o.value)
        for engine in range(NUM_ENGINES):
            if (loop_valid >> engine) & 1:
                slot = (int(dut.loop_dump_slot_o.value) >> (4 * engine)) & 0xF
                seen["loop_event_cycles"][engine * NUM_SLOTS + slot].append(cycle)
        seen["lost_pulses"] += int(dut.dump_lost_o.value)
        seen["modes"].append(int(dut.loop_mode_o.value))

        pending = int(dut.rec_pending_o.value)
        rec_next = None
        if cycle + 1 > read_end and not manual_soon(cycle + 1, cycle + REC_BEATS + 1):
            for chan in range(CHANS):
                if ((pending >> chan) & 1 and chan != rec_take and chan not in scenario.manual
                        and not (chan == read_chan and cycle <= read_end)):
                    rec_next = chan
                    break
        pending = int(dut.loop_pending_o.value)
        taken = loop_next if loop_fetch is not None else None
        loop_next = None
        for chan in range(CHANS):
            if (pending >> chan) & 1 and chan != taken and not loop_held(chan, cycle + 1):
                loop_next = chan
                break
        await RisingEdge(dut.clk_i)
    dut.strobe_i.value = 0
    dut.cmd_valid_i.value = 0
    dut.post_i.value = 0
    dut.rec_take_i.value = 0
    dut.loop_take_i.value = 0
    assert not reading, f"{len(reading)} records still being read at the end"
    seen["takes"] = [tuple(item) for item in seen["takes"]]
    return seen


def dump_fields(entry):
    hdr, sums = entry
    hdr = dict(hdr)
    flags = dict(hdr.pop("flags"))
    flags.pop("rsvd")
    return hdr, flags, sums


def show(value):
    return f"{value:#x}" if isinstance(value, int) else str(value)


def expect_dump(log, chan, got, want, keys=None):
    """Compares the fields that a reader gets (all of the header when keys is None)."""
    hdr, flags, sums = dump_fields(got)
    want_hdr = dict(want["hdr"])
    want_flags = dict(want_hdr.pop("flags"))
    for key, value in want_hdr.items():
        if keys is None or key in keys:
            assert hdr[key] == value, \
                f"chan {chan} epoch {want_hdr['epoch']}: {key} {show(hdr[key])} != {show(value)}"
    assert flags == want_flags, f"chan {chan} epoch {want_hdr['epoch']}: flags {flags} != {want_flags}"
    assert sums == want["sums"], f"chan {chan} epoch {want_hdr['epoch']}: sums {sums} != {want['sums']}"


RECORD_KEYS = ("epoch", "rx_time")
LOOP_KEYS = ("epoch", "carr_fcw_next", "code_fcw_next", "gen", "align")


def expect_loop_queue(chan, dumps, written_cycles, takes):
    """Loop events and loop reads of one channel. A loop dump queues the channel only when it does
    not wait in the queue already (from an earlier loop dump, whatever dumps came after it until
    the take), or when the take lands in the dump cycle and gets the older entry. A take reads the
    newest dump written before it."""
    moments = [(cycle, 1, dump) for cycle, dump in zip(written_cycles, dumps)]
    moments += [(cycle, 0, None) for cycle in takes]
    waiting = False
    newest = None
    events, reads = [], []
    for cycle, kind, dump in sorted(moments, key=lambda m: (m[0], m[1])):
        if kind == 0:
            reads.append(newest)
            waiting = False
        else:
            if dump["loop_flag"] and not waiting:
                events.append(cycle + 1)
                waiting = True
            newest = dump
    return events, reads


def loop_fields(hdr):
    """The header fields of a mailbox entry that a loop read gets."""
    fields = {key: hdr[key] for key in LOOP_KEYS}
    fields["epoch"] &= LOOP_EPOCH_MASK
    return fields


def expect_loop(log, chan, got, want):
    hdr, sums = got
    epoch = want["hdr"]["epoch"]
    for key, value in loop_fields(want["hdr"]).items():
        assert hdr[key] == value, f"chan {chan} epoch {epoch}: loop {key} {hdr[key]} != {value}"
    assert sums == want["sums"], f"chan {chan} epoch {epoch}: loop sums {sums} != {want['sums']}"


async def check(dut, scenario, model, seen):
    total = 0
    for chan in range(CHANS):
        written = seen["written"][chan]
        assert len(written) == len(model.dumps[chan]), \
            f"chan {chan}: {len(written)} mailbox writes, model {len(model.dumps[chan])}"
        for got_entry, want_entry in zip(written, model.dumps[chan]):
            expect_dump(dut._log, chan, got_entry, want_entry)
        want = [d for d in model.dumps[chan]
                if model.chans[chan].cfg.get("rec_en") and chan not in scenario.manual]
        got = seen["rec"][chan]
        assert len(got) == len(want), f"chan {chan}: {len(got)} dumps, model {len(want)}"
        for got_entry, want_entry in zip(got, want):
            expect_dump(dut._log, chan, got_entry, want_entry, keys=RECORD_KEYS)
        total += len(got)
        events, reads = expect_loop_queue(chan, model.dumps[chan], seen["written_cycles"][chan],
                                          seen["loop_takes"][chan])
        assert seen["loop_event_cycles"][chan] == events, \
            f"chan {chan}: loop events in cycles {seen['loop_event_cycles'][chan]}, expected {events}"
        assert len(seen["loop"][chan]) == len(reads), f"chan {chan}: loop entries"
        for got_entry, want_entry in zip(seen["loop"][chan], reads):
            assert want_entry is not None, f"chan {chan}: loop take with no dump written"
            expect_loop(dut._log, chan, got_entry, want_entry)
        if not scenario.loop_hold:
            want_loop = [d for d in model.dumps[chan] if d["loop_flag"]]
            assert len(seen["loop"][chan]) == len(want_loop), f"chan {chan}: loop entries"
            for got_entry, want_entry in zip(seen["loop"][chan], want_loop):
                expect_loop(dut._log, chan, got_entry, want_entry)
    if not scenario.loop_hold:
        assert seen["loop_events"] == sum(d["loop_flag"] for c in model.dumps for d in model.dumps[c])

    want_snaps = sorted((cycle + 7, chan, snap) for cycle, chan, snap in model.snaps)
    got_snaps = sorted(seen["snaps"], key=lambda s: (s[0], s[1]))
    assert len(got_snaps) == len(want_snaps), f"{len(got_snaps)} snapshots, model {len(want_snaps)}"
    for got, want in zip(got_snaps, sorted(want_snaps, key=lambda s: (s[0], s[1]))):
        assert got == want, f"snapshot {got} != {want}"

    want_takes = sorted(model.takes, key=lambda t: t[0])
    assert len(seen["takes"]) == len(want_takes)
    for (cycle, chan, entry), (want_cycle, want_chan, want_entry) in zip(seen["takes"], want_takes):
        assert (cycle, chan) == (want_cycle, want_chan)
        assert (entry is None) == (want_entry is None), f"take of chan {chan} in cycle {cycle}"
        if want_entry is not None:
            expect_dump(dut._log, chan, entry, want_entry, keys=RECORD_KEYS)
    assert seen["lost_pulses"] == sum(ch.lost for ch in model.chans)

    # status window and per-channel vectors
    for chan in range(CHANS):
        dut.status_sel_i.value = chan
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        status = STATUS.unpack(int(dut.status_o.value))
        assert status == model.status(chan), f"chan {chan} status {status} != {model.status(chan)}"
        assert (int(dut.open_o.value) >> chan) & 1 == int(model.chans[chan].enable)
        assert (int(dut.pending_o.value) >> chan) & 1 == int(model.chans[chan].pending is not None)
        assert (int(dut.loop_mode_o.value) >> chan) & 1 == int(model.chans[chan].loop_mode)
        assert (int(dut.gen_o.value) >> (8 * chan)) & 0xFF == model.chans[chan].gen
        await RisingEdge(dut.clk_i)
    dut._log.info("%d dumps, %d snapshots, %d takes checked", total, len(want_snaps),
                  len(want_takes))
    return total


async def play(dut, scenario):
    model = scenario.model()
    await reset(dut)
    seen = await run_dut(dut, scenario)
    await check(dut, scenario, model, seen)
    scenario.seen = seen
    return model


@cocotb.test()
async def test_mixed_signals(dut):
    """Every signal on every band, steers with slews, coherent length and secondary changes."""
    sc = Scenario(seed=11, samples=3600, tic_period=151)
    rng = sc.rng
    cycle = 5
    for chan in range(CHANS):
        sc.events.append(open_event(rng, cycle, chan, sig=[SIG_CA, SIG_L2C, SIG_L5][chan % 3]))
        cycle += rng.randint(1, 40)
    steer_cycles = sorted(rng.sample(range(2000, sc.last_cycle - 3000), 40))
    used = set(e.cycle for e in sc.events)
    for cycle in steer_cycles:
        if cycle in used:
            continue
        used.add(cycle)
        chan = rng.randrange(CHANS)
        choice = rng.random()
        if choice < 0.3:
            ev = steer_event(rng, cycle, chan, rng.randint(1, 6), rng.choice([0xFFFFFFFF, 0xFFFFFF00, 0x80000000]))
        elif choice < 0.6:
            ev = steer_event(rng, cycle, chan, -rng.randint(1, 6), rng.choice([0xFFFFFFFE, 0xC0000000, 1]))
        elif choice < 0.8:
            ev = steer_event(rng, cycle, chan, coh=rng.randint(0, 5), sec=rng.randint(0, 19))
        else:
            ev = steer_event(rng, cycle, chan)
        sc.events.append(ev)
    model = await play(dut, sc)
    assert sum(len(d) for d in model.dumps.values()) > 150
    assert any(d["hdr"]["flags"]["slew"] for c in model.dumps for d in model.dumps[c])
    assert any(d["hdr"]["flags"]["applied"] for c in model.dumps for d in model.dumps[c])


@cocotb.test()
async def test_steer_at_epoch_edge(dut):
    """A steer in the last cycle before the epoch visit makes it, one cycle later waits."""
    sc = Scenario(seed=23, samples=1500)
    rng = sc.rng
    for chan in range(CHANS):
        sc.events.append(open_event(rng, 2 + 2 * chan, chan, sig=SIG_CA if chan % 2 else SIG_L5,
                                    code_len=63 if chan % 2 else None))
    probe = sc.model()
    targets = {}
    for chan in range(CHANS):
        dumps = [d for d in probe.dumps[chan] if d["cycle"] > 3000]
        targets[chan] = dumps[1]
        offset = -1 if chan % 3 else 0
        sc.events.append(steer_event(rng, dumps[1]["cycle"] + offset, chan, slew_chips=2,
                                     slew_frac=0xFFFFFFFF))
    sc.events.sort(key=lambda e: e.cycle)
    cycles = [e.cycle for e in sc.events]
    assert len(cycles) == len(set(cycles)), "two commands in one cycle"
    model = await play(dut, sc)
    for chan in range(CHANS):
        applied = [d for d in model.dumps[chan] if d["hdr"]["flags"]["applied"]]
        made_it = applied[0]["cycle"] == targets[chan]["cycle"]
        assert made_it == bool(chan % 3), f"chan {chan}: model applied at the wrong epoch"


@cocotb.test()
async def test_reopen_while_running(dut):
    """OPEN with another signal and band, CLOSE and re-open, some inside a dump visit."""
    sc = Scenario(seed=37, samples=2600, tic_period=97)
    rng = sc.rng
    for chan in range(CHANS):
        sc.events.append(open_event(rng, 3 + 3 * chan, chan, sig=SIG_CA if chan % 2 else SIG_L5))
    probe = sc.model()
    used = set(e.cycle for e in sc.events)
    for chan in range(CHANS):
        dumps = [d for d in probe.dumps[chan] if d["cycle"] > 2000]
        cycle = dumps[0]["cycle"] + [0, 3, 6, 7, 8, -1][chan % 6]
        while cycle in used:
            cycle += 1
        used.add(cycle)
        if chan % 4 == 3:
            sc.events.append(Event(cycle, "cmd", chan, OP_CLOSE))
            later = cycle + rng.randint(500, 3000)
            while later in used:
                later += 1
            used.add(later)
            sc.events.append(open_event(rng, later, chan))
        else:
            sc.events.append(open_event(rng, cycle, chan, sig=(chan + 1) % 3, band=(chan + 2) % 3))
    sc.events.sort(key=lambda e: e.cycle)
    await play(dut, sc)


@cocotb.test()
async def test_loop_posts(dut):
    """Loop posts accepted, stale, behind a host post, dropped by LOOPS off and same-cycle commands."""
    sc = Scenario(seed=41, samples=2400)
    rng = sc.rng
    for chan in range(CHANS):
        sc.events.append(open_event(rng, 2 + chan, chan, sig=SIG_CA if chan % 2 else SIG_L5,
                                    rec_en=chan % 3 != 0))
    for chan in range(CHANS):
        sc.events.append(Event(200 + chan, "cmd", chan, OP_LOOPS_ON))
    cycle = 400
    kinds = ["ok", "stale", "host", "off", "same", "ok"]
    for step in range(60):
        chan = rng.randrange(CHANS)
        kind = kinds[step % len(kinds)]
        update = Update(carr_fcw=rng.getrandbits(32),
                        code_fcw=rng.randint(int(0.55 * 2**32), int(0.97 * 2**32)))
        if rng.random() < 0.3:
            update.coh_valid, update.coh = 1, rng.randint(0, 2)
        if rng.random() < 0.3:
            update.sec_valid, update.sec_phase = 1, rng.randint(0, 19)
        post = Event(cycle, "post", chan, update=update)
        if kind == "stale":
            post.gen = 0x5A
        elif kind == "host":
            sc.events.append(Event(cycle - 20, "cmd", chan, OP_LOOPS_OFF))
            sc.events.append(steer_event(rng, cycle - 10, chan))
            sc.events.append(Event(cycle - 5, "cmd", chan, OP_LOOPS_ON))
        elif kind == "off":
            sc.events.append(Event(cycle + 3, "cmd", chan, OP_LOOPS_OFF))
            sc.events.append(Event(cycle + 30, "cmd", chan, OP_LOOPS_ON))
        elif kind == "same":
            sc.events.append(Event(cycle, "cmd", chan, OP_LOOPS_ON))
        sc.events.append(post)
        cycle += rng.randint(250, 600)
    sc.events.sort(key=lambda e: e.cycle)
    model = await play(dut, sc)
    assert any(d["hdr"]["flags"]["loop"] for c in model.dumps for d in model.dumps[c])


@cocotb.test()
async def test_take_racing_dump(dut):
    """A take in the dump cycle gets the old entry, a record left pending is lost and counted."""
    manual = {0, 4, 10, 13}
    sc = Scenario(seed=53, samples=2000, manual=manual)
    rng = sc.rng
    for chan in range(CHANS):
        sc.events.append(open_event(rng, 2 + chan, chan, sig=SIG_CA, code_len=31))
    probe = sc.model()
    for chan in sorted(manual):
        dumps = probe.dumps[chan]
        # race the second dump, take the fourth normally, leave the sixth to be overwritten
        sc.events.append(Event(dumps[1]["cycle"] + 6, "take", chan))
        sc.events.append(Event(dumps[3]["cycle"] + 6, "take", chan))
        sc.events.append(Event(dumps[3]["cycle"] + 20, "take", chan))
        sc.events.append(Event(dumps[7]["cycle"] + 20, "take", chan))
    sc.events.sort(key=lambda e: e.cycle)
    model = await play(dut, sc)
    for chan in manual:
        assert model.chans[chan].lost > 0
        assert any(d["hdr"]["flags"]["lost"] for d in model.dumps[chan])


@cocotb.test()
async def test_two_readers(dut):
    """Record and loop reads of one entry in one cycle, and dumps landing while a record is read."""
    manual = {1, 5, 11, 16}
    sc, probe = loop_scenario(seed=97, samples=2400, manual=manual)

    # a take reads the pending record while the next dump lands 1 to 7 cycles after it starts
    planned = []
    for chan in sorted(manual):
        offset = 1
        for dump in probe.dumps[chan][2:]:
            cycle = dump["cycle"] + 6 - offset
            if offset < REC_BEATS and all(abs(cycle - c) >= REC_BEATS for c, _ in planned):
                planned.append((cycle, chan))
                offset += 1
        assert offset == REC_BEATS, f"chan {chan}: only {offset - 1} takes planned"
    sc.events += [Event(cycle, "take", chan) for cycle, chan in planned]
    sc.events.sort(key=lambda e: e.cycle)
    model = await play(dut, sc)

    during = [(cycle, chan, lost) for cycle, chan, lost in sc.seen["during"] if chan in manual]
    assert len(during) == len(planned), f"{len(during)} dumps landed during a read, planned {len(planned)}"
    assert not any(lost for _, _, lost in during), "a record read during a dump counted as lost"
    assert sc.seen["both"] > 0, "no record and loop read of one entry in one cycle"
    dut._log.info("%d dumps during a read, %d same-cycle reads", len(during), sc.seen["both"])


@cocotb.test()
async def test_loop_dump_skipped(dut):
    """Loop channels that dump again before the loops take them are queued once and read newest."""
    held = {2, 7, 9, 14}
    sc, probe = loop_scenario(seed=113, samples=2400)

    # Each held channel dumps four times in its first window, which ends between two dumps, and
    # its second window ends in the cycle before a dump is written, so the take meets that dump.
    write_cycles = {}
    for chan in sorted(held):
        cycles = [d["cycle"] + PIPE_COMMIT for d in probe.dumps[chan]]
        write_cycles[chan] = cycles
        sc.loop_hold[chan] = [(cycles[3] + 60, cycles[7] + 60), (cycles[10] + 60, cycles[13] - 1)]
    model = await play(dut, sc)

    seen = sc.seen
    for chan in sorted(held):
        cycles = seen["written_cycles"][chan]
        assert cycles == write_cycles[chan][:len(cycles)], f"chan {chan}: dump cycles moved"
        for first, last in sc.loop_hold[chan]:
            inside = [c for c in seen["loop_event_cycles"][chan] if first < c <= last + 1]
            assert len(inside) <= 1, f"chan {chan}: {len(inside)} loop events while held"
        # Three dumps are skipped in the first window, and one or two in the second, as a record
        # read or another channel can hold the take past the dump cycle.
        met = any(c in cycles for c in seen["loop_takes"][chan])
        loop_dumps = sum(d["loop_flag"] for d in model.dumps[chan])
        skipped = loop_dumps - len(seen["loop_event_cycles"][chan])
        want = 4 if met else 5
        assert skipped == want, f"chan {chan}: {skipped} dumps skipped by the loops, expected {want}"
    races = sum(c in seen["written_cycles"][chan] for chan in held for c in seen["loop_takes"][chan])
    assert races > 0, "no loop take in the cycle of a dump of the held channel"
    dut._log.info("%d loop events, %d takes in a dump cycle", seen["loop_events"], races)
    assert model.dumps


@cocotb.test()
async def test_loop_queued_once_across_loops_off_on(dut):
    """A loop channel that waits for the loops stays queued once when LOOPS turns it off and on."""
    held = {3, 8, 11, 16}
    sc, probe = loop_scenario(seed=131, samples=1800)

    # The loops take nothing of each held channel from after its second dump to after its seventh,
    # so its third dump waits. Loop mode is turned off between its third and fourth dumps and on
    # again between its fifth and sixth, so host dumps and then loop dumps land while it waits.
    busy = {e.cycle for e in sc.events}
    for chan in sorted(held):
        cycles = [d["cycle"] + PIPE_COMMIT for d in probe.dumps[chan]]
        sc.loop_hold[chan] = [(cycles[1] + 60, cycles[6] + 60)]
        for op, first, last in ((OP_LOOPS_OFF, cycles[2], cycles[3]), (OP_LOOPS_ON, cycles[4], cycles[5])):
            cycle = next(c for c in range((first + last) // 2, last) if c not in busy)
            busy.add(cycle)
            sc.events.append(Event(cycle, "cmd", chan, op))
    model = await play(dut, sc)

    seen = sc.seen
    for chan in sorted(held):
        flags = [d["loop_flag"] for d in model.dumps[chan][:7]]
        assert flags == [1, 1, 1, 0, 0, 1, 1], f"chan {chan}: loop flags {flags} of the first dumps"
        first, last = sc.loop_hold[chan][0]
        inside = [c for c in seen["loop_event_cycles"][chan] if first < c <= last + 1]
        queued = seen["written_cycles"][chan][2] + 1
        assert inside == [queued], \
            f"chan {chan}: queued in cycles {inside} while held, expected once in cycle {queued}"
        takes = [c for c in seen["loop_takes"][chan] if c > last]
        assert takes, f"chan {chan}: no take after the hold"


@cocotb.test()
async def test_loop_offset_lands_late(dut):
    """Loop posts of an offset and a length that land two to four dump epochs after their dump."""
    sc, _ = loop_scenario(seed=149, samples=5600, l5={3, 10, 11, 14})
    rng = sc.rng
    used = {e.cycle for e in sc.events}

    # every third channel runs on an earlier offset at 2 epochs, odd channels get a replaced post
    plans = {}
    for chan in range(CHANS):
        plans[chan] = dict(before=(rng.randint(1, 19), 1) if chan % 3 == 2 else (0, 0),
                           late=1 + chan % 3, replace=chan % 2 == 1, offset=rng.randint(1, 19),
                           coh=[5, 4, 3, 2, 1, 2][chan % 6])
    for chan, plan in plans.items():
        if plan["before"] != (0, 0):
            sc.events.append(loop_post(rng, free_cycle(used, 1500 + 20 * chan), chan, *plan["before"]))
    probe = sc.model()

    # The post answers the first dump after 6000 and comes after the visit of the dump epoch that
    # follows it, one to three dump epochs late.
    for chan, plan in plans.items():
        dumps = [d for d in probe.dumps[chan] if d["cycle"] > 6000 + 30 * chan]
        waited, landing = dumps[plan["late"]], dumps[plan["late"] + 1]
        middle = (waited["cycle"] + landing["cycle"]) // 2
        if plan["replace"]:
            offset = (plan["offset"] + rng.randint(1, 19)) % SEC_PERIOD
            coh = (plan["coh"] + rng.randint(1, 5)) % 6
            sc.events.append(loop_post(rng, free_cycle(used, middle - 80), chan, offset, coh))
        sc.events.append(loop_post(rng, free_cycle(used, middle), chan, plan["offset"], plan["coh"]))
        plan.update(answered=dumps[0]["hdr"]["epoch"], land=landing["hdr"]["epoch"])
    sc.events.sort(key=lambda e: e.cycle)
    await play(dut, sc)

    for chan, plan in plans.items():
        entries = [hdr for hdr, _ in sc.seen["written"][chan]]
        land = plan["land"]
        applied = [hdr["epoch"] for hdr in entries
                   if hdr["flags"]["applied"] and hdr["epoch"] > plan["answered"]]
        assert applied == [land], f"chan {chan}: updates applied at epochs {applied}, expected {land}"
        at = [hdr["epoch"] for hdr in entries].index(land)
        assert entries[at - plan["late"] - 1]["epoch"] == plan["answered"], f"chan {chan}: dumps moved"

        # before and at the landing epoch the old index and length hold
        offset, coh = plan["before"]
        expect_align(chan, entries[at - 1], offset, coh, epochs_since(entries, at - 1),
                     "before the landing epoch")
        expect_align(chan, entries[at], offset, coh, epochs_since(entries, at), "landing epoch")
        assert entries[at]["flags"]["loop"] == 1

        # from there the index is the landing epoch count plus the offset
        after = entries[at + 1:]
        assert len(after) >= 2, f"chan {chan}: {len(after)} dumps after the landing epoch"
        expect_schedule(chan, after, land, plan["offset"], plan["coh"], "after the landing epoch")
        reads = loop_offsets(sc.seen, chan, land)
        assert reads and set(reads) == {(plan["offset"], plan["coh"])}, \
            f"chan {chan}: loop reads after epoch {land} give offsets and lengths {set(reads)}"


@cocotb.test()
async def test_steer_index_after_loop_post(dut):
    """A STEER's secondary index is absolute, after a loop post that landed or that LOOPS dropped."""
    sc, _ = loop_scenario(seed=151, samples=2600)
    rng = sc.rng
    used = {e.cycle for e in sc.events}
    plans = {}
    for chan in range(CHANS):
        plans[chan] = dict(offset=rng.randint(1, 19), coh=rng.randint(0, 2), dropped=chan % 2 == 1,
                           sec=rng.randint(0, 19), steer_coh=rng.randint(0, 3))
        if not plans[chan]["dropped"]:
            sc.events.append(loop_post(rng, free_cycle(used, 1500 + 20 * chan), chan,
                                       plans[chan]["offset"], plans[chan]["coh"]))
    probe = sc.model()

    # A dropped post is followed in its own gap by LOOPS off, STEER and LOOPS on. The STEER must
    # land at an epoch count that is not a multiple of 20, where an offset would give another index.
    for chan, plan in plans.items():
        dumps = [d for d in probe.dumps[chan] if d["cycle"] > 5000 + 30 * chan]
        gap = next(k for k in range(len(dumps) - 1) if dumps[k + 1]["hdr"]["epoch"] % SEC_PERIOD
                   and dumps[k + 1]["cycle"] - dumps[k]["cycle"] > 250)
        first = dumps[gap]["cycle"] + 40
        if plan["dropped"]:
            sc.events.append(loop_post(rng, free_cycle(used, first), chan, plan["offset"], plan["coh"]))
        off = free_cycle(used, first + 40)
        steer = free_cycle(used, off + 40)
        on = free_cycle(used, steer + 40)
        assert on < dumps[gap + 1]["cycle"] - 20
        sc.events += [Event(off, "cmd", chan, OP_LOOPS_OFF),
                      steer_event(rng, steer, chan, coh=plan["steer_coh"], sec=plan["sec"]),
                      Event(on, "cmd", chan, OP_LOOPS_ON)]
        plan["land"] = dumps[gap + 1]["hdr"]["epoch"]
    sc.events.sort(key=lambda e: e.cycle)
    await play(dut, sc)

    for chan, plan in plans.items():
        entries = [hdr for hdr, _ in sc.seen["written"][chan]]
        land = plan["land"]
        steered = [hdr["epoch"] for hdr in entries
                   if hdr["flags"]["applied"] and not hdr["flags"]["loop"]]
        assert steered == [land], f"chan {chan}: STEER applied at epochs {steered}, expected {land}"
        looped = [hdr["epoch"] for hdr in entries if hdr["flags"]["loop"]]
        assert len(looped) == (0 if plan["dropped"] else 1), f"chan {chan}: loop posts applied at {looped}"

        at = [hdr["epoch"] for hdr in entries].index(land)
        offset, coh = (0, 0) if plan["dropped"] else (plan["offset"], plan["coh"])
        expect_align(chan, entries[at - 1], offset, coh, epochs_since(entries, at - 1),
                     "before the STEER")
        expect_align(chan, entries[at], offset, coh, epochs_since(entries, at), "STEER epoch")

        # the STEER's index belongs to the landing epoch itself
        steer_offset = (plan["sec"] - land) % SEC_PERIOD
        assert steer_offset != plan["sec"], f"chan {chan}: STEER at epoch {land}"
        after = entries[at + 1:]
        assert len(after) >= 2, f"chan {chan}: {len(after)} dumps after the STEER"
        expect_schedule(chan, after, land, steer_offset, plan["steer_coh"], "after the STEER")
        reads = loop_offsets(sc.seen, chan, land)
        assert reads and set(reads) == {(steer_offset, plan["steer_coh"])}, \
            f"chan {chan}: loop reads after epoch {land} give offsets and lengths {set(reads)}"


@cocotb.test()
async def test_align_over_restart_and_skipped_dumps(dut):
    """Loop reads after skipped dumps and after an OPEN restart carry the newest entry's alignment."""
    held = [1, 4, 6, 10, 13, 17]
    restarted = {4, 10, 17}
    sc, _ = loop_scenario(seed=157, samples=3200)
    rng = sc.rng
    used = {e.cycle for e in sc.events}
    plans = {chan: dict(first=(rng.randint(1, 19), rng.randint(1, 3)),
                        second=(rng.randint(1, 19), rng.randint(0, 2))) for chan in held}

    def written(model, chan):
        return [(d["cycle"] + PIPE_COMMIT, d) for d in model.dumps[chan]]

    def landed(model, chan, after):
        return next(k for k, (cycle, d) in enumerate(written(model, chan))
                    if cycle > after and d["hdr"]["flags"]["applied"])

    # First window: the loops skip the dump where a post lands and the one after it.
    for chan in held:
        sc.events.append(loop_post(rng, free_cycle(used, 1500 + 20 * chan), chan, *plans[chan]["first"]))
    probe = sc.model()
    for chan in held:
        cycles = [cycle for cycle, _ in written(probe, chan)]
        k = landed(probe, chan, 1500)
        sc.loop_hold[chan] = [(cycles[k - 1] + 60, cycles[k + 2] + 60)]

    # Restarted channels are opened again between dumps, after the first window, and handed back
    # to the loops two dumps later. The others keep running.
    for chan in sorted(restarted):
        cycles = [cycle for cycle, _ in written(probe, chan)]
        k = landed(probe, chan, 1500)
        sc.events.append(open_event(rng, free_cycle(used, (cycles[k + 4] + cycles[k + 5]) // 2), chan,
                                    sig=SIG_CA, code_len=31))
    probe = sc.model()
    for chan in sorted(restarted):
        opened = max(e.cycle for e in sc.events if e.chan == chan and e.op == OP_OPEN)
        cycles = [cycle for cycle, _ in written(probe, chan) if cycle > opened]
        sc.events.append(Event(free_cycle(used, (cycles[1] + cycles[2]) // 2), "cmd", chan, OP_LOOPS_ON))
        plans[chan]["opened"] = opened

    # Second window: the loops skip the dump where a second post lands and the one after it.
    probe = sc.model()
    for chan in held:
        start = max([e.cycle for e in sc.events if e.chan == chan] + [sc.loop_hold[chan][0][1]]) + 600
        cycles = [cycle for cycle, _ in written(probe, chan) if cycle > start]
        sc.events.append(loop_post(rng, free_cycle(used, (cycles[0] + cycles[1]) // 2 - 100), chan,
                                   *plans[chan]["second"]))
    probe = sc.model()
    for chan in held:
        start = max(e.cycle for e in sc.events if e.chan == chan)
        cycles = [cycle for cycle, _ in written(probe, chan)]
        k = landed(probe, chan, start)
        sc.loop_hold[chan].append((cycles[k - 1] + 60, cycles[k + 2] + 60))
    sc.events.sort(key=lambda e: e.cycle)
    await play(dut, sc)

    seen = sc.seen
    for chan in held:
        plan = plans[chan]
        entries = list(zip(seen["written_cycles"][chan], (hdr for hdr, _ in seen["written"][chan])))
        reads = list(zip(seen["loop_takes"][chan], (hdr for hdr, _ in seen["loop"][chan])))
        windows = sc.loop_hold[chan]

        # the first read after each window is the newest dump, at the posted offset and length
        for (first, last), (offset, coh) in zip(windows, (plan["first"], plan["second"])):
            take, read = next((c, hdr) for c, hdr in reads if c > last)
            skipped = [hdr for c, hdr in entries if first < c < take]
            assert len(skipped) >= 3, f"chan {chan}: {len(skipped)} dumps in the window"
            assert any(hdr["flags"]["applied"] for hdr in skipped[:-1])
            assert read == loop_fields(skipped[-1]), f"chan {chan}: read {read} after the window"
            expect_align(chan, skipped[-1], offset, coh, epochs_since(skipped, -1),
                         "newest dump after the window")

        if chan not in restarted:
            continue

        # after the restart the count and index start again at 0, and the length at one epoch
        after = [hdr for c, hdr in entries if c > plan["opened"]]
        assert after[0]["epoch"] == 1 and after[0]["flags"]["first"]
        old = [hdr for c, hdr in entries if c <= plan["opened"]]
        back = next(hdr for c, hdr in reads if c > plan["opened"])
        assert back["epoch"] < old[-1]["epoch"] and back == loop_fields(after[2]), \
            f"chan {chan}: first read after the restart {back}"
        expect_align(chan, back, 0, 0, 1, "first read after the restart")
        for hdr in after:
            if hdr["flags"]["applied"]:
                break
            # the first dump after the restart ends the partial epoch that the start sample began
            expect_align(chan, hdr, 0, 0, int(hdr["epoch"] > 1), "after the restart")


@cocotb.test()
async def test_loop_offset_at_dump_visit(dut):
    """Loop posts from three cycles before a dump visit to three after it use the count where they land."""
    sc, probe = loop_scenario(seed=163, samples=2000)
    rng = sc.rng
    used = {e.cycle for e in sc.events}

    # even channels have an earlier post pending for that dump, which the new post replaces when
    # the visit sees it
    plans = {}
    for chan in range(CHANS):
        delta = chan % 7 - 3
        dump = next(d for d in probe.dumps[chan]
                    if d["cycle"] > 3000 + 60 * chan and d["cycle"] + delta not in used)
        if chan % 2 == 0:
            sc.events.append(loop_post(rng, free_cycle(used, dump["cycle"] - 150), chan,
                                       rng.randint(1, 19), 0))
        epoch = dump["hdr"]["epoch"]
        land = epoch + (delta >= 0)
        plans[chan] = dict(offset=rng.randint(1, 19), coh=rng.randint(0, 2), epoch=epoch, land=land,
                           applied=[epoch, land] if chan % 2 == 0 and delta >= 0 else [land])
        used.add(dump["cycle"] + delta)
        sc.events.append(loop_post(rng, dump["cycle"] + delta, chan, plans[chan]["offset"],
                                   plans[chan]["coh"]))
    sc.events.sort(key=lambda e: e.cycle)
    await play(dut, sc)

    for chan, plan in plans.items():
        entries = [hdr for hdr, _ in sc.seen["written"][chan]]
        land = plan["land"]
        applied = [hdr["epoch"] for hdr in entries
                   if hdr["flags"]["applied"] and hdr["epoch"] >= plan["epoch"]]
        assert applied == plan["applied"], \
            f"chan {chan}: updates applied at epochs {applied}, expected {plan['applied']}"
        at = [hdr["epoch"] for hdr in entries].index(land)
        after = entries[at + 1:]
        assert len(after) >= 2, f"chan {chan}: {len(after)} dumps after the landing epoch"
        expect_schedule(chan, after, land, plan["offset"], plan["coh"], "after the landing epoch")


@cocotb.test()
async def test_align_past_16_bit_epochs(dut):
    """Alignment and loaded indices follow the whole epoch count past 65,536 epochs."""
    sc = Scenario(seed=167, samples=66200)
    rng = sc.rng
    chans = {0: (7, 13), 10: (16, 3)}
    for chan in chans:
        event = open_event(rng, 2 + chan, chan, sig=SIG_CA, band=0, rec_en=0, code_len=1)
        event.update.code_fcw = 0xFF000000
        post = loop_post(rng, 2000 + chan, chan, chans[chan][0], 5)
        post.update.code_fcw = 0xFF000000
        sc.events += [event, Event(40 + chan, "cmd", chan, OP_LOOPS_ON), post]
    probe = sc.model()

    # the second post lands at the first dump epoch after 65,540
    lands = {}
    for chan, (_, offset) in chans.items():
        dumps = probe.dumps[chan]
        k = next(k for k, d in enumerate(dumps) if d["hdr"]["epoch"] > 65540)
        post = loop_post(rng, (dumps[k - 1]["cycle"] + dumps[k]["cycle"]) // 2, chan, offset, 3)
        post.update.code_fcw = 0xFF000000
        sc.events.append(post)
        lands[chan] = dumps[k]["hdr"]["epoch"]
    sc.events.sort(key=lambda e: e.cycle)
    await play(dut, sc)

    for chan, (first, second) in chans.items():
        entries = [hdr for hdr, _ in sc.seen["written"][chan]]
        applied = [hdr["epoch"] for hdr in entries if hdr["flags"]["applied"]]
        assert len(applied) == 2 and applied[1] == lands[chan], \
            f"chan {chan}: updates applied at epochs {applied}"
        at = [hdr["epoch"] for hdr in entries].index(applied[0])
        stop = [hdr["epoch"] for hdr in entries].index(applied[1])
        expect_schedule(chan, entries[at + 1:stop + 1], applied[0], first, 5, "first offset")
        expect_schedule(chan, entries[stop + 1:], applied[1], second, 3, "second offset")
        assert entries[-1]["epoch"] > applied[1] + 20, \
            f"chan {chan}: last dump at epoch {entries[-1]['epoch']}"
        reads = [hdr["epoch"] for hdr, _ in sc.seen["loop"][chan]]
        assert any(b < a for a, b in zip(reads, reads[1:])), f"chan {chan}: loop epochs never wrapped"


def expect_life(chan, entries, landings, what):
    """Entries from an OPEN on: a dump at epoch 1 that holds no whole epoch, one-epoch dumps after
    it, then the schedule of every landing as (epoch, offset, length)."""
    assert entries[0]["epoch"] == 1 and entries[0]["flags"]["first"], \
        f"chan {chan} ({what}): first dump at epoch {entries[0]['epoch']}"
    expect_align(chan, entries[0], 0, 0, 0, f"{what}, first dump")
    applied = [hdr["epoch"] for hdr in entries if hdr["flags"]["applied"]]
    assert applied == [land for land, _, _ in landings], \
        f"chan {chan} ({what}): updates applied at epochs {applied}"
    epochs = [hdr["epoch"] for hdr in entries]
    segments = [(1, 0, 0)] + landings
    for (land, offset, coh), following in zip(segments, landings + [None]):
        stop = epochs.index(following[0]) + 1 if following else len(entries)
        expect_schedule(chan, entries[epochs.index(land) + 1:stop], land, offset, coh, what)


@cocotb.test()
async def test_align_epochs_of_interval(dut):
    """Epochs of the dumped interval at every length, after a length that lands off its own grid
    and over an OPEN restart in the middle of an interval."""
    sc = Scenario(seed=173, samples=1300)
    rng = sc.rng
    fast = 0xE0000000
    coh2, coh4, coh5, coh10, coh20 = 1, 2, 3, 4, 5
    carr = {}
    for chan in range(CHANS):
        event = open_event(rng, 2 + chan, chan, sig=SIG_CA, band=0, rec_en=0, code_len=3)
        event.update.code_fcw = fast
        carr[chan] = event.update.carr_fcw
        sc.events.append(event)
    used = {e.cycle for e in sc.events}

    def steer(cycle, chan, coh, sec=None):
        update = Update(carr_fcw=carr[chan], code_fcw=fast, coh_valid=1, coh=coh)
        if sec is not None:
            update.sec_valid, update.sec_phase = 1, sec
        return Event(free_cycle(used, cycle), "cmd", chan, OP_STEER, update=update)

    # settled length before the change, new length, STEER index and first interval
    steady = {0: coh2, 1: coh4, 2: coh5, 3: coh10, 4: coh20}
    changes = {5: (coh5, coh20, None, None), 6: (coh20, coh5, 7, 3), 7: (coh4, coh10, 13, 7),
               8: (coh2, coh4, None, 2), 9: (coh5, coh2, 19, 1), 10: (coh10, coh20, 1, 19),
               11: (coh20, coh20, 15, 5)}
    restarted = {12: coh20, 13: coh10, 14: coh5, 15: coh20}
    looped = {16: (6, coh10), 17: (11, coh5)}
    for chan in looped:
        sc.events.append(Event(free_cycle(used, 40 + chan), "cmd", chan, OP_LOOPS_ON))
    before = {chan: plan[0] for chan, plan in changes.items()}
    before.update(restarted)
    for chan, coh in before.items():
        sc.events.append(steer(1500 + 20 * chan, chan, coh))
    probe = sc.model()

    def landing(model, chan, after):
        return next(d["hdr"]["epoch"] for d in model.dumps[chan]
                    if d["cycle"] > after and d["hdr"]["flags"]["applied"])

    plans = {chan: dict(landings=[(landing(probe, chan, 1500), 0, coh)])
             for chan, coh in before.items()}

    def post_between(chan, start, accept, make):
        """Places a post between two dumps after start so that it lands at a dump that accept takes."""
        dumps = [d for d in probe.dumps[chan] if d["cycle"] > start]
        k = next(k for k in range(1, len(dumps)) if accept(dumps[k]["hdr"]["epoch"]))
        cycle = (dumps[k - 1]["cycle"] + dumps[k]["cycle"]) // 2
        sc.events.append(make(cycle))
        assert sc.events[-1].cycle < dumps[k]["cycle"] - 2, f"chan {chan}: no room before the dump"
        return dumps[k]["hdr"]["epoch"]

    # one length from one epoch, landing at an index that is not a multiple of it
    for chan, coh in steady.items():
        length = COH_EPOCHS[coh]
        residue = rng.randint(1, length - 1)
        land = post_between(chan, 5000 + 40 * chan, lambda epoch: epoch % length == residue,
                            lambda cycle: steer(cycle, chan, coh))
        plans[chan] = dict(landings=[(land, 0, coh)], first=length - residue)

    # a new length, and for most a new index, at a dump of the settled length
    for chan, (_, coh, sec, first) in changes.items():
        if sec is None:
            if first is None:
                accept = lambda epoch: epoch % COH_EPOCHS[coh]
            else:
                accept = lambda epoch: COH_EPOCHS[coh] - epoch % COH_EPOCHS[coh] == first
        else:
            accept = lambda epoch: True
        land = post_between(chan, 5000 + 40 * chan, accept, lambda cycle: steer(cycle, chan, coh, sec))
        offset = 0 if sec is None else (sec - land) % SEC_PERIOD
        plans[chan]["landings"].append((land, offset, coh))
        if first is None:
            first = COH_EPOCHS[coh] - land % COH_EPOCHS[coh]
        plans[chan]["first"] = first

    # loop posts of an offset and a length, landing off the new length's grid
    for chan, (offset, coh) in looped.items():
        def make(cycle):
            post = loop_post(rng, free_cycle(used, cycle), chan, offset, coh)
            post.update.code_fcw = fast
            return post
        length = COH_EPOCHS[coh]
        land = post_between(chan, 5000 + 40 * chan, lambda epoch: (epoch + offset) % length, make)
        plans[chan] = dict(landings=[(land, offset, coh)],
                           first=length - (land + offset) % SEC_PERIOD % length)

    # OPEN again in the middle of an interval of the settled length
    for chan in restarted:
        dumps = [d for d in probe.dumps[chan] if d["cycle"] > 5000 + 40 * chan]
        cycle = free_cycle(used, (dumps[0]["cycle"] + dumps[1]["cycle"]) // 2)
        event = open_event(rng, cycle, chan, sig=SIG_CA, band=0, rec_en=0, code_len=3)
        event.update.code_fcw = fast
        carr[chan] = event.update.carr_fcw
        sc.events.append(event)
        plans[chan].update(last=dumps[0]["hdr"]["epoch"], after=[])
    probe = sc.model()

    # one of them is steered to 4 epochs before its first epoch, which lands at epoch 1
    chan = 15
    start = sc.visit_cycle(probe.chans[chan].start, chan)
    first_dump = next(d for d in probe.dumps[chan] if d["cycle"] > start)
    assert first_dump["hdr"]["epoch"] == 1
    sc.events.append(steer((start + first_dump["cycle"]) // 2, chan, coh4))
    assert start < sc.events[-1].cycle < first_dump["cycle"] - 2
    plans[chan]["after"] = [(1, 0, coh4)]
    plans[chan]["first"] = 3
    sc.events.sort(key=lambda e: e.cycle)
    await play(dut, sc)

    for chan, plan in plans.items():
        entries = [hdr for hdr, _ in sc.seen["written"][chan]]
        if chan in restarted:
            opened = max(k for k, hdr in enumerate(entries) if hdr["flags"]["first"])
            entries, after = entries[:opened], entries[opened:]
            assert entries[-1]["epoch"] == plan["last"], \
                f"chan {chan}: last dump before the restart at epoch {entries[-1]['epoch']}"
            assert entries[-1]["align"]["epochs"] == COH_EPOCHS[restarted[chan]]
            expect_life(chan, after, plan["after"], "after the restart")
            assert len(after) >= 4, f"chan {chan}: {len(after)} dumps after the restart"
            if plan["after"]:
                assert after[1]["align"]["epochs"] == plan["first"], \
                    f"chan {chan}: first interval after epoch 1 of {after[1]['align']['epochs']} epochs"
        expect_life(chan, entries, plan["landings"], "from the first OPEN")
        if chan in restarted:
            continue

        # the short first interval, then at least two of the full length
        land, _, coh = plan["landings"][-1]
        at = [hdr["epoch"] for hdr in entries].index(land)
        spans = [hdr["align"]["epochs"] for hdr in entries[at + 1:]]
        assert plan["first"] < COH_EPOCHS[coh], f"chan {chan}: landing on the grid"
        assert spans[0] == plan["first"] and spans[1:3] == [COH_EPOCHS[coh]] * 2, \
            f"chan {chan}: intervals of {spans[:3]} epochs after the landing at epoch {land}"
        if chan in looped:
            reads = [hdr["align"] for hdr, _ in sc.seen["loop"][chan]
                     if hdr["epoch"] == (land + plan["first"]) & LOOP_EPOCH_MASK]
            assert [align["epochs"] for align in reads] == [plan["first"]], \
                f"chan {chan}: loop reads of the first dump after the landing {reads}"


@cocotb.test()
async def test_spacing_boundaries(dut):
    """Code fractions landing exactly on the early and late thresholds."""
    sc = Scenario(seed=67, samples=900)
    rng = sc.rng
    for chan in range(CHANS):
        event = open_event(rng, 2 + chan, chan, sig=[SIG_CA, SIG_L5, SIG_L2C][chan % 3],
                           code_len=63 if chan % 3 == 0 else None)
        half = [0x80000000, 0x0CCCCCCD, 0x40000000, 0x2AAAAAAB][chan % 4]
        event.cfg["half_spacing"] = half
        # f reaches h after one sample (late threshold) or 2^32 - h (early threshold)
        event.update.code_fcw = half if chan % 2 else (1 << 32) - half
        sc.events.append(event)
    await play(dut, sc)


def snapshots_by_sample(scenario, chan):
    """DUT snapshots of one channel as (sample, snapshot), in sample order."""
    sample_of = {cycle: n for n, cycle in enumerate(scenario.strobes)}
    out = []
    for cycle, got_chan, snap in scenario.seen["snaps"]:
        if got_chan == chan:
            out.append((sample_of[cycle - 8 - chan % NUM_SLOTS], snap))
    return sorted(out, key=lambda item: item[0])


async def read_status(dut, chan):
    dut.status_sel_i.value = chan
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    status = STATUS.unpack(int(dut.status_o.value))
    await RisingEdge(dut.clk_i)
    return status


@cocotb.test()
async def test_slew_adds_to_outstanding(dut):
    """L2C slew of +20,000 chips joined by a carrier-only steer, a second slew and a delay."""
    sc = Scenario(seed=71, samples=26500, tic_period=500)
    rng = sc.rng
    fast, slow = int(0.9 * 2**32), int(0.02 * 2**32)
    second_slew = {0: 0, 1: 3000, 2: -5000}
    for chan in second_slew:
        event = open_event(rng, 3 + chan, chan, sig=SIG_L2C, band=1)
        event.update.code_fcw = fast
        sc.events.append(event)
        sc.events.append(Event(100 + chan, "cmd", chan, OP_STEER,
                               update=Update(carr_fcw=rng.getrandbits(32), code_fcw=slow,
                                             slew_chips=20000)))

    # about five epochs into the slew, code rate unchanged
    second_cycle = sc.strobes[6000]
    for chan, slew in second_slew.items():
        sc.events.append(Event(second_cycle + chan, "cmd", chan, OP_STEER,
                               update=Update(carr_fcw=rng.getrandbits(32), code_fcw=slow,
                                             slew_chips=slew)))
    sc.events.sort(key=lambda e: e.cycle)
    model = await play(dut, sc)

    for chan, slew in second_slew.items():
        total = 20000 + slew
        start = model.chans[chan].start
        applied = [hdr for hdr, _ in sc.seen["rec"][chan] if hdr["flags"]["applied"]]
        assert len(applied) == 2, f"chan {chan}: {len(applied)} updates applied"

        # the first epoch comes from the OPEN rate alone
        first_epoch = start - (-1023 * 2**32 // fast)
        assert applied[0]["epoch"] == 1 and applied[0]["rx_time"] == first_epoch, \
            f"chan {chan}: first update at epoch {applied[0]['epoch']} sample {applied[0]['rx_time']}"
        assert applied[1]["epoch"] >= 5, f"chan {chan}: second update at epoch {applied[1]['epoch']}"

        # prompt position from the NCO alone, before any slew
        def natural(sample):
            return ((first_epoch - start) * fast + (sample - first_epoch) * slow) >> 32

        snaps = [(n, s) for n, s in snapshots_by_sample(sc, chan) if n > first_epoch]
        position = {n: s["epoch"] * 1023 + s["chip"] for n, s in snaps}

        # one chip per sample while slewing forward
        for (n0, s0), (n1, s1) in zip(snaps, snaps[1:]):
            if s0["slewing"] and s1["slewing"]:
                assert position[n1] - position[n0] == n1 - n0, \
                    f"chan {chan}: {position[n1] - position[n0]} chips in {n1 - n0} samples"

        settled = [n for n, s in snaps if not s["slewing"]]
        assert settled, f"chan {chan}: slew never finished"
        for n in settled:
            ahead = position[n] - natural(n)
            assert ahead == total, f"chan {chan} sample {n}: {ahead} chips ahead, expected {total}"
        status = await read_status(dut, chan)
        assert status["slew_left"] == 0 and not status["slewing"], f"chan {chan}: status {status}"


@cocotb.test()
async def test_mailbox_fcws_at_handover(dut):
    """STEER then LOOPS before the epoch: old FCWs as used, steered FCWs as next."""
    sc = Scenario(seed=83, samples=1600)
    rng = sc.rng
    chans = [0, 4, 8, 9, 13, 17]
    opened = {}
    for chan in chans:
        event = open_event(rng, 2 + chan, chan, sig=SIG_CA if chan % 2 else SIG_L5,
                           code_len=63 if chan % 2 else None)
        opened[chan] = event.update
        sc.events.append(event)
    probe = sc.model()

    # a LOOPS offset of 1 is the last cycle that still makes the epoch visit
    loops_before = [1, 3, 10, 25, 2, 40]
    steer_before = [1, 5, 1, 30, 17, 2]
    steered = {}
    for k, chan in enumerate(chans):
        dump = [d for d in probe.dumps[chan] if d["cycle"] > 2500 + 40 * k][0]
        loops_at = dump["cycle"] - loops_before[k]
        event = steer_event(rng, loops_at - steer_before[k], chan)
        steered[chan] = (dump["hdr"]["epoch"], event.update)
        sc.events += [event, Event(loops_at, "cmd", chan, OP_LOOPS_ON)]
    sc.events.sort(key=lambda e: e.cycle)
    cycles = [e.cycle for e in sc.events]
    assert len(cycles) == len(set(cycles)), "two commands in one cycle"
    await play(dut, sc)

    for chan in chans:
        epoch, update = steered[chan]
        entries = [hdr for hdr, _ in sc.seen["written"][chan] if hdr["epoch"] == epoch]
        assert len(entries) == 1, f"chan {chan}: no dump at epoch {epoch}"
        hdr = entries[0]
        want = dict(carr_fcw_used=opened[chan].carr_fcw, code_fcw_used=opened[chan].code_fcw,
                    carr_fcw_next=update.carr_fcw, code_fcw_next=update.code_fcw)
        got = {key: hdr[key] for key in want}
        assert got == want, f"chan {chan}: FCWs {got} != {want}"
        assert hdr["flags"]["applied"] == 1 and hdr["flags"]["loop"] == 0, f"chan {chan}: {hdr['flags']}"
        records = [r for r, _ in sc.seen["rec"][chan] if r["epoch"] == epoch]
        assert len(records) == 1 and records[0] == {key: hdr[key] for key in records[0]}, \
            f"chan {chan}: dump record differs from the mailbox entry"

        # the loops see the same entry first
        loop_entries = sc.seen["loop"][chan]
        assert loop_entries, f"chan {chan}: no loop entry"
        assert loop_entries[0][0] == loop_fields(hdr), f"chan {chan}: first loop entry differs"


@cocotb.test()
async def test_open_close_leave_loop_mode(dut):
    """OPEN and CLOSE clear loop mode, LOOPS after OPEN enters it again."""
    sc = Scenario(seed=89, samples=2600)
    rng = sc.rng
    reopen, close, drop_pending, back_to_back = 1, 5, 11, 16
    chans = [reopen, close, drop_pending, back_to_back]
    for chan in chans:
        sc.events.append(open_event(rng, 2 + chan, chan, sig=SIG_CA if chan % 2 else SIG_L5,
                                    code_len=31 if chan % 2 else None))
        sc.events.append(Event(300 + chan, "cmd", chan, OP_LOOPS_ON))

    def post(cycle, chan):
        update = Update(carr_fcw=rng.getrandbits(32),
                        code_fcw=rng.randint(int(0.55 * 2**32), int(0.97 * 2**32)))
        return Event(cycle, "post", chan, update=update)

    sc.events += [
        open_event(rng, 1200, reopen, sig=SIG_CA, code_len=31),
        post(1700, reopen),
        Event(1800, "cmd", reopen, OP_LOOPS_ON),
        post(2500, reopen),
        Event(1210, "cmd", close, OP_CLOSE),
        open_event(rng, 1500, close, sig=SIG_CA, code_len=31),
        post(1900, close),
        post(1000, drop_pending),
        open_event(rng, 1003, drop_pending, sig=SIG_L5),
        post(1400, drop_pending),
        open_event(rng, 1300, back_to_back, sig=SIG_L5),
        Event(1301, "cmd", back_to_back, OP_LOOPS_ON),
        post(1600, back_to_back),
    ]
    sc.events.sort(key=lambda e: e.cycle)
    model = await play(dut, sc)

    # loop mode changes the cycle after the command
    mode = {chan: 0 for chan in chans}
    changes = {}
    for event in sc.events:
        if event.kind == "cmd":
            changes.setdefault(event.cycle + 1, []).append(event)
    for cycle, seen_modes in enumerate(sc.seen["modes"]):
        for event in changes.get(cycle, []):
            if event.op == OP_LOOPS_ON:
                mode[event.chan] = 1
            elif event.op in (OP_OPEN, OP_CLOSE, OP_LOOPS_OFF):
                mode[event.chan] = 0
        for chan in chans:
            got = (seen_modes >> chan) & 1
            assert got == mode[chan], f"cycle {cycle} chan {chan}: loop mode {got}, expected {mode[chan]}"

    def loop_updates(chan, after):
        return [d for d in model.dumps[chan] if d["cycle"] > after and d["hdr"]["flags"]["loop"]]

    assert loop_updates(reopen, 1800), "no loop update after LOOPS on the reopened channel"
    assert loop_updates(reopen, 1200) == loop_updates(reopen, 1800), "loop post taken out of loop mode"
    assert not loop_updates(close, 1210) and not loop_updates(drop_pending, 1003)
    assert loop_updates(back_to_back, 1301)
    assert not model.chans[close].loop_mode and not model.chans[drop_pending].loop_mode


@cocotb.test()
async def test_loops_near_visit(dut):
    """LOOPS from two cycles before a dump or TIC visit to its write-back: the first stage decides."""
    sc = Scenario(seed=103, samples=1700)
    rng = sc.rng
    offsets = list(range(-2, PIPE_COMMIT + 1))
    looped = {chan for chan in range(CHANS) if chan % 2 == 0}
    for chan in range(CHANS):
        sc.events.append(open_event(rng, 2 + chan, chan, sig=SIG_CA, code_len=31))
        if chan in looped:
            sc.events.append(Event(40 + chan, "cmd", chan, OP_LOOPS_ON))
    tic_samples = {chan: 700 + 40 * chan for chan in range(CHANS)}
    sc.tics = [n in tic_samples.values() for n in range(len(sc.strobes))]
    probe = sc.model()

    # one LOOPS near a dump visit, the opposite one near the channel's own TIC visit
    used = set(e.cycle for e in sc.events)
    targets = {}
    for chan in range(CHANS):
        offset = offsets[chan // 2]
        dump = next(d for d in probe.dumps[chan]
                    if d["cycle"] > 1500 + 200 * chan and d["cycle"] + offset not in used)
        tic_visit = sc.visit_cycle(tic_samples[chan], chan)
        assert tic_visit + offset not in used
        used |= {dump["cycle"] + offset, tic_visit + offset}
        first, second = (OP_LOOPS_OFF, OP_LOOPS_ON) if chan in looped else (OP_LOOPS_ON, OP_LOOPS_OFF)
        sc.events += [Event(dump["cycle"] + offset, "cmd", chan, first),
                      Event(tic_visit + offset, "cmd", chan, second)]
        later = next(d for d in probe.dumps[chan] if d["cycle"] > dump["cycle"])
        targets[chan] = (offset, dump, later["hdr"]["epoch"])
    sc.events.sort(key=lambda e: e.cycle)
    await play(dut, sc)

    def gen_seen(chan, visit):
        return sum(e.kind == "cmd" and e.chan == chan and e.cycle < visit for e in sc.events) & 0xFF

    # a command in the cycle of the first stage reaches the slot state after it
    for chan, (offset, dump, next_epoch) in targets.items():
        old = int(chan in looped)
        seen = offset < 0
        epoch = dump["hdr"]["epoch"]
        written = [hdr for hdr, _ in sc.seen["written"][chan] if hdr["epoch"] == epoch]
        assert len(written) == 1, f"chan {chan}: no dump at epoch {epoch}"
        assert written[0]["gen"] == gen_seen(chan, dump["cycle"]), \
            f"chan {chan} offset {offset}: generation {written[0]['gen']}"
        loop_epochs = [hdr["epoch"] for hdr, _ in sc.seen["loop"][chan]]
        assert (epoch in loop_epochs) == bool(1 - old if seen else old), \
            f"chan {chan} offset {offset}: dump of epoch {epoch} to the loops {epoch in loop_epochs}"
        if not old:
            assert loop_epochs and loop_epochs[0] == (epoch if seen else next_epoch), \
                f"chan {chan} offset {offset}: first dump to the loops {loop_epochs[:1]}"
        snaps = dict(snapshots_by_sample(sc, chan))
        mode = snaps[tic_samples[chan]]["loop_mode"]
        assert mode == (old if seen else 1 - old), f"chan {chan} offset {offset}: TIC loop mode {mode}"


@cocotb.test()
async def test_loop_reads_under_record_load(dut):
    """Loop reads get the port within eight cycles while dump records are read back to back."""
    rng = random.Random(61)
    loop_chans = [e * NUM_SLOTS for e in range(NUM_ENGINES)]
    cmds = []
    for chan in range(CHANS):
        if chan in loop_chans:
            event = open_event(rng, 0, chan, sig=SIG_CA, band=0, rec_en=0, code_len=31)
            event.update.code_fcw = 0x40000000
        else:
            event = open_event(rng, 0, chan, sig=SIG_CA, band=0, code_len=rng.randint(1, 3))
            event.update.code_fcw = 0x80000000
        cmds.append(event)
    cmds += [Event(0, "cmd", chan, OP_LOOPS_ON) for chan in loop_chans]
    await reset(dut)

    cycles = 12000
    read_end = -1
    read_chan = None
    rec_pending = loop_pending = 0
    rec_next = loop_next = taken = None
    reads = loop_events = loop_takes = 0
    wait = longest = 0
    for cycle in range(cycles):
        dut.strobe_i.value = int(cycle % 9 == 0)
        dut.l1_i.value, dut.l2_i.value, dut.l5_i.value = (rng.getrandbits(8) for _ in range(3))
        dut.cmd_valid_i.value = int(cycle < len(cmds))
        if cycle < len(cmds):
            e = cmds[cycle]
            dut.cmd_i.value = CHAN_CMD.pack(dict(op=e.op, chan=e.chan, cfg=e.cfg or {},
                                                 update=e.update.fields() if e.update else {}))

        # the writer takes a pending record as soon as the previous one has been read
        rec_next = None
        if cycle > read_end:
            ready = [c for c in range(CHANS)
                     if (rec_pending >> c) & 1 and not (c == read_chan and cycle == read_end + 1)]
            rec_next = rng.choice(ready) if ready else None
        dut.rec_take_i.value = int(rec_next is not None)
        dut.rec_sel_i.value = 0 if rec_next is None else rec_next

        # the loops ask for the port while a loop flag is set, which clears a cycle after the take
        loop_next = next((c for c in loop_chans if (loop_pending >> c) & 1 and c != taken), None)
        dut.loop_take_i.value = int(loop_next is not None)
        dut.loop_sel_i.value = 0 if loop_next is None else loop_next

        await ReadOnly()
        if rec_next is not None and int(dut.rec_read_o.value):
            read_end = cycle + REC_BEATS - 1
            read_chan = rec_next
            reads += 1
        loop_events += bin(int(dut.loop_dump_valid_o.value)).count("1")
        taken = None
        if loop_next is not None:
            if int(dut.loop_taken_o.value):
                loop_takes += 1
                taken = loop_next
                wait = 0
            else:
                wait += 1
                longest = max(longest, wait)
        else:
            wait = 0
        rec_pending = int(dut.rec_pending_o.value)
        loop_pending = int(dut.loop_pending_o.value)
        await RisingEdge(dut.clk_i)
    dut.strobe_i.value = 0
    dut.cmd_valid_i.value = 0
    dut.rec_take_i.value = 0
    dut.loop_take_i.value = 0

    dut._log.info("%d record reads in %d cycles, %d loop takes for %d loop dumps, longest wait %d",
                  reads, cycles, loop_takes, loop_events, longest)
    assert reads * (REC_BEATS + 1) > 0.9 * (cycles - 1000), f"only {reads} record reads"
    assert loop_events >= 8 * len(loop_chans), f"only {loop_events} loop dumps"
    assert longest <= REC_BEATS, f"a loop read waited {longest} cycles for the port"
    assert loop_takes >= loop_events - len(loop_chans), \
        f"{loop_takes} loop takes for {loop_events} loop dumps"
