import galois
import numpy as np
import pytest

import cph_acq

from cph_chan import (COS_TABLE, MASK32, SIN_TABLE, ChanConfig, ChannelModel, Update,
                      coh_boundary, signed32, signed64)
from cph_codes import (CA_FIRST_CHIPS_OCTAL, CA_G2_DELAY, G1_TAPS, G2_TAPS, L2C_TAPS,
                       L2CL_PRN1_END, L2CL_PRN1_INIT, L2CM_PRN1_END, L2CM_PRN1_INIT, L5_XB,
                       SEC_PERIOD, SIG_CA, SIG_L2C, SIG_L5, XA_TAPS, XB_TAPS, bits_to_octal,
                       ca_g2_init, ca_period, ca_phase_select_chips, fibonacci_chips,
                       fibonacci_step, l2c_chips, l2c_icd_chips, l2c_step, l5_period,
                       stages_to_word, xb_state_after)
from cph_synth import code_fcw, random_samples, synthesize, Satellite

GF2 = galois.GF(2)


def poly_from_stages(stages):
    degree = max(stages)
    coeffs = [0] * (degree + 1)
    coeffs[0] = 1
    for stage in stages:
        coeffs[stage] = 1
    return galois.Poly(coeffs[::-1], field=GF2)


# code generators against galois

@pytest.mark.parametrize("taps,stages", [(G1_TAPS, 10), (G2_TAPS, 10), (XA_TAPS, 13), (XB_TAPS, 13)])
def test_fibonacci_connection_polynomial(taps, stages):
    chips = fibonacci_chips((1 << stages) - 1, taps, stages, 4 * stages)
    found = galois.berlekamp_massey(GF2(chips.astype(int)), output="connection")
    assert found == poly_from_stages(taps)


def test_fibonacci_whole_period_from_galois():
    for taps, stages in ((G1_TAPS, 10), (G2_TAPS, 10), (XA_TAPS, 13), (XB_TAPS, 13)):
        period = (1 << stages) - 1
        chips = fibonacci_chips((1 << stages) - 1, taps, stages, period + 2 * stages)
        lfsr = galois.berlekamp_massey(GF2(chips[: 2 * stages].astype(int)), output="fibonacci")
        expected = np.asarray(lfsr.step(period + 2 * stages)).astype(np.uint8)
        assert np.array_equal(expected, chips)
        assert poly_from_stages(taps).is_primitive()


def test_l2c_characteristic_polynomial():
    chips = l2c_chips(0x1234567, 120)
    found = galois.berlekamp_massey(GF2(chips.astype(int)), output="characteristic")
    assert found == poly_from_stages(L2C_TAPS + (27,))
    assert found.is_primitive()


def test_l2c_against_galois_lfsr():
    chips = l2c_chips(0o742417664, 20000)
    lfsr = galois.berlekamp_massey(GF2(chips[:54].astype(int)), output="galois")
    expected = np.asarray(lfsr.step(20000)).astype(np.uint8)
    assert np.array_equal(expected, chips)


def test_l2c_register_by_taps():
    state = 0x5A5A5A5
    for _ in range(500):
        out, nxt = l2c_step(state)
        stage = lambda word, k: (word >> (k - 1)) & 1
        assert out == stage(state, 27)
        assert stage(nxt, 1) == out
        for k in range(1, 27):
            expected = stage(state, k) ^ (out if k in L2C_TAPS else 0)
            assert stage(nxt, k + 1) == expected
        state = nxt


# published values

def test_ca_first_chips_published():
    for prn, octal in CA_FIRST_CHIPS_OCTAL.items():
        chips = ca_period(0x3FF, ca_g2_init(CA_G2_DELAY[prn]), 1023)
        assert bits_to_octal(chips[:10]) == octal, prn


def test_ca_delay_matches_phase_selector():
    for prn in CA_G2_DELAY:
        chips = ca_period(0x3FF, ca_g2_init(CA_G2_DELAY[prn]), 1023)
        assert np.array_equal(chips, ca_phase_select_chips(prn))


def test_ca_balance():
    # a Gold code of the C/A family has 512 ones
    for prn in (1, 7, 19, 32):
        assert int(ca_period(0x3FF, ca_g2_init(CA_G2_DELAY[prn]), 1023).sum()) == 512


def test_l5_xb_states_published():
    for (prn, component), (advance, stages) in L5_XB.items():
        assert xb_state_after(advance) == stages_to_word(stages), (prn, component)


def test_l5_short_cycle_and_reload():
    xa = fibonacci_chips(0x1FFF, XA_TAPS, 13, 8190)
    xbi = fibonacci_chips(stages_to_word(L5_XB[(1, "I5")][1]), XB_TAPS, 13, 10230)
    data, pilot = l5_period(0x1FFF, stages_to_word(L5_XB[(1, "I5")][1]),
                            stages_to_word(L5_XB[(1, "Q5")][1]), 10230, 8190)
    assert np.array_equal(data[:8190], xa ^ xbi[:8190])
    assert np.array_equal(data[8190:], xa[:2040] ^ xbi[8190:])
    assert not np.array_equal(data, pilot)


def test_l2c_published_states_reachable():
    # the published register reaches the published end states
    _, end = l2c_icd_chips(L2CM_PRN1_INIT, 10229)
    assert end == L2CM_PRN1_END
    _, end = l2c_icd_chips(L2CL_PRN1_INIT, 767249)
    assert end == L2CL_PRN1_END


def test_l2c_convention_matches_published_code():
    published, _ = l2c_icd_chips(L2CM_PRN1_INIT, 120)
    mine = l2c_chips(0x1234567, 120)
    published_poly = galois.berlekamp_massey(GF2(published.astype(int)), output="connection")
    mine_poly = galois.berlekamp_massey(GF2(mine.astype(int)), output="connection")
    assert published_poly == mine_poly


# literal per-sample reference of one channel

class ScalarGenerator:
    def __init__(self, cfg):
        self.cfg = cfg
        self.reload_all()
        self.index = 0

    def reload_all(self):
        cfg = self.cfg
        self.reg = [cfg.code0, cfg.code1, cfg.code2]
        self.count = [0, 0, 0]

    def produce(self):
        """Primary chips of the next chip index: (data, data_en, pilot, pilot_en)."""
        cfg = self.cfg
        m = self.index
        self.index += 1
        if cfg.sig == SIG_CA:
            out1, self.reg[0] = fibonacci_step(self.reg[0], G1_TAPS, 10)
            out2, self.reg[1] = fibonacci_step(self.reg[1], G2_TAPS, 10)
            self.count[0] += 1
            if self.count[0] == cfg.code_len:
                self.reload_all()
            return out1 ^ out2, 1, 0, 0
        if cfg.sig == SIG_L5:
            xa, self.reg[0] = fibonacci_step(self.reg[0], XA_TAPS, 13)
            xbi, self.reg[1] = fibonacci_step(self.reg[1], XB_TAPS, 13)
            xbq, self.reg[2] = fibonacci_step(self.reg[2], XB_TAPS, 13)
            self.count[1] += 1
            if self.count[1] == cfg.code_len:
                self.reload_all()
            elif self.count[1] == cfg.short_len:
                self.reg[0] = cfg.code0
            return xa ^ xbi, 1, xa ^ xbq, 1
        if m % 2 == 0:
            out, self.reg[0] = l2c_step(self.reg[0])
            self.count[0] += 1
            if self.count[0] == cfg.short_len:
                self.reg[0] = cfg.code0
                self.count[0] = 0
            return out, 1, 0, 0
        out, self.reg[1] = l2c_step(self.reg[1])
        self.count[1] += 1
        if self.count[1] == cfg.code_len:
            self.reg[1] = cfg.code1
            self.count[1] = 0
        return 0, 0, out, 1


def scalar_run(cfg, start, samples_i, samples_q, posts, tics=()):
    epoch_len = 1023 if cfg.sig == SIG_L2C else cfg.code_len
    gen = ScalarGenerator(cfg)
    zero = (0, 0, 0, 0)
    # history entries: (primary chips, epoch the chip belongs to)
    prev, cur, nxt = None, (gen.produce(), 0), None
    nxt = (gen.produce(), 1 // epoch_len)
    chip = 0
    frac = 0
    phase = 0
    outstanding = 0
    carr = signed32(cfg.carr_fcw)
    code = cfg.code_fcw
    coh = 0
    sec = 0
    sums = [[0, 0] for _ in range(6)]
    dumps = []
    snaps = []
    stepped_into_epoch = False
    first = True
    slewed = False
    pending = None
    posts = sorted(posts, key=lambda item: item[0])
    post_index = 0
    for n in range(start, samples_i.shape[0]):
        while post_index < len(posts) and posts[post_index][0] <= n:
            pending = posts[post_index][1]
            post_index += 1
        add_frac = 0
        if stepped_into_epoch:
            sec = (sec + 1) % SEC_PERIOD
            if coh_boundary(coh, sec):
                record = {"sample": n, "epoch": chip // epoch_len, "sums": [list(s) for s in sums],
                          "first": first, "slew": slewed, "applied": pending is not None}
                sums = [[0, 0] for _ in range(6)]
                first = False
                slewed = False
                if pending is not None:
                    carr = signed32(pending.carr_fcw)
                    code = pending.code_fcw
                    if pending.coh is not None:
                        coh = pending.coh
                    if pending.sec is not None:
                        sec = pending.sec
                    add_frac = pending.slew_frac
                    outstanding += pending.slew_chips
                    pending = None
                record["carr_next"] = carr & MASK32
                record["code_next"] = code
                dumps.append(record)

        # replicas
        half = cfg.half_spacing
        use_next = frac + half >= (1 << 32)
        use_prev = frac < half

        def value(entry, entry_sec):
            if entry is None:
                return 0, 0
            (data, data_en, pilot, pilot_en), _ = entry
            nd = (cfg.nh_data >> entry_sec) & 1
            npl = (cfg.nh_pilot >> entry_sec) & 1
            return (1 - 2 * (data ^ nd)) * data_en, (1 - 2 * (pilot ^ npl)) * pilot_en

        early_sec = (sec + 1) % SEC_PERIOD if use_next and (chip + 1) % epoch_len == 0 else sec
        late_sec = (sec - 1) % SEC_PERIOD if use_prev and chip % epoch_len == 0 else sec
        early = value(nxt if use_next else cur, early_sec)
        prompt = value(cur, sec)
        late = value(prev if use_prev else cur, late_sec)
        sector = (phase & MASK32) >> 29
        i = int(samples_i[n, cfg.band])
        q = int(samples_q[n, cfg.band])
        wi = i * int(COS_TABLE[sector]) + q * int(SIN_TABLE[sector])
        wq = q * int(COS_TABLE[sector]) - i * int(SIN_TABLE[sector])
        for k, rep in enumerate((early[0], prompt[0], late[0], early[1], prompt[1], late[1])):
            sums[k][0] = signed32(sums[k][0] + rep * wi)
            sums[k][1] = signed32(sums[k][1] + rep * wq)

        # nco advance and slew
        added = frac + add_frac
        outstanding += added >> 32
        advanced = (added & MASK32) + code
        carry = advanced >> 32
        if outstanding != 0:
            slewed = True
        if n in tics:
            full = signed64(phase)
            snaps.append({"sample": n, "chip": chip, "frac": frac, "epoch": chip // epoch_len,
                          "cycles": signed32(full >> 32), "phase": full & MASK32,
                          "slewing": outstanding != 0})
        if outstanding > 0 and not carry:
            step = 1
            outstanding -= 1
        elif outstanding < 0 and carry:
            step = 0
            outstanding += 1
        else:
            step = carry
        frac = advanced & MASK32
        phase = signed64(phase + carr)
        stepped_into_epoch = False
        if step:
            chip += 1
            prev, cur = cur, nxt
            nxt = (gen.produce(), (chip + 1) // epoch_len)
            stepped_into_epoch = chip % epoch_len == 0
    return dumps, snaps


def run_both(cfg, posts, count, seed, start=3, tics=()):
    samples_i, samples_q = random_samples(count, seed)
    model = ChannelModel(cfg, start)
    result = model.run(samples_i, samples_q, posts=posts, tics=tics)
    dumps, snaps = scalar_run(cfg, start, samples_i, samples_q, posts, tics)
    assert len(result.dumps) == len(dumps)
    for mine, ref in zip(result.dumps, dumps):
        assert mine.sample == ref["sample"]
        assert mine.epoch == ref["epoch"]
        assert mine.sums == ref["sums"], (mine.sample, mine.sums, ref["sums"])
        assert mine.first == ref["first"]
        assert mine.slew == ref["slew"]
        assert mine.applied == ref["applied"]
        assert mine.code_fcw_next == ref["code_next"]
        assert mine.carr_fcw_next == ref["carr_next"]
    assert len(result.snaps) == len(snaps)
    for mine, ref in zip(result.snaps, snaps):
        assert (mine.sample, mine.code_frac, mine.epoch, mine.carr_cycles, mine.carr_phase,
                mine.slewing) == (ref["sample"], ref["frac"], ref["epoch"], ref["cycles"],
                                  ref["phase"], ref["slewing"])
    return result


FAST = 0x7333_3333   # 0.45 chip per sample


def test_channel_ca_plain():
    cfg = ChanConfig(SIG_CA, 0, 0x3FF, ca_g2_init(5), code_len=1023, carr_fcw=0x0123_4567,
                     code_fcw=FAST, half_spacing=0x4000_0000)
    result = run_both(cfg, [], 9000, seed=1, tics=(100, 2277, 4550))
    assert len(result.dumps) >= 3


def test_channel_ca_slews_and_updates():
    cfg = ChanConfig(SIG_CA, 1, 0x3FF, ca_g2_init(140), code_len=1023, carr_fcw=-0x0200_0000,
                     code_fcw=FAST, half_spacing=0x1999_999A)
    posts = [
        (10, Update(0x0100_0000, FAST + 5, slew_chips=3, slew_frac=0xFFFF_FFF0)),
        (2400, Update(0x0100_0000, FAST - 9, slew_chips=-5, slew_frac=0x8000_0000)),
        (2600, Update(0x0300_0000, FAST, slew_chips=-2, slew_frac=0xFFFF_FFFF)),
        (7000, Update(0x0300_0000, FAST, coh=1)),
    ]
    result = run_both(cfg, posts, 16000, seed=2, tics=(2274, 2275, 4600, 9100))
    assert result.replaced == 1
    assert any(d.slew for d in result.dumps)


def test_channel_l5_short_cycle_nh():
    cfg = ChanConfig(SIG_L5, 2, 0x1FFF, stages_to_word("0101011100100"), stages_to_word("1001011001100"),
                     code_len=300, short_len=200, nh_data=0b0000110101 * 1025 & 0xFFFFF,
                     nh_pilot=0x5C9A3, carr_fcw=0x0777_0000, code_fcw=0xC000_0000,
                     half_spacing=0x2000_0000)
    posts = [(500, Update(0x0777_0000, 0xC000_0100, slew_chips=150, slew_frac=0x4000_0000, sec=7)),
             (1500, Update(0x0777_0000, 0xC000_0100, slew_chips=-120, slew_frac=0xC000_0000, coh=2))]
    run_both(cfg, posts, 6000, seed=3, tics=(401, 800, 3999))


def test_channel_l2c_wraps():
    cfg = ChanConfig(SIG_L2C, 1, 0x2345678, 0x7654321, code_len=77, short_len=50,
                     nh_data=0, nh_pilot=0, carr_fcw=-0x0456_0000, code_fcw=0xE000_0000,
                     half_spacing=0x8000_0000)
    posts = [(700, Update(-0x0456_0000, 0xE000_0000, slew_chips=-700, slew_frac=0xFFFF_FF00)),
             (3000, Update(-0x0456_0000, 0xE100_0000, slew_chips=333, slew_frac=0x0000_0100))]
    run_both(cfg, posts, 7000, seed=4, tics=(1170, 2340))


def test_channel_random_configs():
    rng = np.random.default_rng(11)
    for trial in range(6):
        sig = int(rng.integers(0, 3))
        fcw = int(rng.integers(0x4000_0000, 0xF000_0000))
        if sig == SIG_CA:
            cfg = ChanConfig(sig, int(rng.integers(0, 3)), 0x3FF, ca_g2_init(int(rng.integers(1, 1000))),
                             code_len=int(rng.integers(100, 1024)))
        elif sig == SIG_L5:
            cfg = ChanConfig(sig, 2, int(rng.integers(1, 0x2000)), int(rng.integers(1, 0x2000)),
                             int(rng.integers(1, 0x2000)), code_len=int(rng.integers(200, 400)),
                             short_len=int(rng.integers(120, 200)),
                             nh_data=int(rng.integers(0, 1 << 20)), nh_pilot=int(rng.integers(0, 1 << 20)))
        else:
            cfg = ChanConfig(sig, 1, int(rng.integers(1, 1 << 27)), int(rng.integers(1, 1 << 27)),
                             code_len=int(rng.integers(5, 300)), short_len=int(rng.integers(5, 300)))
        cfg.carr_fcw = int(rng.integers(-(1 << 31), 1 << 31))
        cfg.code_fcw = fcw
        cfg.half_spacing = int(rng.integers(0x0CCC_CCCD, 0x8000_0001))
        posts = []
        for _ in range(4):
            posts.append((int(rng.integers(10, 6000)),
                          Update(int(rng.integers(-(1 << 31), 1 << 31)), fcw + int(rng.integers(-99, 99)),
                                 slew_chips=int(rng.integers(-300, 300)),
                                 slew_frac=int(rng.integers(0, 1 << 32)),
                                 coh=int(rng.integers(0, 3)) if rng.random() < 0.3 else None,
                                 sec=int(rng.integers(0, 20)) if rng.random() < 0.3 else None)))
        run_both(cfg, posts, 9000, seed=100 + trial, start=int(rng.integers(0, 50)),
                 tics=tuple(int(t) for t in rng.integers(60, 9000, size=4)))


# synthesizer

def test_synth_correlates():
    g2 = ca_g2_init(CA_G2_DELAY[3])
    sat = Satellite(SIG_CA, 0, 0x3FF, g2, delay_chips=0.0, doppler_hz=0.0, cn0_dbhz=60.0, seed=5)
    samples_i, samples_q = synthesize([sat], 40000 * 3, seed=9)
    cfg = ChanConfig(SIG_CA, 0, 0x3FF, g2, code_fcw=code_fcw(SIG_CA, 0), half_spacing=0x8000_0000)
    result = ChannelModel(cfg, 0).run(samples_i, samples_q)
    prompt = [abs(d.sums[1][0]) + abs(d.sums[1][1]) for d in result.dumps]
    early = [abs(d.sums[0][0]) + abs(d.sums[0][1]) for d in result.dumps]
    assert len(result.dumps) == 2
    for p, e in zip(prompt, early):
        assert p > 1.5 * e > 0


# acquisition search

def test_acq_replica_and_decimation():
    code = cph_acq.replica(ca_g2_init(CA_G2_DELAY[1]))
    chips = ca_period(0x3FF, ca_g2_init(CA_G2_DELAY[1]), 1023)
    assert code.shape == (4000,)
    assert np.array_equal(code[[0, 3, 4, 3999]], 1 - 2 * chips[[0, 0, 1, 1022]].astype(np.int64))
    raw = np.full(cph_acq.CAPTURE_SAMPLES + 10, 7, dtype=np.int8)
    raw[:10] = -8
    snap_i, _ = cph_acq.decimate(raw, raw, 0, 1)
    assert snap_i[0] == -8 and snap_i[1] == 7
    snap_i, _ = cph_acq.decimate(raw, raw, 0, 4)
    assert snap_i[0] == -5 and snap_i[1] == 4


def test_acq_cells_against_direct_sum():
    rng = np.random.default_rng(3)
    snap_i = rng.integers(-8, 8, cph_acq.SNAPSHOT_SAMPLES).astype(np.int64)
    snap_q = rng.integers(-8, 8, cph_acq.SNAPSHOT_SAMPLES).astype(np.int64)
    code = cph_acq.replica(ca_g2_init(CA_G2_DELAY[9]))
    fcw = 0x1234_5678
    cells = cph_acq.doppler_cells(snap_i, snap_q, code, fcw, 1, 2)
    n = np.arange(16_000, dtype=np.int64)
    sector = ((n * fcw) & MASK32) >> 29
    wiped_i = snap_i * COS_TABLE[sector] + snap_q * SIN_TABLE[sector]
    wiped_q = snap_q * COS_TABLE[sector] - snap_i * SIN_TABLE[sector]
    for code_bin in (0, 1, 777, 3999):
        total = 0
        for interval in range(2):
            part = slice(8000 * interval, 8000 * (interval + 1))
            rep = code[(n[part] - code_bin) % 4000]
            sum_i = int(np.dot(wiped_i[part], rep))
            sum_q = int(np.dot(wiped_q[part], rep))
            total += (sum_i * sum_i + sum_q * sum_q) >> 6
        assert cells[code_bin] == total


def test_acq_tracker_ties_and_wrap():
    cells = np.zeros(4000, dtype=np.int64)
    cells[[7, 10, 12]] = [9, 10, 11]
    assert cph_acq.track(cells)[:4] == (12, 11, 7, 9)
    cells[:] = 5
    cells[[3998, 2, 5]] = [50, 40, 40]
    assert cph_acq.track(cells)[:4] == (3998, 50, 5, 40)
    cells[:] = 1
    assert cph_acq.track(cells) == (0, 1, 5, 1, 1)
