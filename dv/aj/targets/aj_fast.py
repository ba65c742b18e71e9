import os
import sys
from dataclasses import dataclass

import numpy as np
from numba import njit

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import aj_model as am  # noqa: E402

PAD = am.NOTCH_LAG

# The long C/N0-loss runs need tens of millions of samples, which the reference model takes minutes
# to process. This is a compiled copy of one band of aj_model.Block for one configuration held from
# frame 0. Every case checks it against aj_model.Block on a stretch, so it is never the reference.


@njit(cache=True)
def _sat(x, top):
    if x > top:
        return top
    if x < -top - 1:
        return -top - 1
    return x


@njit(cache=True)
def _env(i, q):
    a = -i if i < 0 else i
    b = -q if q < 0 else q
    return a + (b >> 1) if a >= b else b + (a >> 1)


@njit(cache=True)
def _leading_one(x):
    index = -1
    while x:
        x >>= 1
        index += 1
    return index


@njit(cache=True)
def _unit_scale(zr, zi):
    eps = (np.int64(1) << 32) - (zr * zr + zi * zi)
    eps = max(min(eps, np.int64(1) << 29), -(np.int64(1) << 29))
    e20 = eps >> 12
    e2 = (e20 * e20) >> 20
    e3 = (e2 * e20) >> 20
    return (np.int64(1) << 20) + (eps >> 13) + ((3 * e2) >> 3) + ((5 * e3) >> 4)


@njit(cache=True)
def _hold(p8, scale):
    return _sat((p8 * scale + 524288) >> 20, 8388607)


@njit(cache=True)
def _section_step(state, xi, xq, b, m, mu, pow_shift, engage_ratio, release_ratio, min_dwell, limit):
    zi, zq, ti, tq, t2i, t2q, v1i, v1q, ain, aout, en, dwell = state
    ci = _sat((zi + 128) >> 8, 131071)
    cq = _sat((zq + 128) >> 8, 131071)
    si = _sat((ti + 128) >> 8, 32767)
    sq = _sat((tq + 128) >> 8, 32767)
    pi = ci * si - cq * sq
    pq = ci * sq + cq * si
    predi = _sat((pi + 32768) >> 16, 32767)
    predq = _sat((pq + 32768) >> 16, 32767)
    if b:
        ui = predi
        uq = predq
    else:
        ui = xi
        uq = xq
    vi = _sat(ui - predi, 32767)
    vq = _sat(uq - predq, 32767)
    ri = (pi + 128) >> 8
    rq = (pq + 128) >> 8
    if b:
        scale = _unit_scale(ci, cq)
        next_i, next_q = _hold(ri, scale), _hold(rq, scale)
    else:
        next_i = _sat(ri + (((ui << 8) - ri) >> m), 8388607)
        next_q = _sat(rq + (((uq << 8) - rq) >> m), 8388607)
    if not b:
        gi = v1i * t2i + v1q * t2q
        gq = v1q * t2i - v1i * t2q
        e = max(np.int64(_env(t2i, t2q)), np.int64(_env(v1i, v1q)) >> 2)
        s = 2 * (_leading_one(e) if e else 0) + mu
        half = np.int64(1) << (s - 1)
        di = _sat(((gi << 24) + half) >> s, 33554431)
        dq = _sat(((gq << 24) + half) >> s, 33554431)
        if ci * ci + cq * cq > limit:
            di -= zi >> 10
            dq -= zq >> 10
        zi = _sat(zi + di, 33554431)
        zq = _sat(zq + dq, 33554431)
        ain += ((np.int64(_env(ui, uq)) << 12) - ain) >> pow_shift
        aout += ((np.int64(_env(vi, vq)) << 12) - aout) >> pow_shift
        if dwell >= min_dwell and not en and (ain << 4) > aout * engage_ratio:
            en = 1
            dwell = 0
        elif dwell >= min_dwell and en and (ain << 4) < aout * release_ratio:
            en = 0
            dwell = 0
        elif dwell < 65535:
            dwell += 1
    state[0] = zi
    state[1] = zq
    state[2] = next_i
    state[3] = next_q
    state[4] = si
    state[5] = sq
    state[6] = vi
    state[7] = vq
    state[8] = ain
    state[9] = aout
    state[10] = en
    state[11] = dwell


@njit(cache=True)
def _front(adc_i, adc_q, dc_en, dc_shift, blank_en, fixed, factor, fixed_threshold, clip_blank, max_run, post,
           floor_shift, pre, notch0, m, mu, pow_shift, engage_ratio, release_ratio, min_dwell):
    # Input, blanker and section 0 frame by frame, because the input reads the post counter and the
    # entry reads section 0 as the previous frame left them. Arrays are by sample, led by PAD reset
    # samples: in frame f the input takes sample f, the entry f - 1, the decision f - 10 and section 0
    # f - 11, which are indices f + 11, f + 10, f + 1 and f.
    count = adc_i.size
    xi = np.zeros(count, np.int64)
    xq = np.zeros(count, np.int64)
    clip = np.zeros(count, np.bool_)
    hit = np.zeros(count + am.MAX_PRE + 1, np.bool_)
    started = np.zeros(count, np.bool_)
    reseeded = np.zeros(count, np.bool_)
    floors = np.zeros(count, np.int64)
    blank = np.zeros(count, np.bool_)
    state = np.zeros(12, np.int64)
    limit = (np.int64(1) << 32) + (np.int64(1) << (30 - m))
    d_i = np.int64(0)
    d_q = np.int64(0)
    floor = np.int64(am.FLOOR_FULL_SCALE)
    run = np.int64(0)
    quiet = np.int64(0)
    post_e = np.int64(0)
    hit_last = False
    holdoff = np.int64(0)
    over_last = False
    pred_i = np.int64(0)
    pred_q = np.int64(0)
    p_d = np.int64(0)
    for f in range(count):
        zi = state[0]
        zq = state[1]
        cancel = notch0 and state[10] != 0

        # input
        n = f + PAD
        if n < count:
            a = adc_i[n]
            b = adc_q[n]
            if dc_en:
                xi[n] = _sat(a - ((d_i + 32768) >> 16), 2047)
                xq[n] = _sat(b - ((d_q + 32768) >> 16), 2047)
                if not (blank_en and (hit_last or post_e > 0)):
                    d_i += ((a << 16) - d_i) >> dc_shift
                    d_q += ((b << 16) - d_q) >> dc_shift
            else:
                xi[n] = a
                xq[n] = b
            clip[n] = a == -2048 or a == 2047 or b == -2048 or b == 2047

        # blanker entry
        n = f + PAD - 1
        if blank_en and n < count:
            ci = _sat((zi + 128) >> 8, 131071)
            cq = _sat((zq + 128) >> 8, 131071)
            si = _sat((pred_i + 128) >> 8, 32767)
            sq = _sat((pred_q + 128) >> 8, 32767)
            pi = ci * si - cq * sq
            pq = ci * sq + cq * si
            predi = _sat((pi + 32768) >> 16, 32767)
            predq = _sat((pq + 32768) >> 16, 32767)
            x3i = xi[n] << 3
            x3q = xq[n] << 3
            if cancel:
                e = (np.int64(_env(_sat(x3i - predi, 32767), _sat(x3q - predq, 32767))) + 4) >> 3
                if e > 4095:
                    e = 4095
            else:
                e = np.int64(_env(xi[n], xq[n]))
            floors[n] = floor
            if fixed:
                over_now = e > fixed_threshold
                strong = e > (fixed_threshold << 1)
                over = over_now
            else:
                over_now = (e << 12) > floor * factor
                strong = (e << 11) > floor * factor
                over = over_now and over_last
            over_last = over_now
            clipped = clip_blank and clip[n]
            raw = over or clipped
            if raw or post_e > 0:
                quiet = 0
            elif quiet < am.EPISODE_QUIET:
                quiet += 1
            if (run == 0 and not raw) or quiet == am.EPISODE_QUIET:
                run_next = np.int64(0)
            elif run == max_run:
                run_next = max_run
            else:
                run_next = min(run + 1, max_run if raw else max_run - 1)
            h = raw and run_next < max_run
            trip = raw and run == max_run - 1
            frozen = h or post_e > 0
            post_e = post if h else (post_e - 1 if post_e > 0 else 0)
            if trip:
                floor = e << 8
                reseeded[n] = True
            elif not fixed and not frozen:
                floor += ((e << 8) - floor) >> floor_shift
            if h and (strong or clipped):
                if holdoff == 0:
                    started[n] = True
                holdoff = am.PULSE_HOLDOFF
            elif holdoff:
                holdoff -= 1
            run = run_next
            hit_last = h
            hit[n] = h
            ri = (pi + 128) >> 8
            rq = (pq + 128) >> 8
            if trip:
                pred_i = _sat(x3i << 8, 8388607)
                pred_q = _sat(x3q << 8, 8388607)
            elif h:
                scale = _unit_scale(ci, cq)
                pred_i, pred_q = _hold(ri, scale), _hold(rq, scale)
            else:
                pred_i = _sat(ri + (((x3i << 8) - ri) >> m), 8388607)
                pred_q = _sat(rq + (((x3q << 8) - rq) >> m), 8388607)
        elif n < count:
            floors[n] = floor

        # blanker decision
        n = f + 1
        if n < count:
            b = p_d > 0
            for j in range(n, n + pre + 1):
                if hit[j]:
                    b = True
            blank[n] = b and n >= PAD
            p_d = post if hit[n] else (p_d - 1 if p_d > 0 else 0)

        # section 0, for its zero and engage state only
        if notch0:
            _section_step(state, xi[f] << 3, xq[f] << 3, blank[f], m, mu, pow_shift, engage_ratio, release_ratio,
                          min_dwell, limit)
    return xi, xq, hit[:count], started, reseeded, floors, blank


@njit(cache=True)
def _notch(xi, xq, blank, prev_en, m, mu, pow_shift, engage_ratio, release_ratio, min_dwell, zero_log):
    count = xi.size
    out_i = np.zeros(count, np.int64)
    out_q = np.zeros(count, np.int64)
    engaged = np.zeros(count, np.bool_)
    applied = np.zeros(count, np.bool_)
    events = []
    limit = (np.int64(1) << 32) + (np.int64(1) << (30 - m))
    zi = np.int64(0)
    zq = np.int64(0)
    ti = np.int64(0)
    tq = np.int64(0)
    t2i = np.int64(0)
    t2q = np.int64(0)
    v1i = np.int64(0)
    v1q = np.int64(0)
    ain = np.int64(0)
    aout = np.int64(0)
    en = False
    dwell = np.int64(0)
    for n in range(count):
        # predictor and prediction error
        ci = _sat((zi + 128) >> 8, 131071)
        cq = _sat((zq + 128) >> 8, 131071)
        si = _sat((ti + 128) >> 8, 32767)
        sq = _sat((tq + 128) >> 8, 32767)
        pi = ci * si - cq * sq
        pq = ci * sq + cq * si
        predi = _sat((pi + 32768) >> 16, 32767)
        predq = _sat((pq + 32768) >> 16, 32767)
        b = blank[n]
        if b:
            ui = predi
            uq = predq
        else:
            ui = xi[n]
            uq = xq[n]
        vi = _sat(ui - predi, 32767)
        vq = _sat(uq - predq, 32767)
        ri = (pi + 128) >> 8
        rq = (pq + 128) >> 8
        if b:
            scale = _unit_scale(ci, cq)
            next_i, next_q = _hold(ri, scale), _hold(rq, scale)
        else:
            next_i = _sat(ri + (((ui << 8) - ri) >> m), 8388607)
            next_q = _sat(rq + (((uq << 8) - rq) >> m), 8388607)
        applied[n] = en
        if en:
            out_i[n] = vi
            out_q[n] = vq
        else:
            out_i[n] = ui
            out_q[n] = uq

        # adaptation, envelopes and engage
        if not b:
            gi = v1i * t2i + v1q * t2q
            gq = v1q * t2i - v1i * t2q
            e = max(np.int64(_env(t2i, t2q)), np.int64(_env(v1i, v1q)) >> 2)
            s = 2 * (_leading_one(e) if e else 0) + mu
            half = np.int64(1) << (s - 1)
            di = _sat(((gi << 24) + half) >> s, 33554431)
            dq = _sat(((gq << 24) + half) >> s, 33554431)
            if ci * ci + cq * cq > limit:
                di -= zi >> 10
                dq -= zq >> 10
            zi = _sat(zi + di, 33554431)
            zq = _sat(zq + dq, 33554431)
            ain += ((np.int64(_env(ui, uq)) << 12) - ain) >> pow_shift
            aout += ((np.int64(_env(vi, vq)) << 12) - aout) >> pow_shift
            if not en and not prev_en[n]:
                dwell = 0
            elif dwell >= min_dwell and not en and (ain << 4) > aout * engage_ratio:
                en = True
                dwell = 0
                events.append((n, 1, zi, zq))
            elif dwell >= min_dwell and en and (ain << 4) < aout * release_ratio:
                en = False
                dwell = 0
                events.append((n, 0, zi, zq))
            elif dwell < 65535:
                dwell += 1
        t2i = si
        t2q = sq
        ti = next_i
        tq = next_q
        v1i = vi
        v1q = vq
        engaged[n] = en
        if zero_log > 0 and n % zero_log == zero_log - 1:
            events.append((n, 2, zi, zq))
    return out_i, out_q, engaged, applied, events


@njit(cache=True)
def _quant(yi, yq, blank, gain, loop, gw, target, mag):
    count = yi.size
    out_i = np.zeros(count, np.int8)
    out_q = np.zeros(count, np.int8)
    gains = np.zeros(count, np.uint8)
    window = 1 << gw
    goal = target << (gw - 7)
    samples = 0
    hits = 0
    mantissa = np.array(am.MANTISSA, np.int64)
    for n in range(count):
        if not blank[n]:
            shift = 25 - (gain >> 4)
            mant = mantissa[gain & 15]
            half = np.int64(1) << (shift - 1)
            oi = _sat((yi[n] * mant + half) >> shift, 7)
            oq = _sat((yq[n] * mant + half) >> shift, 7)
            out_i[n] = oi
            out_q[n] = oq
            if loop:
                hits += (abs(oi) >= mag) + (abs(oq) >= mag)
                samples += 1
                if samples >= window:
                    if 8 * hits > 9 * goal:
                        gain = gain - 1 if gain > 0 else 0
                    elif 8 * hits < 7 * goal:
                        gain = gain + 1 if gain < 255 else 255
                    samples = 0
                    hits = 0
        gains[n] = gain
    return out_i, out_q, gains


def _delayed(values, lag, count, fill=0):
    """The stream a stage sees: lag reset samples, then its producer's output, cut to count."""
    out = np.full(count, fill, dtype=values.dtype)
    take = max(0, min(count - lag, values.size))
    out[lag:lag + take] = values[:take]
    return out


@dataclass
class BandRun:
    """Per-frame results of one band; index f is frame f, as in aj_model.RunResult.

    out_i, out_q: output of each frame's strobe. gain, engaged: after the frame. notch_i, notch_q and
    notch_blank: section 2 output and blank flag that the gain stage takes in the frame. blank: the
    decision stage's flag in the frame. hit, pulse and floor: the entry stage's hit, pulse start and
    the floor it compared against in the frame. continuous: frames of an episode's trip at max_run.
    events: (frame, section, engage, z_i, z_q). zeros: (frame, section, z_i, z_q) every zero_log frames.
    """
    out_i: np.ndarray
    out_q: np.ndarray
    gain: np.ndarray
    engaged: np.ndarray
    notch_i: np.ndarray
    notch_q: np.ndarray
    notch_blank: np.ndarray
    blank: np.ndarray
    hit: np.ndarray
    pulse: np.ndarray
    floor: np.ndarray
    continuous: np.ndarray
    events: list
    zeros: list


def run_band(adc_i, adc_q, cfg, gain=am.RESET_GAIN, zero_log=0):
    """One band from reset with the configuration cfg (aj_model.BandConfig) active from frame 0."""
    adc_i = np.ascontiguousarray(adc_i, dtype=np.int64)
    adc_q = np.ascontiguousarray(adc_q, dtype=np.int64)
    count = adc_i.size

    # input, blanker and section 0 by sample, then on frame indices as the later stages take them
    pad = np.zeros(PAD, np.int64)
    m = am.clamp(cfg.m, 1, 12)
    mu = am.clamp(cfg.mu_shift, 1, 15)
    front = _front(np.concatenate([pad, adc_i]), np.concatenate([pad, adc_q]), bool(cfg.dc_en),
                   am.clamp(cfg.dc_shift, 8, 24), bool(cfg.blank_en), bool(cfg.fixed_mode), cfg.factor,
                   cfg.fixed_threshold, bool(cfg.clip_blank), am.clamp(cfg.max_run, 2, 65535), cfg.post,
                   cfg.floor_shift, am.clamp(cfg.pre, 0, am.MAX_PRE), bool(cfg.notch_en & 1), m, mu, cfg.pow_shift,
                   cfg.engage_ratio, cfg.release_ratio, cfg.min_dwell)
    xi, xq, hit, pulse, reseeded, floor, blank = [a[PAD:] for a in front]
    hit = _delayed(hit, am.ENTRY_LAG, count, False)
    pulse = _delayed(pulse, am.ENTRY_LAG, count, False)
    floor = _delayed(floor, am.ENTRY_LAG, count, am.FLOOR_FULL_SCALE)
    reseeded = _delayed(reseeded, am.ENTRY_LAG, count, False)
    blank = _delayed(blank, am.DECISION_LAG, count, False)
    si = _delayed(xi, am.DECISION_LAG, count) << 3
    sq = _delayed(xq, am.DECISION_LAG, count) << 3

    # notch cascade, each section taking the engage state that the one before applied to the sample
    events = []
    zeros = []
    engaged = np.zeros(count, np.uint8)
    behind = np.ones(count, np.bool_)
    for k in range(am.NUM_SECTIONS):
        si = _delayed(si, 1, count)
        sq = _delayed(sq, 1, count)
        blank_k = _delayed(blank, 1 + k, count, False)
        prev_en = _delayed(behind, 1, count, k == 0)
        behind = np.ones(count, np.bool_)
        if cfg.notch_en >> k & 1:
            si, sq, en, behind, found = _notch(si, sq, blank_k, prev_en, am.clamp(cfg.m, 1, 12),
                                               am.clamp(cfg.mu_shift, 1, 15), cfg.pow_shift, cfg.engage_ratio,
                                               cfg.release_ratio, cfg.min_dwell, zero_log)
            engaged |= en.astype(np.uint8) << k
            for frame, kind, zi, zq in found:
                if kind == 2:
                    zeros.append((frame, k, zi, zq))
                else:
                    events.append((frame, k, bool(kind), zi, zq))

    # gain
    lag = am.QUANT_LAG - am.NOTCH_LAG - am.NUM_SECTIONS + 1
    yi = _delayed(si, lag, count)
    yq = _delayed(sq, lag, count)
    yb = _delayed(blank, am.NUM_SECTIONS + lag, count, False)
    out_i, out_q, gains = _quant(yi, yq, yb, int(gain), bool(cfg.gain_loop), am.clamp(cfg.gw, 7, 15),
                                 cfg.target, cfg.mag_threshold)
    events.sort()
    return BandRun(out_i, out_q, gains, engaged, yi, yq, yb, blank, hit, pulse, floor, np.nonzero(reseeded)[0],
                   events, zeros)
