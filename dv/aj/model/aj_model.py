from dataclasses import dataclass, field

import numpy as np

LATENCY = 15
OUT_DELAY = 6
STATS_LATCH_CYCLES = 24
CYCLES_PER_SAMPLE = 9
NUM_BANDS = 3
NUM_SECTIONS = 3

ENTRY_LAG = 1
DECISION_LAG = 10
NOTCH_LAG = 11
QUANT_LAG = LATENCY

MAX_PRE = 8
PULSE_HOLDOFF = 32
EPISODE_QUIET = 32
FLOOR_FULL_SCALE = 0xFFF00
MANTISSA = (128, 134, 140, 146, 152, 159, 166, 173, 181, 189, 197, 206, 215, 225, 235, 245)
RESET_GAIN = 160

MASK32 = (1 << 32) - 1

# status bits
ST_STATS_READY = 0
ST_ENGAGE = 1
ST_RELEASE = 2
ST_BLANK_FRAC = 3
ST_OVERRUN = 4
ST_CONTINUOUS = 5
STATUS_MASK = 0x3F

ID_VALUE = 0xC9A7 << 16 | 1 << 8 | LATENCY

# global registers: name, offset, access, writable mask, reset value
GLOBAL_REGS = {
    "ID": (0x000, "ro", 0, ID_VALUE),
    "STATUS": (0x004, "w1c", STATUS_MASK, 0),
    "IRQ_ENABLE": (0x008, "rw", STATUS_MASK, 0),
    "COMMIT": (0x00C, "wo", 0x17, 0),
    "STATS_WINDOW": (0x010, "rw", 0x1F, 16),
    "BLANK_FRAC_THRESHOLD": (0x014, "rw", MASK32, MASK32),
    "OUT_INDEX_LO": (0x018, "ro", 0, 0),
    "OUT_INDEX_HI": (0x01C, "ro", 0, 0),
    "STATS_SEQ": (0x020, "ro", 0, 0),
    "STATS_INDEX_LO": (0x024, "ro", 0, 0),
    "STATS_INDEX_HI": (0x028, "ro", 0, 0),
}

BAND_BASE = 0x100
STATS_BASE = 0x200
EVENT_BASE = 0x300
BAND_STRIDE = 0x40
EVENT_STRIDE = 0x20

# band configuration fields: register offset, lsb, width, reset value
BAND_FIELDS = {
    "dc_en": (0x00, 0, 1, 1),
    "blank_en": (0x00, 1, 1, 1),
    "fixed_mode": (0x00, 2, 1, 0),
    "clip_blank": (0x00, 3, 1, 1),
    "notch_en": (0x00, 4, 3, 7),
    "gain_loop": (0x00, 7, 1, 1),
    "dc_shift": (0x04, 0, 5, 16),
    "factor": (0x08, 0, 8, 0x38),
    "fixed_threshold": (0x08, 8, 12, 2000),
    "floor_shift": (0x08, 24, 4, 8),
    "pre": (0x0C, 0, 4, 8),
    "post": (0x0C, 8, 8, 40),
    "max_run": (0x0C, 16, 16, 1024),
    "m": (0x10, 0, 4, 6),
    "mu_shift": (0x10, 8, 4, 10),
    "pow_shift": (0x10, 12, 4, 10),
    "engage_ratio": (0x10, 16, 8, 0x30),
    "release_ratio": (0x10, 24, 8, 0x20),
    "min_dwell": (0x14, 0, 16, 4096),
    "gain": (0x18, 0, 8, RESET_GAIN),
    "gw": (0x1C, 0, 4, 10),
    "mag_threshold": (0x1C, 4, 3, 4),
    "target": (0x1C, 8, 8, 41),
}

BAND_REGS = {"CTRL": 0x00, "DC": 0x04, "BLANK_THRESHOLD": 0x08, "BLANK_EXTEND": 0x0C, "NOTCH": 0x10,
             "NOTCH_DWELL": 0x14, "GAIN": 0x18, "GAIN_LOOP": 0x1C, "STATE": 0x20}
STATS_REGS = {"IN_POWER": 0x00, "CLIPPED": 0x04, "BLANKED": 0x08, "PULSES": 0x0C, "NOTCH_POWER": 0x10,
              "OUT_POWER": 0x14, "GAIN_STATE": 0x18}
EVENT_REGS = {"EVENT": 0x00, "EVENT_Z0_I": 0x04, "EVENT_Z0_Q": 0x08, "EVENT_INDEX_LO": 0x0C,
              "EVENT_INDEX_HI": 0x10}


def band_reg_masks():
    masks = {}
    for offset, lsb, width, _ in BAND_FIELDS.values():
        masks[offset] = masks.get(offset, 0) | ((1 << width) - 1) << lsb
    return masks


def band_reg_resets():
    words = {offset: 0 for offset in band_reg_masks()}
    for offset, lsb, _, reset in BAND_FIELDS.values():
        words[offset] |= reset << lsb
    return words


BAND_REG_MASKS = band_reg_masks()
BAND_REG_RESETS = band_reg_resets()


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def sat(x, n):
    top = (1 << (n - 1)) - 1
    if x > top:
        return top
    if x < -top - 1:
        return -top - 1
    return x


def clamp(x, low, high):
    return low if x < low else high if x > high else x


def env(i, q):
    a = -i if i < 0 else i
    b = -q if q < 0 else q
    return a + (b >> 1) if a >= b else b + (a >> 1)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def z18(z):
    return sat(rnd(z, 8), 18)


def unit_scale(zr, zi):
    """gu of a zero (18-bit parts): 1 / |z0| to third order, 20 fractional bits."""
    eps = clamp((1 << 32) - (zr * zr + zi * zi), -(1 << 29), 1 << 29)
    e20 = eps >> 12
    e2 = (e20 * e20) >> 20
    e3 = (e2 * e20) >> 20
    return (1 << 20) + (eps >> 13) + ((3 * e2) >> 3) + ((5 * e3) >> 4)


def hold(p8, scale):
    """One component of hold(p, z18), from p8 = rnd(p, 8) and scale = unit_scale(z18) (gu)."""
    return sat((p8 * scale + (1 << 19)) >> 20, 24)


@dataclass
class BandConfig:
    """Field values of one band's configuration, as written (unclamped)."""
    values: dict = field(default_factory=lambda: {name: f[3] for name, f in BAND_FIELDS.items()})

    @classmethod
    def from_words(cls, words):
        values = {}
        for name, (offset, lsb, width, _) in BAND_FIELDS.items():
            values[name] = (words[offset] >> lsb) & ((1 << width) - 1)
        return cls(values)

    def __getattr__(self, name):
        try:
            return self.__dict__["values"][name]
        except KeyError:
            raise AttributeError(name) from None


def band_words(**fields):
    """Register words of a band configuration: reset values with the given fields replaced."""
    words = dict(BAND_REG_RESETS)
    for name, value in fields.items():
        offset, lsb, width, _ = BAND_FIELDS[name]
        if value >> width:
            raise ValueError(f"{name}={value} does not fit {width} bits")
        words[offset] = (words[offset] & ~(((1 << width) - 1) << lsb)) | value << lsb
    return words


@dataclass
class Event:
    """One engage or release of a notch section."""
    frame: int
    band: int
    section: int
    engage: bool
    z_i: int
    z_q: int
    index: int
    count: int


@dataclass
class BandStats:
    in_power: int = 0
    clipped: int = 0
    blanked: int = 0
    pulses: int = 0
    notch_power: int = 0
    out_power: int = 0
    gain_state: int = 0
    z: tuple = ((0, 0), (0, 0), (0, 0))

    def words(self):
        """Register words of the band's latched statistics, by offset."""
        words = {0x00: self.in_power, 0x04: self.clipped, 0x08: self.blanked, 0x0C: self.pulses,
                 0x10: self.notch_power, 0x14: self.out_power, 0x18: self.gain_state}
        for k, (zi, zq) in enumerate(self.z):
            words[0x1C + 8 * k] = zi & MASK32
            words[0x20 + 8 * k] = zq & MASK32
        return words


@dataclass
class StatsSet:
    """One latched statistics set: the last frame of its window, STATS_SEQ and the band sets."""
    frame: int
    seq: int
    index: int
    bands: list
    blank_frac: bool


class Section:
    __slots__ = ("zi", "zq", "ti", "tq", "t2i", "t2q", "v1i", "v1q", "ain", "aout", "en", "dwell")

    def __init__(self):
        self.clear()

    def clear(self):
        self.zi = self.zq = 0
        self.ti = self.tq = self.t2i = self.t2q = self.v1i = self.v1q = 0
        self.ain = self.aout = 0
        self.en = 0
        self.dwell = 0


class Band:
    """Stage state and the inter-stage sample registers of one band."""

    def __init__(self, index):
        self.index = index
        # input
        self.dc_i = 0
        self.dc_q = 0
        # blanker entry
        self.floor = FLOOR_FULL_SCALE
        self.run = 0
        self.quiet = 0
        self.post_entry = 0
        self.hit_last = 0
        self.holdoff = 0
        self.over_last = 0
        self.pred_i = 0
        self.pred_q = 0
        # blanker decision
        self.post_decision = 0
        # gain
        self.gain = RESET_GAIN
        self.gain_samples = 0
        self.gain_count = 0
        self.sections = [Section() for _ in range(NUM_SECTIONS)]
        # sample registers between stages, oldest first; each holds the samples that the next stage
        # processes in the coming frames
        self.line_entry = [(0, 0, 0)]
        self.line_decision = [(0, 0, 0)] * (DECISION_LAG - ENTRY_LAG)
        self.line_notch = [[(0, 0, 0)] for _ in range(NUM_SECTIONS)]
        self.line_prev_en = [[1]] + [[0] for _ in range(NUM_SECTIONS - 1)]
        self.line_quant = [(0, 0, 0)] * (QUANT_LAG - NOTCH_LAG - NUM_SECTIONS + 1)
        self.clear_stats()

    def clear_stats(self):
        self.acc = BandStats()
        self.acc_in_power = 0
        self.acc_notch_power = 0
        self.acc_out_power = 0

    def engaged(self):
        return sum(s.en << k for k, s in enumerate(self.sections))

    # commit effects, applied before the frame

    def apply_commit(self, old, new, load_gain):
        if old.dc_en != new.dc_en:
            self.dc_i = self.dc_q = 0
        if new.blank_en and not old.blank_en:
            self.floor = FLOOR_FULL_SCALE
            self.run = self.quiet = self.post_entry = self.holdoff = self.over_last = 0
            self.pred_i = self.pred_q = 0
        elif new.blank_en and old.blank_en and (old.pre, old.post, old.max_run) != (new.pre, new.post, new.max_run):
            self.run = self.quiet = 0
        for k in range(NUM_SECTIONS):
            if (old.notch_en ^ new.notch_en) >> k & 1:
                self.sections[k].clear()
        if new.gain_loop and not old.gain_loop:
            self.gain_samples = self.gain_count = 0
        if load_gain:
            self.gain = new.gain
            self.gain_samples = self.gain_count = 0

    # stages, one call per chunk of frames with one configuration

    def stage_input(self, xi, xq, cfg):
        out = []
        power = 0
        clipped = 0
        d_i, d_q = self.dc_i, self.dc_q
        shift = clamp(cfg.dc_shift, 8, 24)
        dc_en = cfg.dc_en
        # the blanker's hit and post counter as its entry stage left them in the previous frame
        hold = cfg.blank_en and (self.hit_last or self.post_entry > 0)
        for a, b in zip(xi, xq):
            if dc_en:
                ri = sat(a - ((d_i + 32768) >> 16), 12)
                rq = sat(b - ((d_q + 32768) >> 16), 12)
                if not hold:
                    d_i += ((a << 16) - d_i) >> shift
                    d_q += ((b << 16) - d_q) >> shift
            else:
                ri, rq = a, b
            clip = a == -2048 or a == 2047 or b == -2048 or b == 2047
            clipped += clip
            power += ri * ri + rq * rq
            out.append((ri, rq, clip))
        self.dc_i, self.dc_q = d_i, d_q
        self.acc_in_power += power
        self.acc.clipped += clipped
        return out

    def stage_entry(self, samples, cfg, frame0, continuous):
        out = []
        if not cfg.blank_en:
            for xi, xq, _ in samples:
                out.append((xi, xq, 0))
            self.hit_last = 0
            return out
        floor, run, quiet, post_e, holdoff = self.floor, self.run, self.quiet, self.post_entry, self.holdoff
        over_last, pred_i, pred_q = self.over_last, self.pred_i, self.pred_q
        fixed = cfg.fixed_mode
        factor = cfg.factor
        fixed_threshold = cfg.fixed_threshold
        clip_blank = cfg.clip_blank
        max_run = clamp(cfg.max_run, 2, 65535)
        post = cfg.post
        floor_shift = cfg.floor_shift
        m = clamp(cfg.m, 1, 12)

        # section 0 as the previous frame left it
        first = self.sections[0]
        ci, cq = z18(first.zi), z18(first.zq)
        scale = unit_scale(ci, cq)
        cancel = first.en and cfg.notch_en & 1
        pulses = 0
        hit = self.hit_last
        for j, (xi, xq, clip) in enumerate(samples):
            # prediction error against the first section's zero
            si = sat(rnd(pred_i, 8), 16)
            sq = sat(rnd(pred_q, 8), 16)
            pi = ci * si - cq * sq
            pq = ci * sq + cq * si
            predi = sat(rnd(pi, 16), 16)
            predq = sat(rnd(pq, 16), 16)
            x3i, x3q = xi << 3, xq << 3
            if cancel:
                e = min(rnd(env(sat(x3i - predi, 16), sat(x3q - predq, 16)), 3), 4095)
            else:
                e = env(xi, xq)

            if fixed:
                over_now = e > fixed_threshold
                strong = e > fixed_threshold << 1
            else:
                over_now = (e << 12) > floor * factor
                strong = (e << 11) > floor * factor
            # adaptive mode needs two samples in a row over the threshold
            over = over_now if fixed else over_now and over_last
            over_last = over_now
            raw = over or (clip_blank and clip)

            # episode: every sample counts until 32 quiet ones in a row
            if raw or post_e:
                quiet = 0
            elif quiet < EPISODE_QUIET:
                quiet += 1
            # only a raw sample takes r to max_run, so a quiet tail never trips
            if (run == 0 and not raw) or quiet == EPISODE_QUIET:
                run_next = 0
            elif run == max_run:
                run_next = max_run
            else:
                run_next = min(run + 1, max_run if raw else max_run - 1)
            hit = raw and run_next < max_run
            trip = raw and run == max_run - 1
            frozen = hit or post_e > 0
            post_e = post if hit else (post_e - 1 if post_e > 0 else 0)
            if trip:
                floor = e << 8
                continuous.append(frame0 + j)
            elif not fixed and not frozen:
                floor += ((e << 8) - floor) >> floor_shift
            if hit and (strong or (clip_blank and clip)):
                if holdoff == 0:
                    pulses += 1
                holdoff = PULSE_HOLDOFF
            elif holdoff:
                holdoff -= 1
            run = run_next

            ri, rq = rnd(pi, 8), rnd(pq, 8)
            if trip:
                pred_i, pred_q = sat(x3i << 8, 24), sat(x3q << 8, 24)
            elif hit:
                pred_i, pred_q = hold(ri, scale), hold(rq, scale)
            else:
                pred_i = sat(ri + (((x3i << 8) - ri) >> m), 24)
                pred_q = sat(rq + (((x3q << 8) - rq) >> m), 24)
            out.append((xi, xq, 1 if hit else 0))
        self.floor, self.run, self.quiet, self.post_entry, self.holdoff = floor, run, quiet, post_e, holdoff
        self.hit_last = 1 if hit else 0
        self.over_last, self.pred_i, self.pred_q = over_last, pred_i, pred_q
        self.acc.pulses += pulses
        return out

    def stage_decision(self, line, count, cfg, first):
        # line holds the samples of these frames, from sample number first, followed by the look-ahead
        pre = clamp(cfg.pre, 0, MAX_PRE)
        post = cfg.post
        p_d = self.post_decision
        out = []
        blanked = 0
        hits = [h for _, _, h in line]
        for j in range(count):
            xi, xq, hit = line[j]
            # a sample before sample 0 is never blanked
            blank = first + j >= 0 and (p_d > 0 or any(hits[j:j + pre + 1]))
            p_d = post if hit else (p_d - 1 if p_d > 0 else 0)
            blanked += blank
            out.append((xi << 3, xq << 3, 1 if blank else 0))
        self.post_decision = p_d
        self.acc.blanked += blanked
        return out

    def stage_notch(self, k, samples, cfg, frame0, events, event_count, prev_en=None):
        sec = self.sections[k]
        if prev_en is None:
            prev_en = [1] * len(samples)
        if not (cfg.notch_en >> k & 1):
            sec.clear()
            return samples, [0] * len(samples)
        m = clamp(cfg.m, 1, 12)
        mu = clamp(cfg.mu_shift, 1, 15)
        pow_shift = cfg.pow_shift
        engage_ratio = cfg.engage_ratio
        release_ratio = cfg.release_ratio
        min_dwell = cfg.min_dwell
        over_limit = (1 << 32) + (1 << (30 - m))
        zi, zq = sec.zi, sec.zq
        ti, tq, t2i, t2q, v1i, v1q = sec.ti, sec.tq, sec.t2i, sec.t2q, sec.v1i, sec.v1q
        ain, aout, en, dwell = sec.ain, sec.aout, sec.en, sec.dwell
        lag = NOTCH_LAG + k
        out = []
        engaged = []
        for j, (xi, xq, b) in enumerate(samples):
            # filter
            ci = (zi + 128) >> 8
            ci = 131071 if ci > 131071 else -131072 if ci < -131072 else ci
            cq = (zq + 128) >> 8
            cq = 131071 if cq > 131071 else -131072 if cq < -131072 else cq
            si = (ti + 128) >> 8
            si = 32767 if si > 32767 else -32768 if si < -32768 else si
            sq = (tq + 128) >> 8
            sq = 32767 if sq > 32767 else -32768 if sq < -32768 else sq
            pi = ci * si - cq * sq
            pq = ci * sq + cq * si
            predi = (pi + 32768) >> 16
            predi = 32767 if predi > 32767 else -32768 if predi < -32768 else predi
            predq = (pq + 32768) >> 16
            predq = 32767 if predq > 32767 else -32768 if predq < -32768 else predq
            if b:
                ui, uq = predi, predq
            else:
                ui, uq = xi, xq
            vi = ui - predi
            vi = 32767 if vi > 32767 else -32768 if vi < -32768 else vi
            vq = uq - predq
            vq = 32767 if vq > 32767 else -32768 if vq < -32768 else vq
            pi = (pi + 128) >> 8
            pq = (pq + 128) >> 8
            if b:
                # unit gain through a blank, so a long one does not let the prediction decay
                scale = unit_scale(ci, cq)
                next_i = (pi * scale + 524288) >> 20
                next_q = (pq * scale + 524288) >> 20
            else:
                next_i = pi + (((ui << 8) - pi) >> m)
                next_q = pq + (((uq << 8) - pq) >> m)
            next_i = 8388607 if next_i > 8388607 else -8388608 if next_i < -8388608 else next_i
            next_q = 8388607 if next_q > 8388607 else -8388608 if next_q < -8388608 else next_q
            if en:
                out.append((vi, vq, b))
            else:
                out.append((ui, uq, b))

            # adaptation, envelopes and engage on non-blanked samples
            if not b:
                gi = v1i * t2i + v1q * t2q
                gq = v1q * t2i - v1i * t2q
                a = -t2i if t2i < 0 else t2i
                c = -t2q if t2q < 0 else t2q
                e = a + (c >> 1) if a >= c else c + (a >> 1)
                a = -v1i if v1i < 0 else v1i
                c = -v1q if v1q < 0 else v1q
                ev = (a + (c >> 1) if a >= c else c + (a >> 1)) >> 2
                if ev > e:
                    e = ev
                s = 2 * (e.bit_length() - 1 if e else 0) + mu
                half = 1 << (s - 1)
                di = ((gi << 24) + half) >> s
                di = 33554431 if di > 33554431 else -33554432 if di < -33554432 else di
                dq = ((gq << 24) + half) >> s
                dq = 33554431 if dq > 33554431 else -33554432 if dq < -33554432 else dq
                if ci * ci + cq * cq > over_limit:
                    di -= zi >> 10
                    dq -= zq >> 10
                zi += di
                zi = 33554431 if zi > 33554431 else -33554432 if zi < -33554432 else zi
                zq += dq
                zq = 33554431 if zq > 33554431 else -33554432 if zq < -33554432 else zq
                a = -ui if ui < 0 else ui
                c = -uq if uq < 0 else uq
                e = a + (c >> 1) if a >= c else c + (a >> 1)
                ain += ((e << 12) - ain) >> pow_shift
                a = -vi if vi < 0 else vi
                c = -vq if vq < 0 else vq
                e = a + (c >> 1) if a >= c else c + (a >> 1)
                aout += ((e << 12) - aout) >> pow_shift
                if not en and not prev_en[j]:
                    dwell = 0
                elif dwell >= min_dwell and not en and (ain << 4) > aout * engage_ratio:
                    en = 1
                    dwell = 0
                    event_count[k] += 1
                    events.append(Event(frame0 + j, self.index, k, True, zi, zq,
                                        frame0 + j - lag + 1 + LATENCY, event_count[k]))
                elif dwell >= min_dwell and en and (ain << 4) < aout * release_ratio:
                    en = 0
                    dwell = 0
                    event_count[k] += 1
                    events.append(Event(frame0 + j, self.index, k, False, zi, zq,
                                        frame0 + j - lag + 1 + LATENCY, event_count[k]))
                elif dwell < 65535:
                    dwell += 1
            t2i, t2q = si, sq
            ti, tq = next_i, next_q
            v1i, v1q = vi, vq
            engaged.append(en)
        sec.zi, sec.zq = zi, zq
        sec.ti, sec.tq, sec.t2i, sec.t2q, sec.v1i, sec.v1q = ti, tq, t2i, t2q, v1i, v1q
        sec.ain, sec.aout, sec.en, sec.dwell = ain, aout, en, dwell
        return out, engaged

    def stage_quant(self, samples, cfg):
        gain = self.gain
        n_samples, n_count = self.gain_samples, self.gain_count
        loop = cfg.gain_loop
        gw = clamp(cfg.gw, 7, 15)
        window = 1 << gw
        target = cfg.target << (gw - 7)
        mag = cfg.mag_threshold
        notch_power = 0
        out_power = 0
        out_i = []
        out_q = []
        gains = []
        if not loop:
            n_samples = n_count = 0
        for yi, yq, b in samples:
            if b:
                oi = oq = 0
            else:
                shift = 25 - (gain >> 4)
                mant = MANTISSA[gain & 15]
                half = 1 << (shift - 1)
                oi = (yi * mant + half) >> shift
                oi = 7 if oi > 7 else -8 if oi < -8 else oi
                oq = (yq * mant + half) >> shift
                oq = 7 if oq > 7 else -8 if oq < -8 else oq
                notch_power += yi * yi + yq * yq
                out_power += oi * oi + oq * oq
                if loop:
                    n_count += (abs(oi) >= mag) + (abs(oq) >= mag)
                    n_samples += 1
                    if n_samples >= window:
                        if 8 * n_count > 9 * target:
                            gain = gain - 1 if gain > 0 else 0
                        elif 8 * n_count < 7 * target:
                            gain = gain + 1 if gain < 255 else 255
                        n_samples = n_count = 0
            out_i.append(oi)
            out_q.append(oq)
            gains.append(gain)
        self.gain, self.gain_samples, self.gain_count = gain, n_samples, n_count
        self.acc_notch_power += notch_power
        self.acc_out_power += out_power
        return out_i, out_q, gains

    def run_chunk(self, xi, xq, cfg, frame0, events, event_count, continuous):
        count = len(xi)

        # The input stage reads the blanker's post counter and the entry stage reads section 0, each as
        # the previous frame left it, so these stages step one frame at a time.
        fed = []
        first_en = []
        prev_en = []
        for j in range(count):
            line = self.line_entry + self.stage_input(xi[j:j + 1], xq[j:j + 1], cfg)
            self.line_entry = line[1:]
            line = self.line_decision + self.stage_entry(line[:1], cfg, frame0 + j, continuous)
            self.line_decision = line[1:]
            line = self.line_notch[0] + self.stage_decision(line, 1, cfg, frame0 + j - DECISION_LAG)
            self.line_notch[0] = line[1:]
            held = self.sections[0].en
            out, en = self.stage_notch(0, line[:1], cfg, frame0 + j, events, event_count, [1])
            fed += out
            first_en += en

            # a new en applies from the next sample, and a disabled section passes 1
            prev_en.append(held if cfg.notch_en & 1 else 1)
        engaged = [first_en]

        # the later sections and the gain stage take the chunk at once
        for k in range(1, NUM_SECTIONS):
            fed = self.line_notch[k] + fed
            self.line_notch[k] = fed[count:]
            prev_en = self.line_prev_en[k] + prev_en
            self.line_prev_en[k] = prev_en[count:]
            held = self.sections[k].en
            fed, en = self.stage_notch(k, fed[:count], cfg, frame0, events, event_count, prev_en[:count])
            engaged.append(en)
            if cfg.notch_en >> k & 1:
                prev_en = ([held] + en)[:count]
            else:
                prev_en = [1] * count
        fed = self.line_quant + fed
        self.line_quant = fed[count:]
        out_i, out_q, gains = self.stage_quant(fed[:count], cfg)
        engaged_mask = (np.asarray(engaged[0], dtype=np.uint8)
                        | np.asarray(engaged[1], dtype=np.uint8) << 1
                        | np.asarray(engaged[2], dtype=np.uint8) << 2)
        return out_i, out_q, gains, engaged_mask

    def latch(self, shift):
        stats = self.acc
        stats.in_power = min(self.acc_in_power >> shift, MASK32)
        stats.notch_power = min(self.acc_notch_power >> (shift + 6), MASK32)
        stats.out_power = min(self.acc_out_power >> (shift - 8), MASK32)
        stats.gain_state = self.gain | self.engaged() << 8
        stats.z = tuple((s.zi, s.zq) for s in self.sections)
        self.clear_stats()
        return stats


@dataclass
class RunResult:
    """Outputs of Block.run for its frames.

    out_i, out_q: int8 arrays [frame, band] of the 4-bit output driven with each frame's output strobe.
    gain, engaged: uint8 arrays [frame, band] of the gain code and engaged-section mask after the frame.
    stats: StatsSet list latched in these frames. events: Event list. continuous: (frame, band) list of
    blanker episodes that tripped at max_run.
    """
    first_frame: int
    out_i: np.ndarray
    out_q: np.ndarray
    gain: np.ndarray
    engaged: np.ndarray
    stats: list
    events: list
    continuous: list


class Block:
    """Frame-level bit-exact model of cph_aj_top.

    Only the bands listed in `bands` are computed, to save time in long runs. The others put out zeros
    and report no statistics.

    Registers are written with write(). A COMMIT or STATS_WINDOW write takes effect at the next frame
    that run() processes, with the values staged by then, so a caller splits its input at the frame
    where each write lands. run(adc_i, adc_q) takes the 12-bit samples of the accepted strobes as int
    arrays [frame, band] and processes one frame per row.
    """

    def __init__(self, bands=(0, 1, 2)):
        self.modeled = tuple(bands)
        self.reset()

    def reset(self):
        self.frame = 0
        self.staged = [dict(BAND_REG_RESETS) for _ in range(NUM_BANDS)]
        self.active = [BandConfig() for _ in range(NUM_BANDS)]
        self.bands = [Band(n) for n in range(NUM_BANDS)]
        self.status = 0
        self.irq_enable = 0
        self.window_reg = 16
        self.window_shift = 16
        self.window_start = 0
        self.blank_frac_threshold = MASK32
        self.stats_seq = 0
        self.stats_index = 0
        self.latched = [BandStats() for _ in range(NUM_BANDS)]
        self.pending_mask = 0
        self.pending_load = 0
        self.pending_window = None
        self.event_count = [[0] * NUM_SECTIONS for _ in range(NUM_BANDS)]
        self.last_event = [[None] * NUM_SECTIONS for _ in range(NUM_BANDS)]
        self.out_index_hi = 0

    # registers

    def configure(self, band, **fields):
        """Write the given fields of a band's staging registers."""
        words = self.staged[band]
        for name, value in fields.items():
            offset, lsb, width, _ = BAND_FIELDS[name]
            words[offset] = (words[offset] & ~(((1 << width) - 1) << lsb)) | (value & ((1 << width) - 1)) << lsb

    def commit(self, mask, load_gain=False):
        """COMMIT write: the masked bands take their staged configuration at the next frame.

        The values taken are those staged when that frame starts, so staging writes after the commit
        and before the frame count. Commits before one frame add up.
        """
        self.write(GLOBAL_REGS["COMMIT"][0], (mask & 7) | int(load_gain) << 4)

    def write(self, addr, data):
        """APB write; returns pslverr."""
        addr &= 0xFFC
        data &= MASK32
        for name, (offset, access, mask, _) in GLOBAL_REGS.items():
            if addr != offset:
                continue
            if access == "ro":
                return True
            if name == "STATUS":
                self.status &= ~data & STATUS_MASK
            elif name == "IRQ_ENABLE":
                self.irq_enable = data & mask
            elif name == "COMMIT":
                self.pending_mask |= data & 7
                if data >> 4 & 1:
                    self.pending_load |= data & 7
            elif name == "STATS_WINDOW":
                self.window_reg = data & mask
                self.pending_window = clamp(self.window_reg, 8, 24)
            elif name == "BLANK_FRAC_THRESHOLD":
                self.blank_frac_threshold = data
            return False
        band, offset = self._band_offset(addr, BAND_BASE)
        if band is not None and offset in BAND_REG_MASKS:
            self.staged[band][offset] = data & BAND_REG_MASKS[offset]
            return False
        return True

    def read(self, addr):
        """APB read of the state after the last frame run; returns (data, pslverr)."""
        addr &= 0xFFC
        for name, (offset, access, _, _) in GLOBAL_REGS.items():
            if addr != offset:
                continue
            if name == "ID":
                return ID_VALUE, False
            if name == "STATUS":
                return self.status, False
            if name == "IRQ_ENABLE":
                return self.irq_enable, False
            if name == "COMMIT":
                return 0, False
            if name == "STATS_WINDOW":
                return self.window_reg, False
            if name == "BLANK_FRAC_THRESHOLD":
                return self.blank_frac_threshold, False
            if name == "OUT_INDEX_LO":
                self.out_index_hi = self.frame >> 32
                return self.frame & MASK32, False
            if name == "OUT_INDEX_HI":
                return self.out_index_hi, False
            if name == "STATS_SEQ":
                return self.stats_seq & MASK32, False
            if name == "STATS_INDEX_LO":
                return self.stats_index & MASK32, False
            if name == "STATS_INDEX_HI":
                return self.stats_index >> 32, False
        band, offset = self._band_offset(addr, BAND_BASE)
        if band is not None:
            if offset in BAND_REG_MASKS:
                return self.staged[band][offset], False
            if offset == BAND_REGS["STATE"]:
                return self.bands[band].engaged() | self.bands[band].gain << 8, False
        band, offset = self._band_offset(addr, STATS_BASE)
        if band is not None:
            words = self.latched[band].words()
            if offset in words:
                return words[offset], False
        if EVENT_BASE <= addr < EVENT_BASE + EVENT_STRIDE * NUM_BANDS * NUM_SECTIONS:
            section, offset = divmod(addr - EVENT_BASE, EVENT_STRIDE)
            words = self.event_words(section // NUM_SECTIONS, section % NUM_SECTIONS)
            if offset in words:
                return words[offset], False
        return 0, True

    def event_words(self, band, section):
        """Event register words of one section after the frames run so far."""
        return event_words(self.last_event[band][section], self.bands[band].sections[section].en)

    @staticmethod
    def _band_offset(addr, base):
        if base <= addr < base + BAND_STRIDE * NUM_BANDS:
            return divmod(addr - base, BAND_STRIDE)
        return None, None

    @property
    def irq(self):
        return bool(self.status & self.irq_enable)

    # frames

    def _apply_pending(self):
        for n in range(NUM_BANDS):
            if self.pending_mask >> n & 1:
                new = BandConfig.from_words(self.staged[n])
                self.bands[n].apply_commit(self.active[n], new, bool(self.pending_load >> n & 1))
                self.active[n] = new
        self.pending_mask = self.pending_load = 0
        if self.pending_window is not None:
            self.window_shift = self.pending_window
            self.window_start = self.frame
            self.pending_window = None
            for band in self.bands:
                band.clear_stats()

    def run(self, adc_i, adc_q):
        """Process one frame per row of adc_i, adc_q ([frame, band], 12-bit); returns a RunResult."""
        adc_i = np.asarray(adc_i, dtype=np.int64).reshape(-1, NUM_BANDS)
        adc_q = np.asarray(adc_q, dtype=np.int64).reshape(-1, NUM_BANDS)
        count = adc_i.shape[0]
        first = self.frame
        out_i = np.zeros((count, NUM_BANDS), dtype=np.int8)
        out_q = np.zeros((count, NUM_BANDS), dtype=np.int8)
        gains = np.zeros((count, NUM_BANDS), dtype=np.uint8)
        engaged = np.zeros((count, NUM_BANDS), dtype=np.uint8)
        stats, events, continuous = [], [], []
        self._apply_pending()
        done = 0
        while done < count:
            window_last = self.window_start + (1 << self.window_shift) - 1
            chunk = min(count - done, window_last - self.frame + 1)
            rows = slice(done, done + chunk)
            for n in self.modeled:
                band = self.bands[n]
                band_events = []
                band_continuous = []
                oi, oq, gn, en = band.run_chunk(adc_i[rows, n].tolist(), adc_q[rows, n].tolist(),
                                                self.active[n], self.frame, band_events,
                                                self.event_count[n], band_continuous)
                out_i[rows, n] = oi
                out_q[rows, n] = oq
                gains[rows, n] = gn
                engaged[rows, n] = en
                for event in band_events:
                    self.last_event[n][event.section] = event
                    self.status |= 1 << (ST_ENGAGE if event.engage else ST_RELEASE)
                events += band_events
                if band_continuous:
                    self.status |= 1 << ST_CONTINUOUS
                continuous += [(f, n) for f in band_continuous]
            self.frame += chunk
            done += chunk
            if self.frame - 1 == window_last:
                stats.append(self._latch(window_last))
        events.sort(key=lambda e: (e.frame, e.band, e.section))
        continuous.sort()
        return RunResult(first, out_i, out_q, gains, engaged, stats, events, continuous)

    def _latch(self, frame):
        self.latched = [band.latch(self.window_shift) for band in self.bands]
        self.stats_seq += 1
        self.stats_index = frame
        self.window_start = frame + 1
        blank_frac = any(s.blanked > self.blank_frac_threshold for s in self.latched)
        self.status |= 1 << ST_STATS_READY
        if blank_frac:
            self.status |= 1 << ST_BLANK_FRAC
        return StatsSet(frame, self.stats_seq & MASK32, frame, list(self.latched), blank_frac)


def event_words(event, engaged):
    """Event register words, by offset, of a section whose last event is `event` (or None)."""
    words = {0x00: engaged, 0x04: 0, 0x08: 0, 0x0C: 0, 0x10: 0}
    if event is not None:
        words[0x00] |= int(event.engage) << 1 | (event.count & 0xFF) << 8
        words[0x04] = event.z_i & MASK32
        words[0x08] = event.z_q & MASK32
        words[0x0C] = event.index & MASK32
        words[0x10] = event.index >> 32
    return words


def pack_output(out_i, out_q):
    """Output port words [frame, band] (I in bits 7:4, Q in bits 3:0)."""
    return ((np.asarray(out_i).astype(np.int64) & 0xF) << 4) | (np.asarray(out_q).astype(np.int64) & 0xF)


# notch shift

def z0_from_register(z):
    """Complex zero from the 26-bit register value (or z_i + 1j z_q as a complex of register values)."""
    z = complex(z)
    return complex(z18(int(z.real)), z18(int(z.imag))) / 2**16


def notch_response(freq_hz, sections, fs=40e6):
    """H(f) of the engaged sections; sections is a list of (z0 complex, m) with z0 = z18 / 2^16."""
    freq_hz = np.asarray(freq_hz, dtype=np.float64)
    step = np.exp(-2j * np.pi * freq_hz / fs)
    response = np.ones_like(step)
    for z0, m in sections:
        r = 1.0 - 2.0 ** -clamp(m, 1, 12)
        response = response * (1.0 - z0 * step) / (1.0 - r * z0 * step)
    return response


def notch_correlation(tau_chips, sections, chip_rate, fs=40e6, points=1 << 14):
    """Filtered correlation R(tau) of a signal with spectrum Tc sinc^2(f Tc) through the sections."""
    tc = 1.0 / chip_rate
    freq = (np.arange(points) + 0.5) / points * fs - fs / 2
    weight = tc * np.sinc(freq * tc) ** 2 * notch_response(freq, sections, fs) * (fs / points)
    tau = np.atleast_1d(np.asarray(tau_chips, dtype=np.float64))
    kernel = np.exp(2j * np.pi * np.outer(tau * tc, freq))
    return (kernel * weight).sum(axis=1)


def notch_shift(sections, chip_rate, spacing=1.0, fs=40e6, points=1 << 14):
    """Code-phase shift tau0 (chips, positive for a delay) and carrier-phase shift theta (radians).

    tau0 is the root nearest zero of |R(tau0 - d/2)|^2 - |R(tau0 + d/2)|^2 for early-late spacing d,
    and theta = arg R(tau0).
    """
    def balance(tau):
        early = notch_correlation(np.asarray(tau) - spacing / 2, sections, chip_rate, fs, points)
        late = notch_correlation(np.asarray(tau) + spacing / 2, sections, chip_rate, fs, points)
        return np.abs(early) ** 2 - np.abs(late) ** 2

    grid = np.linspace(-0.5, 0.5, 101)
    values = balance(grid)
    signs = np.nonzero(np.sign(values[:-1]) != np.sign(values[1:]))[0]
    if signs.size == 0:
        raise ValueError("no early-late balance point within half a chip")
    left = signs[np.argmin(np.abs(grid[signs]))]
    low, high = grid[left], grid[left + 1]
    f_low = values[left]
    for _ in range(50):
        mid = 0.5 * (low + high)
        f_mid = balance(mid)[0]
        if np.sign(f_mid) == np.sign(f_low):
            low, f_low = mid, f_mid
        else:
            high = mid
    tau0 = 0.5 * (low + high)
    theta = float(np.angle(notch_correlation(tau0, sections, chip_rate, fs, points)[0]))
    return tau0, theta
