"""Cycle-level reference of one correlator channel set, written from the signal conventions."""

from dataclasses import dataclass, field, replace

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
NUM_SLOTS = 9
PIPE_COMMIT = 6
SEC_PERIOD = 20
L2C_EPOCH = 1023

OP_NOP, OP_OPEN, OP_CLOSE, OP_STEER, OP_LOOPS_ON, OP_LOOPS_OFF = range(6)
SIG_CA, SIG_L2C, SIG_L5 = range(3)

COS = [2, 1, -1, -2, -2, -1, 1, 2]
SIN = [1, 2, 2, 1, -1, -2, -2, -1]
COH_MASK = [0xFFFFF, 0x55555, 0x11111, 0x08421, 0x00401, 0x00001]


def s32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def s4(value):
    value &= 0xF
    return value - 16 if value >> 3 else value


def coh_boundary(coh, index):
    return index < SEC_PERIOD and (COH_MASK[coh] >> index) & 1 == 1


# packed struct layouts, most significant field first
class Struct:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width if isinstance(width, int) else width.width for _, width in fields)

    def pack(self, values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            if isinstance(width, Struct):
                word = (word << width.width) | width.pack(value or {})
            else:
                word = (word << width) | (int(value) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        shift = self.width
        for name, width in self.fields:
            size = width if isinstance(width, int) else width.width
            shift -= size
            part = (word >> shift) & ((1 << size) - 1)
            values[name] = width.unpack(part) if isinstance(width, Struct) else part
        return values


SLOT_CFG = Struct(("enable", 1), ("sig", 2), ("band", 2), ("rec_en", 1), ("code0", 27),
                  ("code1", 27), ("code2", 13), ("code_len", 20), ("short_len", 20),
                  ("nh_data", 20), ("nh_pilot", 20), ("half_spacing", 32))
UPDATE = Struct(("valid", 1), ("from_loop", 1), ("carr_fcw", 32), ("code_fcw", 32),
                ("slew_chips", 32), ("slew_frac", 32), ("coh_valid", 1), ("coh", 3),
                ("sec_valid", 1), ("sec_phase", 5))
CHAN_CMD = Struct(("op", 3), ("chan", 6), ("cfg", SLOT_CFG), ("update", UPDATE))
LOOP_POST = Struct(("valid", 1), ("chan", 6), ("gen", 8), ("carr_fcw", 32), ("code_fcw", 32),
                   ("coh_valid", 1), ("coh", 3), ("sec_valid", 1), ("sec_offset", 5))
FLAGS = Struct(("rsvd", 1), ("lost", 1), ("first", 1), ("slew", 1), ("loop", 1), ("applied", 1))
ALIGN = Struct(("epoch_mod", 5), ("sec_index", 5), ("coh", 3), ("epochs", 5))
DUMP_HDR = Struct(("epoch", 32), ("rx_time", 64), ("carr_fcw_used", 32), ("code_fcw_used", 32),
                  ("carr_fcw_next", 32), ("code_fcw_next", 32), ("gen", 8), ("flags", FLAGS),
                  ("align", ALIGN))
LOOP_EPOCH_MASK = (1 << 16) - 1
LOOP_HDR = Struct(("epoch", 16), ("carr_fcw_next", 32), ("code_fcw_next", 32), ("gen", 8),
                  ("align", ALIGN))
MBOX_ENTRY_WIDTH = DUMP_HDR.width + 6 * 64
SNAP = Struct(("chip", 20), ("code_frac", 32), ("epoch", 32), ("carr_cycles", 32),
              ("carr_phase", 32), ("carr_fcw", 32), ("code_fcw", 32), ("slewing", 1),
              ("loop_mode", 1))
SNAP_WR = Struct(("valid", 1), ("slot", 4), ("snap", SNAP))
STATUS = Struct(("open", 1), ("loop_mode", 1), ("pending", 1), ("slewing", 1), ("restart", 1),
                ("gen", 8), ("epoch", 32), ("applied_epoch", 32), ("replaced", 16), ("lost", 16),
                ("start", 64), ("slew_left", 32), ("carr_fcw", 32), ("code_fcw", 32))


def unpack_entry(word):
    sums = []
    for k in range(6):
        part = (word >> (64 * k)) & MASK64
        sums.append((part & MASK32, part >> 32))
    hdr = DUMP_HDR.unpack(word >> (6 * 64))
    return hdr, sums


# code sequences
def fibonacci(init, stages, taps, count):
    state = init
    out = []
    for _ in range(count):
        out.append((state >> (stages - 1)) & 1)
        feedback = 0
        for tap in taps:
            feedback ^= (state >> (tap - 1)) & 1
        state = ((state << 1) | feedback) & ((1 << stages) - 1)
    return out


L2C_TAPS = sum(1 << k for k in (3, 6, 8, 11, 14, 16, 18, 21, 22, 23, 24))


def galois27(init, count):
    state = init
    out = []
    for _ in range(count):
        bit = (state >> 26) & 1
        out.append(bit)
        state = ((state << 1) & ((1 << 27) - 1)) | bit
        if bit:
            state ^= L2C_TAPS
    return out


class CodeSource:
    """Data and pilot chips (before the secondary code) by absolute chip index."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.sig = cfg["sig"]
        self.code_len = cfg["code_len"]
        self.short_len = cfg["short_len"]
        self.epoch_len = L2C_EPOCH if self.sig == SIG_L2C else self.code_len
        if self.sig == SIG_CA:
            g1 = fibonacci(cfg["code0"] & 0x3FF, 10, (3, 10), self.code_len)
            g2 = fibonacci(cfg["code1"] & 0x3FF, 10, (2, 3, 6, 8, 9, 10), self.code_len)
            self.data = [a ^ b for a, b in zip(g1, g2)]
        elif self.sig == SIG_L5:
            xa = fibonacci(cfg["code0"] & 0x1FFF, 13, (9, 10, 12, 13), self.short_len)
            xbi = fibonacci(cfg["code1"] & 0x1FFF, 13, (1, 3, 4, 6, 7, 8, 12, 13), self.code_len)
            xbq = fibonacci(cfg["code2"] & 0x1FFF, 13, (1, 3, 4, 6, 7, 8, 12, 13), self.code_len)
            self.xa = xa
            self.xbi = xbi
            self.xbq = xbq
        else:
            self.cm = galois27(cfg["code0"], self.short_len)
            self.cl = galois27(cfg["code1"], self.code_len)

    def chips(self, index):
        if index < 0:
            return None, None
        if self.sig == SIG_CA:
            return self.data[index % self.code_len], None
        if self.sig == SIG_L5:
            period = index % self.code_len
            xa = self.xa[period if period < self.short_len else period - self.short_len]
            return xa ^ self.xbi[period], xa ^ self.xbq[period]
        if index % 2 == 0:
            return self.cm[(index // 2) % self.short_len], None
        return None, self.cl[(index // 2) % self.code_len]


def chip_value(bit, nh):
    if bit is None:
        return 0
    return -1 if bit ^ nh else 1


@dataclass
class Update:
    """A STEER or loop post. A loop post's sec_phase is the offset from the epoch count at which
    it lands, a STEER's the absolute index."""

    carr_fcw: int = 0
    code_fcw: int = 0
    slew_chips: int = 0
    slew_frac: int = 0
    coh_valid: int = 0
    coh: int = 0
    sec_valid: int = 0
    sec_phase: int = 0
    from_loop: int = 0

    def fields(self):
        return dict(valid=1, from_loop=self.from_loop, carr_fcw=self.carr_fcw,
                    code_fcw=self.code_fcw, slew_chips=self.slew_chips & MASK32,
                    slew_frac=self.slew_frac, coh_valid=self.coh_valid, coh=self.coh,
                    sec_valid=self.sec_valid, sec_phase=self.sec_phase)


@dataclass
class Event:
    cycle: int
    kind: str
    chan: int
    op: int = OP_NOP
    cfg: dict = None
    update: Update = None
    gen: int = None


@dataclass
class Channel:
    cfg: dict = field(default_factory=dict)
    enable: bool = False
    restart: bool = False
    init_carr: int = 0
    init_code: int = 0
    pending: Update = None
    gen: int = 0
    loop_mode: bool = False
    replaced: int = 0
    lost: int = 0
    code: CodeSource = None
    phase: int = 0
    frac: int = 0
    chip: int = 0
    slew: int = 0
    carr_fcw: int = 0
    code_fcw: int = 0
    epoch: int = 0
    stepped: bool = False
    coh: int = 0
    sec_epoch: int = 0
    sec_index: int = 0
    dump_epoch: int = 0
    slew_seen: bool = False
    first: bool = False
    applied_epoch: int = 0
    start: int = 0
    acc: list = field(default_factory=lambda: [[0, 0] for _ in range(6)])
    rec_flag: bool = False
    loop_flag: bool = False
    entry: tuple = None


class CorrModel:
    def __init__(self, num_engines, manual=()):
        self.num_engines = num_engines
        self.manual = set(manual)
        self.chans = [Channel() for _ in range(num_engines * NUM_SLOTS)]
        self.dumps = {c: [] for c in range(len(self.chans))}
        self.snaps = []
        self.takes = []
        self.inflight = []

    def sec_of(self, ch, epoch):
        return (ch.sec_index + epoch - ch.sec_epoch) % SEC_PERIOD

    # one visit, first stage in cycle v
    def visit(self, chan, cycle, rx_time, samples, tic):
        ch = self.chans[chan]
        init = ch.restart
        ch.restart = False
        if not ch.enable:
            return
        if init:
            ch.code = CodeSource(ch.cfg)
            ch.phase = ch.frac = ch.chip = ch.slew = 0
            ch.carr_fcw, ch.code_fcw = ch.init_carr, ch.init_code
            ch.epoch = 0
            ch.stepped = False
            ch.coh = 0
            ch.sec_epoch = ch.sec_index = 0
            # the start sample is no epoch sample, so the first interval counts from epoch 1
            ch.dump_epoch = 1
            ch.slew_seen = False
            ch.first = True
            ch.start = rx_time
            ch.acc = [[0, 0] for _ in range(6)]

        code = ch.code
        epoch_len = code.epoch_len
        epoch = ch.chip // epoch_len
        epoch_sample = not init and ch.stepped and ch.chip % epoch_len == 0
        dump = epoch_sample and coh_boundary(ch.coh, self.sec_of(ch, epoch))
        update = ch.pending if dump else None
        align = dict(epoch_mod=epoch % SEC_PERIOD, sec_index=self.sec_of(ch, epoch), coh=ch.coh,
                     epochs=epoch - ch.dump_epoch)
        if update is not None:
            ch.pending = None
            if update.sec_valid:
                index = update.sec_phase
                if update.from_loop:
                    index = (epoch + update.sec_phase) % SEC_PERIOD
                ch.sec_epoch, ch.sec_index = epoch, index

        # replicas from the code phase of this sample
        half = ch.cfg["half_spacing"]
        sec = self.sec_of(ch, epoch)
        prompt_index = ch.chip
        early_index = prompt_index + 1 if ch.frac + half >= (1 << 32) else prompt_index
        late_index = prompt_index - 1 if ch.frac < half else prompt_index
        replicas = []
        for index in (early_index, prompt_index, late_index):
            chip_sec = (sec + (index // epoch_len if index >= 0 else -1) - epoch) % SEC_PERIOD
            data, pilot = code.chips(index)
            replicas.append((chip_value(data, (ch.cfg["nh_data"] >> chip_sec) & 1),
                             chip_value(pilot, (ch.cfg["nh_pilot"] >> chip_sec) & 1)))
        values = [replicas[0][0], replicas[1][0], replicas[2][0],
                  replicas[0][1], replicas[1][1], replicas[2][1]]

        sample = samples[ch.cfg["band"]]
        i_in, q_in = s4(sample >> 4), s4(sample)
        sector = (ch.phase >> 29) & 7
        mix_i = i_in * COS[sector] + q_in * SIN[sector]
        mix_q = q_in * COS[sector] - i_in * SIN[sector]

        result = dict(chan=chan, cycle=cycle, dump=None, snap=None, gen=ch.gen,
                      loop_mode=ch.loop_mode)
        carr_next = update.carr_fcw if update else ch.carr_fcw
        code_next = update.code_fcw if update else ch.code_fcw
        if dump:
            result["dump"] = dict(
                hdr=dict(epoch=epoch, rx_time=rx_time, carr_fcw_used=ch.carr_fcw,
                         code_fcw_used=ch.code_fcw, carr_fcw_next=carr_next,
                         code_fcw_next=code_next,
                         flags=dict(applied=int(update is not None),
                                    loop=int(update is not None and update.from_loop),
                                    slew=int(ch.slew_seen), first=int(ch.first)),
                         align=align),
                sums=[(a[0] & MASK32, a[1] & MASK32) for a in ch.acc], cycle=cycle)
            ch.acc = [[0, 0] for _ in range(6)]
        for k in range(6):
            ch.acc[k][0] = (ch.acc[k][0] + values[k] * mix_i) & MASK32
            ch.acc[k][1] = (ch.acc[k][1] + values[k] * mix_q) & MASK32

        # NCOs and the step
        old_phase, old_frac, old_chip = ch.phase, ch.frac, ch.chip
        ch.carr_fcw, ch.code_fcw = carr_next, code_next
        ch.phase = (ch.phase + s32(ch.carr_fcw)) & MASK64
        carry_slew = 0
        if update:
            total = ch.frac + update.slew_frac
            carry_slew, ch.frac = total >> 32, total & MASK32
            ch.slew += update.slew_chips + carry_slew
        total = ch.frac + ch.code_fcw
        carry, ch.frac = total >> 32, total & MASK32
        slewing = ch.slew != 0
        if ch.slew > 0 and not carry:
            step = 1
            ch.slew -= 1
        elif ch.slew < 0 and carry:
            step = 0
            ch.slew += 1
        else:
            step = carry
        if init:
            step = 0
        ch.chip += step
        ch.stepped = bool(step)
        ch.slew_seen = (ch.slew_seen and not dump) or slewing
        if dump:
            ch.first = False
            ch.dump_epoch = epoch
        if update:
            ch.applied_epoch = epoch
            if update.coh_valid:
                ch.coh = update.coh
        ch.epoch = epoch
        if tic:
            result["snap"] = dict(chip=old_chip % epoch_len, code_frac=old_frac, epoch=epoch,
                                  carr_cycles=old_phase >> 32, carr_phase=old_phase & MASK32,
                                  carr_fcw=ch.carr_fcw, code_fcw=ch.code_fcw,
                                  slewing=int(slewing))
        self.inflight.append(result)

    def command(self, event):
        ch = self.chans[event.chan]
        if event.op == OP_OPEN:
            ch.cfg = dict(event.cfg, enable=1)
            ch.enable = True
            ch.init_carr, ch.init_code = event.update.carr_fcw, event.update.code_fcw
            ch.pending = None
            ch.restart = True
            ch.loop_mode = False
            ch.gen += 1
        elif event.op == OP_CLOSE:
            ch.enable = False
            ch.pending = None
            ch.restart = True
            ch.loop_mode = False
            ch.gen += 1
        elif event.op == OP_STEER:
            if ch.pending is not None and not ch.pending.from_loop:
                ch.replaced += 1
            ch.pending = replace(event.update, from_loop=0)
            ch.gen += 1
        elif event.op == OP_LOOPS_ON:
            ch.loop_mode = True
            ch.gen += 1
        elif event.op == OP_LOOPS_OFF:
            ch.loop_mode = False
            if ch.pending is not None and ch.pending.from_loop:
                ch.pending = None
            ch.gen += 1
        ch.gen &= 0xFF
        if event.op in (OP_OPEN, OP_CLOSE):
            for result in self.inflight:
                if result["chan"] == event.chan:
                    result["killed"] = True

    def post(self, event, command_chans):
        ch = self.chans[event.chan]
        if event.gen is None:
            event.gen = ch.gen
        host_pending = ch.pending is not None and not ch.pending.from_loop
        if (event.chan not in command_chans and ch.loop_mode and event.gen == ch.gen and
                not host_pending):
            ch.pending = replace(event.update, from_loop=1, slew_chips=0, slew_frac=0)

    def commit(self, result, takes):
        chan = result["chan"]
        ch = self.chans[chan]
        if result.get("killed"):
            return
        if result["dump"] is not None:
            dump = result["dump"]
            dump["hdr"]["gen"] = result["gen"]
            taken = chan in takes
            lost = ch.rec_flag and not taken
            dump["hdr"]["flags"]["lost"] = int(lost)
            if lost:
                ch.lost = (ch.lost + 1) & 0xFFFF
            if taken:
                self.takes.append((result["cycle"] + PIPE_COMMIT, chan, ch.entry))
                takes.discard(chan)
            ch.entry = dump
            ch.rec_flag = bool(ch.cfg["rec_en"]) and chan in self.manual
            ch.loop_flag = result["loop_mode"]
            dump["loop_flag"] = result["loop_mode"]
            self.dumps[chan].append(dump)
        if result["snap"] is not None:
            snap = dict(result["snap"], loop_mode=int(result["loop_mode"]))
            self.snaps.append((result["cycle"], chan, snap))

    def run(self, strobes, samples, tics, events, last_cycle):
        """strobes: strobe cycles; samples: (l1, l2, l5) per strobe; events: Event list."""
        visits = {}
        for n, strobe in enumerate(strobes):
            for slot in range(NUM_SLOTS):
                visits.setdefault(strobe + 1 + slot, []).append((n, slot))
        by_cycle = {}
        for event in events:
            by_cycle.setdefault(event.cycle, []).append(event)
        for cycle in range(last_cycle + 1):
            for n, slot in visits.get(cycle, []):
                for engine in range(self.num_engines):
                    self.visit(engine * NUM_SLOTS + slot, cycle, n, samples[n], tics[n])
            now = by_cycle.get(cycle, [])
            command_chans = {e.chan for e in now if e.kind == "cmd"}
            manual_takes = {e.chan for e in now if e.kind == "take"}
            ready = [r for r in self.inflight if r["cycle"] + PIPE_COMMIT == cycle]
            for event in now:
                if event.kind == "cmd":
                    self.command(event)
            for event in now:
                if event.kind == "post":
                    self.post(event, command_chans)
            for result in ready:
                self.inflight.remove(result)
                self.commit(result, manual_takes)
            for chan in manual_takes:
                ch = self.chans[chan]
                self.takes.append((cycle, chan, ch.entry if ch.rec_flag else None))
                ch.rec_flag = False

    def status(self, chan):
        ch = self.chans[chan]
        return dict(open=int(ch.enable), loop_mode=int(ch.loop_mode),
                    pending=int(ch.pending is not None), slewing=int(ch.slew != 0),
                    restart=int(ch.restart), gen=ch.gen, epoch=ch.epoch,
                    applied_epoch=ch.applied_epoch, replaced=ch.replaced, lost=ch.lost,
                    start=ch.start, slew_left=ch.slew & MASK32, carr_fcw=ch.carr_fcw,
                    code_fcw=ch.code_fcw)
