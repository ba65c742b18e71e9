from dataclasses import dataclass, field

import numpy as np

from cph_codes import SEC_PERIOD, PrimaryCode

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

COS_TABLE = np.array([2, 1, -1, -2, -2, -1, 1, 2], dtype=np.int64)
SIN_TABLE = np.array([1, 2, 2, 1, -1, -2, -2, -1], dtype=np.int64)

COH_MASKS = {0: 0xFFFFF, 1: 0x55555, 2: 0x11111, 3: 0x08421, 4: 0x00401, 5: 0x00001}
COH_EPOCHS = {0: 1, 1: 2, 2: 4, 3: 5, 4: 10, 5: 20}

SUM_NAMES = ("data_early", "data_prompt", "data_late", "pilot_early", "pilot_prompt", "pilot_late")

# samples per window when no epoch bounds it
WINDOW_LIMIT = 1 << 18


def coh_boundary(coh, index):
    if index >= SEC_PERIOD:
        return False
    return bool((COH_MASKS.get(coh, 0) >> index) & 1)


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & (1 << 31) else value


def signed64(value):
    value &= MASK64
    return value - (1 << 64) if value & (1 << 63) else value


@dataclass
class ChanConfig:
    sig: int
    band: int
    code0: int
    code1: int
    code2: int = 0
    code_len: int = 1023
    short_len: int = 1023
    nh_data: int = 0
    nh_pilot: int = 0
    half_spacing: int = 1 << 31
    carr_fcw: int = 0
    code_fcw: int = 0
    rec_en: bool = True

    def primary(self):
        return PrimaryCode(self.sig, self.code0, self.code1, self.code2, self.code_len, self.short_len)


@dataclass
class Update:
    carr_fcw: int
    code_fcw: int
    slew_chips: int = 0
    slew_frac: int = 0
    coh: int = None
    sec: int = None
    from_loop: bool = False


@dataclass
class Dump:
    chan: int
    sample: int
    epoch: int
    sums: list
    carr_fcw_used: int
    code_fcw_used: int
    carr_fcw_next: int
    code_fcw_next: int
    applied: bool = False
    loop: bool = False
    slew: bool = False
    first: bool = False

    @property
    def flags(self):
        return int(self.applied) | int(self.loop) << 1 | int(self.slew) << 2 | int(self.first) << 3


@dataclass
class Snap:
    chan: int
    sample: int
    chip: int
    code_frac: int
    epoch: int
    carr_cycles: int
    carr_phase: int
    carr_fcw: int
    code_fcw: int
    slewing: bool
    loop_mode: bool


@dataclass
class ChanResult:
    dumps: list = field(default_factory=list)
    snaps: list = field(default_factory=list)
    applied: list = field(default_factory=list)
    replaced: int = 0
    trace: dict = None


def visit_steps(chip, frac, outstanding, fcw, count):
    """Chip index, natural carry, step and outstanding slew of count visits.

    frac is the fraction the first visit advances from (after any slew fraction add).
    """
    index = np.arange(count, dtype=np.int64)
    fraction = (frac + index * fcw) & MASK32
    carry = ((fraction + fcw) >> 32).astype(bool)
    if outstanding > 0:
        free = ~carry
        taken = np.cumsum(free) - free
        forced = free & (taken < outstanding)
        step = carry | forced
        left = outstanding - np.minimum(taken, outstanding)
    elif outstanding < 0:
        taken = np.cumsum(carry) - carry
        held = carry & (taken < -outstanding)
        step = carry & ~held
        left = outstanding + np.minimum(taken, -outstanding)
    else:
        step = carry
        left = np.zeros(count, dtype=np.int64)
    chips = chip + np.concatenate(([0], np.cumsum(step)[:-1])).astype(np.int64)
    return chips, fraction, step, left


class ChannelModel:
    """One channel from its start sample to the sample whose visit sees CLOSE (exclusive)."""

    def __init__(self, cfg, start, stop=None, chan=0, loop_mode=False):
        self.cfg = cfg
        self.start = start
        self.stop = stop
        self.chan = chan
        self.loop_mode = loop_mode
        self.code = cfg.primary()

    def snap_chip(self, chip):
        # chip index inside the epoch, so epoch count and chip give the whole code phase
        return chip % self.code.epoch_len

    def replicas(self, chips, fraction, sec_index):
        """E, P, L replica values (data and pilot) for the samples of one epoch."""
        cfg = self.cfg
        epoch_len = self.code.epoch_len
        half = cfg.half_spacing
        early_next = (fraction + half) >= (1 << 32)
        late_prev = fraction < half
        early = chips + early_next
        late = chips - late_prev
        early_cross = early_next & (early % epoch_len == 0)
        late_cross = late_prev & (chips % epoch_len == 0)
        same = np.full(chips.shape, sec_index, dtype=np.int64)
        sec_early = np.where(early_cross, (sec_index + 1) % SEC_PERIOD, same)
        sec_late = np.where(late_cross, (sec_index - 1) % SEC_PERIOD, same)
        out = []
        for index, sec in ((early, sec_early), (chips, same), (late, sec_late)):
            data, data_en, pilot, pilot_en = self.code.chips(np.maximum(index, 0))
            exists = index >= 0
            nh_data = (cfg.nh_data >> sec) & 1
            nh_pilot = (cfg.nh_pilot >> sec) & 1
            data_val = (1 - 2 * (data.astype(np.int64) ^ nh_data)) * (data_en & exists)
            pilot_val = (1 - 2 * (pilot.astype(np.int64) ^ nh_pilot)) * (pilot_en & exists)
            out.append((data_val, pilot_val))
        (de, pe), (dp, pp), (dl, pl) = out
        return [de, dp, dl, pe, pp, pl]

    def run(self, samples_i, samples_q, posts=(), tics=(), trace=False):
        """samples_i/q: int arrays [sample, band]; posts: (first sample that sees it, Update)."""
        cfg = self.cfg
        code = self.code
        epoch_len = code.epoch_len
        total = samples_i.shape[0]
        stop = total if self.stop is None else min(self.stop, total)
        band_i = samples_i[:, cfg.band].astype(np.int64)
        band_q = samples_q[:, cfg.band].astype(np.int64)
        posts = sorted(posts, key=lambda item: item[0])
        consumed = [False] * len(posts)
        tics = np.array(sorted(t for t in tics if self.start <= t < stop), dtype=np.int64)
        result = ChanResult()
        if trace:
            result.trace = {key: [] for key in ("sample", "chip", "frac", "phase", "outstanding", "step")}

        # channel state at sample pos
        pos = self.start
        chip = 0
        frac = 0
        advance_from = 0
        outstanding = 0
        phase = 0
        carr_fcw = signed32(cfg.carr_fcw)
        code_fcw = cfg.code_fcw & MASK32
        coh = 0
        sec_index = 0
        sums = np.zeros((6, 2), dtype=np.int64)
        first = True
        slewed = False

        while pos < stop:
            remaining = stop - pos
            need = epoch_len - (chip % epoch_len)
            if code_fcw > 0:
                count = ((need + max(0, -outstanding) + 1) << 32) // code_fcw + 3
            elif outstanding > 0:
                count = need + 3
            else:
                count = remaining
            count = max(1, min(count, remaining, WINDOW_LIMIT))
            chips, fraction, step, left = visit_steps(chip, advance_from, outstanding, code_fcw, count + 1)
            fraction[0] = frac
            entered = (chips[1:] % epoch_len == 0) & step[:-1]
            hits = np.nonzero(entered)[0]
            epoch_at = int(hits[0]) + 1 if hits.size else None
            length = epoch_at if epoch_at is not None else count
            length = min(length, remaining)

            # correlate the samples before the next epoch
            seg = slice(pos, pos + length)
            seg_chips = chips[:length]
            seg_frac = fraction[:length]
            offsets = np.arange(length, dtype=np.int64)
            carr = ((phase & MASK32) + offsets * carr_fcw) & MASK32
            sector = carr >> 29
            cos = COS_TABLE[sector]
            sin = SIN_TABLE[sector]
            wiped_i = band_i[seg] * cos + band_q[seg] * sin
            wiped_q = band_q[seg] * cos - band_i[seg] * sin
            reps = self.replicas(seg_chips, seg_frac, sec_index)
            for k in range(6):
                sums[k, 0] += int(np.dot(reps[k], wiped_i))
                sums[k, 1] += int(np.dot(reps[k], wiped_q))
            slewed |= bool(np.any(left[:length] != 0))
            if trace:
                result.trace["sample"].append(np.arange(pos, pos + length))
                result.trace["chip"].append(seg_chips.copy())
                result.trace["frac"].append(seg_frac.copy())
                result.trace["phase"].append(carr)
                result.trace["outstanding"].append(left[:length].copy())
                result.trace["step"].append(step[:length].copy())

            # snapshots
            for t in tics[(tics >= pos) & (tics < pos + length)]:
                k = int(t - pos)
                full = signed64(phase + k * carr_fcw)
                result.snaps.append(Snap(
                    chan=self.chan, sample=int(t), chip=self.snap_chip(int(chips[k])),
                    code_frac=int(fraction[k]), epoch=int(chips[k]) // epoch_len,
                    carr_cycles=signed32(full >> 32), carr_phase=full & MASK32,
                    carr_fcw=carr_fcw & MASK32, code_fcw=code_fcw, slewing=bool(left[k] != 0),
                    loop_mode=self.loop_mode))

            # move to the first sample after the segment
            new_pos = pos + length
            phase = signed64(phase + length * carr_fcw)
            chip = int(chips[length])
            frac = int(fraction[length]) if length > 0 else frac
            advance_from = frac
            outstanding = int(left[length])
            pos = new_pos
            if epoch_at is None or pos >= stop:
                continue

            # epoch sample
            epoch = chip // epoch_len
            sec_index = (sec_index + 1) % SEC_PERIOD
            if not coh_boundary(coh, sec_index):
                continue
            dump = Dump(chan=self.chan, sample=pos, epoch=epoch,
                        sums=[[signed32(int(sums[k, 0])), signed32(int(sums[k, 1]))] for k in range(6)],
                        carr_fcw_used=carr_fcw & MASK32, code_fcw_used=code_fcw,
                        carr_fcw_next=carr_fcw & MASK32, code_fcw_next=code_fcw,
                        slew=slewed, first=first)
            sums[:] = 0
            first = False
            slewed = False

            # pending update
            waiting = [n for n, (eff, _) in enumerate(posts) if not consumed[n] and eff <= pos]
            if waiting:
                for n in waiting:
                    consumed[n] = True
                result.replaced += sum(1 for n in waiting[:-1] if not posts[n][1].from_loop)
                update = posts[waiting[-1]][1]
                carr_fcw = signed32(update.carr_fcw)
                code_fcw = update.code_fcw & MASK32
                if update.coh is not None:
                    coh = update.coh
                if update.sec is not None:
                    sec_index = update.sec
                added = frac + (update.slew_frac & MASK32)
                advance_from = added & MASK32
                outstanding += update.slew_chips + (added >> 32)
                dump.applied = True
                dump.loop = update.from_loop
                dump.carr_fcw_next = carr_fcw & MASK32
                dump.code_fcw_next = code_fcw
                result.applied.append((pos, epoch))
            result.dumps.append(dump)

        if trace:
            result.trace = {key: np.concatenate(value) if value else np.array([], dtype=np.int64)
                            for key, value in result.trace.items()}
        return result


def engine_slot(chan):
    return chan // 9, chan % 9


def first_sample_seeing(cmd_cycle, strobe_cycles, chan):
    """First sample whose visit of chan's slot sees a command that completed in cmd_cycle."""
    slot = chan % 9
    strobe_cycles = np.asarray(strobe_cycles)
    hits = np.nonzero(cmd_cycle <= strobe_cycles + slot - 1)[0]
    return int(hits[0]) if hits.size else len(strobe_cycles)
