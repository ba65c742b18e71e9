import os
import random
from collections import deque

import cocotb
import galois
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import code_model as cm

NUM_SLOTS = 9
MASK32 = (1 << 32) - 1
SPACING_MIN = 0x0CCCCCCD
SPACING_MAX = 0x80000000

REQ_FIELDS = (
    ("valid", 1), ("slot", 4), ("init", 1), ("step", 1), ("early_next", 1), ("late_prev", 1),
    ("sec_load", 1), ("sec_phase", 5),
)
CFG_FIELDS = (
    ("enable", 1), ("sig", 2), ("band", 2), ("rec_en", 1), ("code0", 27), ("code1", 27),
    ("code2", 13), ("code_len", 20), ("short_len", 20), ("nh_data", 20), ("nh_pilot", 20),
    ("half_spacing", 32),
)
RSP_FIELDS = (
    ("valid", 1), ("slot", 4), ("early", 4), ("prompt", 4), ("late", 4), ("chip", 20),
    ("sec", 5), ("wrap", 1), ("sec_next", 5),
)


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def width(fields):
    return sum(w for _, w in fields)


def env_flag(name):
    return os.environ.get(name, "1") != "0"


class CodeNco:
    """Code NCO of one slot, gives the step and the early/late flags."""

    def __init__(self, fcw, half_spacing, rng, slew_rate=0.0):
        self.fcw = fcw
        self.half_spacing = half_spacing
        self.rng = rng
        self.slew_rate = slew_rate
        self.frac = 0

    def restart(self):
        self.frac = 0

    def flags(self):
        early_next = self.frac + self.half_spacing >= (1 << 32)
        late_prev = self.frac < self.half_spacing
        return int(early_next), int(late_prev)

    def advance(self):
        total = self.frac + self.fcw
        self.frac = total & MASK32
        step = total >> 32
        # stand-in for slews: an extra or a held step now and then
        if self.slew_rate and self.rng.random() < self.slew_rate:
            step ^= 1
        return step


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.enable_l2c = env_flag("ENABLE_L2C")
        self.enable_l5 = env_flag("ENABLE_L5")
        self.models = [cm.SlotModel(self.enable_l2c, self.enable_l5) for _ in range(NUM_SLOTS)]
        self.cfg_words = [0] * NUM_SLOTS
        self.ncos = [CodeNco(0, SPACING_MAX, self.rng) for _ in range(NUM_SLOTS)]
        self.opened = [False] * NUM_SLOTS
        self.open_next = [False] * NUM_SLOTS
        self.expected = deque()
        self.mismatches = 0
        self.checked = 0
        self.steps = [0] * NUM_SLOTS
        self.seen = {"early_next": 0, "late_prev": 0, "wrap": 0, "sec_load": 0, "init": 0}
        self.last_slot = 0

    async def reset(self):
        dut = self.dut
        assert len(dut.req_i) == width(REQ_FIELDS)
        assert len(dut.cfg_i) == width(CFG_FIELDS)
        assert len(dut.rsp_o) == width(RSP_FIELDS)
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        dut.req_i.value = 0
        dut.cfg_i.value = 0
        await ClockCycles(dut.clk_i, 4)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.expected.clear()
        self.expected.extend([None, None])

    def configure(self, slot, cfg, fcw, half_spacing=None, slew_rate=0.0, needed=4000):
        half = half_spacing if half_spacing is not None else cfg.half_spacing
        cfg.half_spacing = half
        self.cfg_words[slot] = pack(CFG_FIELDS, {
            "enable": 1, "sig": cfg.sig, "band": cfg.sig, "code0": cfg.code0, "code1": cfg.code1,
            "code2": cfg.code2, "code_len": cfg.code_len, "short_len": cfg.short_len,
            "nh_data": cfg.nh_data, "nh_pilot": cfg.nh_pilot, "half_spacing": half,
        })
        self.models[slot].open(cfg, needed)
        self.ncos[slot] = CodeNco(fcw, half, self.rng, slew_rate)
        self.open_next[slot] = True

    def check(self):
        actual = self.dut.rsp_o.value
        want = self.expected.popleft()
        if want is None:
            return
        self.checked += 1
        got = unpack(RSP_FIELDS, actual.to_unsigned())
        if not want["valid"]:
            ok = got["valid"] == 0
        else:
            ok = all(got[name] == want[name] for name, _ in RSP_FIELDS)
        if not ok:
            self.mismatches += 1
            if self.mismatches <= 10:
                self.dut._log.error("slot %d visit %s: expected %s got %s", want.get("slot", -1),
                                    want.get("tag"), want, got)

    async def idle(self, noise=False):
        await FallingEdge(self.dut.clk_i)
        self.check()
        req = {"valid": 0}
        if noise:
            # every field but valid carries something, the slot is the one written back right now
            req.update(slot=self.last_slot, init=self.rng.getrandbits(1), step=1,
                       early_next=self.rng.getrandbits(1), late_prev=self.rng.getrandbits(1),
                       sec_load=self.rng.getrandbits(1), sec_phase=self.rng.randrange(32))
        self.dut.req_i.value = pack(REQ_FIELDS, req)
        self.expected.append({"valid": 0})

    async def visit(self, slot, random_flags=False, sec_load=None, tag=None):
        await FallingEdge(self.dut.clk_i)
        self.check()
        model = self.models[slot]
        nco = self.ncos[slot]
        init = self.open_next[slot]
        if init:
            self.open_next[slot] = False
            self.opened[slot] = True
            nco.restart()
        if not self.opened[slot]:
            self.dut.req_i.value = pack(REQ_FIELDS, {"valid": 0})
            self.expected.append({"valid": 0})
            return
        early_next, late_prev = nco.flags()
        step = 0 if init else nco.advance()
        if init:
            nco.advance()
        if random_flags:
            early_next = self.rng.getrandbits(1)
            late_prev = self.rng.getrandbits(1)
        req = {
            "valid": 1, "slot": slot, "init": int(init), "step": step, "early_next": early_next,
            "late_prev": late_prev,
        }
        if sec_load is not None:
            req["sec_load"] = 1
            req["sec_phase"] = sec_load
            self.seen["sec_load"] += 1
        self.dut.req_i.value = pack(REQ_FIELDS, req)
        self.dut.cfg_i.value = self.cfg_words[slot]
        self.last_slot = slot
        early, prompt, late, chip, sec, wrap, sec_next = model.visit(
            step, early_next, late_prev, sec_load is not None, sec_load or 0)
        self.expected.append({
            "valid": 1, "slot": slot, "early": early, "prompt": prompt, "late": late, "chip": chip,
            "sec": sec, "wrap": wrap, "sec_next": sec_next, "tag": tag,
        })
        self.steps[slot] += step
        self.seen["early_next"] += early_next
        self.seen["late_prev"] += late_prev
        self.seen["wrap"] += wrap
        self.seen["init"] += int(init)

    async def drain(self):
        for _ in range(3):
            await self.idle()

    def finish(self, label):
        self.dut._log.info("%s: %d replies checked, steps per slot %s, events %s", label,
                           self.checked, self.steps, self.seen)
        assert self.mismatches == 0, f"{self.mismatches} replies differ from the model"


def random_nh(rng):
    return rng.getrandbits(20)


def l5_nh_words():
    return cm.bits_to_word(cm.NH10 * 2), cm.bits_to_word(cm.NH20)


@cocotb.test()
async def test_reference_sequences(dut):
    """The Python registers agree with galois and with the C/A tables."""
    gf2 = galois.GF(2)
    rng = random.Random(11)
    for length, taps in ((10, cm.G1_TAPS), (10, cm.G2_TAPS), (13, cm.XA_TAPS),
                         (13, cm.XB_TAPS)):
        state = rng.randrange(1, 1 << length)
        poly = galois.Poly.Degrees(list(taps) + [0], field=gf2)
        lfsr = galois.FLFSR(poly, state=[(state >> k) & 1 for k in range(length)])
        assert lfsr.step(3000).tolist() == cm.fibonacci(state, length, taps, 3000), taps
    state = rng.randrange(1, 1 << 27)
    characteristic = galois.Poly.Degrees(list(cm.L2C_TAPS) + [27, 0], field=gf2)
    lfsr = galois.GLFSR(characteristic.reverse(), state=[(state >> k) & 1 for k in range(27)])
    assert lfsr.step(3000).tolist() == cm.l2c_modular(state, 3000)

    for prn in cm.CA_PHASE_TAPS:
        assert cm.ca_g2_state_from_taps(prn) == cm.ca_g2_state_from_delay(prn), prn
    for prn, first in cm.CA_FIRST_CHIPS.items():
        chips = cm.ChipSequence(cm.SlotConfig.ca(prn), 10).data[:10]
        assert int("".join(str(c) for c in chips), 2) == first, prn
    # XA is maximal, so the short cycle is what makes it differ from a free run
    assert len(set(tuple(cm.fibonacci(0x1FFF, 13, cm.XA_TAPS, 8191 + 13)[k:k + 13])
                   for k in (0, 8191))) == 1
    dut._log.info("reference registers agree with galois and the C/A first-chip table")


@cocotb.test()
async def test_all_modes_long(dut):
    """Nine slots in every mode run through code periods, short cycles and reloads."""
    bench = Bench(dut, 1)
    rng = bench.rng
    rounds = int(os.environ.get("CODE_LONG_ROUNDS", "21000"))
    await bench.reset()
    full = 0xFFFFFFFF
    nh_data, nh_pilot = l5_nh_words()
    bench.configure(0, cm.SlotConfig.ca(1), fcw=int(0.95 * full), half_spacing=SPACING_MAX,
                    needed=rounds)
    bench.configure(1, cm.SlotConfig.ca(19, nh_data=random_nh(rng)), fcw=int(0.6 * full),
                    half_spacing=SPACING_MIN, needed=rounds)
    bench.configure(2, cm.SlotConfig(cm.SIG_L2C, code0=rng.randrange(1, 1 << 27),
                                     code1=rng.randrange(1, 1 << 27), code_len=10230,
                                     short_len=10230), fcw=full, half_spacing=0x40000000,
                    needed=rounds)
    bench.configure(3, cm.SlotConfig(cm.SIG_L2C, code0=rng.randrange(1, 1 << 27),
                                     code1=rng.randrange(1, 1 << 27), code_len=767250,
                                     short_len=10230), fcw=int(0.98 * full),
                    half_spacing=SPACING_MAX, needed=rounds)
    bench.configure(4, cm.SlotConfig(cm.SIG_L2C, code0=rng.randrange(1, 1 << 27),
                                     code1=rng.randrange(1, 1 << 27), code_len=11, short_len=37,
                                     nh_data=random_nh(rng), nh_pilot=random_nh(rng)),
                    fcw=int(0.7 * full), half_spacing=0x30000000, slew_rate=0.05, needed=rounds)
    bench.configure(5, cm.SlotConfig(cm.SIG_L5, code0=0x1FFF, code1=rng.randrange(1, 1 << 13),
                                     code2=rng.randrange(1, 1 << 13), code_len=10230,
                                     short_len=8190, nh_data=nh_data, nh_pilot=nh_pilot),
                    fcw=full, half_spacing=0x66666666, needed=rounds)
    bench.configure(6, cm.SlotConfig(cm.SIG_L5, code0=0x1FFF, code1=rng.randrange(1, 1 << 13),
                                     code2=rng.randrange(1, 1 << 13), code_len=50, short_len=30,
                                     nh_data=random_nh(rng), nh_pilot=random_nh(rng)),
                    fcw=int(0.8 * full), half_spacing=SPACING_MIN, slew_rate=0.05,
                    needed=rounds)
    bench.configure(7, cm.SlotConfig.ca(7, code_len=17, nh_data=random_nh(rng)),
                    fcw=int(0.9 * full), half_spacing=0x50000000, slew_rate=0.1, needed=rounds)
    bench.configure(8, cm.SlotConfig(cm.SIG_L5, code0=0x1FFF, code1=rng.randrange(1, 1 << 13),
                                     code2=rng.randrange(1, 1 << 13), code_len=10230,
                                     short_len=8190, nh_data=nh_data, nh_pilot=nh_pilot),
                    fcw=int(0.26 * full), half_spacing=SPACING_MAX, slew_rate=0.02,
                    needed=rounds)

    for round_index in range(rounds):
        for slot in range(NUM_SLOTS):
            await bench.visit(slot)
        if rng.random() < 0.05:
            await bench.idle()
    await bench.drain()
    bench.finish("all modes")
    # the long slots must have passed their reloads
    assert bench.models[2].position > 2 * 10230, "L2C slot 2 did not pass the CM reload"
    assert bench.models[5].position > 10230, "L5 slot 5 did not pass the period reload"


def random_config(rng, enable_short=True):
    sig = rng.choice((cm.SIG_CA, cm.SIG_L2C, cm.SIG_L5))
    nh_data = random_nh(rng)
    nh_pilot = random_nh(rng)
    if sig == cm.SIG_CA:
        return cm.SlotConfig.ca(rng.choice(list(cm.CA_PHASE_TAPS)),
                                code_len=rng.choice((1023, rng.randrange(2, 40))),
                                nh_data=nh_data)
    if sig == cm.SIG_L2C:
        return cm.SlotConfig(cm.SIG_L2C, code0=rng.randrange(1, 1 << 27),
                             code1=rng.randrange(1, 1 << 27), code_len=rng.randrange(1, 60),
                             short_len=rng.randrange(1, 60), nh_data=nh_data, nh_pilot=nh_pilot)
    code_len = rng.randrange(3, 60)
    return cm.SlotConfig(cm.SIG_L5, code0=0x1FFF, code1=rng.randrange(1, 1 << 13),
                         code2=rng.randrange(1, 1 << 13), code_len=code_len,
                         short_len=rng.randrange(code_len // 2 + 1, code_len + 1),
                         nh_data=nh_data, nh_pilot=nh_pilot)


@cocotb.test()
async def test_open_and_sec_load(dut):
    """Re-OPEN in any mode, secondary loads and random early/late flags with gaps."""
    bench = Bench(dut, 2)
    rng = bench.rng
    rounds = int(os.environ.get("CODE_SHORT_ROUNDS", "6000"))
    await bench.reset()
    for slot in range(NUM_SLOTS):
        bench.configure(slot, random_config(rng), fcw=rng.randrange(1 << 30, 1 << 32),
                        half_spacing=rng.randrange(SPACING_MIN, SPACING_MAX + 1),
                        slew_rate=0.05, needed=rounds)

    for round_index in range(rounds):
        for slot in range(NUM_SLOTS):
            if rng.random() < 0.004:
                bench.configure(slot, random_config(rng), fcw=rng.randrange(1 << 30, 1 << 32),
                                half_spacing=rng.randrange(SPACING_MIN, SPACING_MAX + 1),
                                slew_rate=0.05, needed=rounds)
            model = bench.models[slot]
            at_epoch = model.position % model.seq.epoch_len() == 0
            sec_load = None
            if rng.random() < (0.3 if at_epoch else 0.01):
                sec_load = rng.randrange(cm.SEC_PERIOD)
            await bench.visit(slot, random_flags=rng.random() < 0.5, sec_load=sec_load)
        for _ in range(rng.choice((0, 0, 0, 1, 2, 5))):
            await bench.idle()
    await bench.drain()
    bench.finish("open and sec_load")
    assert bench.seen["wrap"] > 100 and bench.seen["sec_load"] > 100 and bench.seen["init"] > 100


@cocotb.test()
async def test_open_replies(dut):
    """The start sample replies with chip 0, index 0 and a zero previous chip."""
    bench = Bench(dut, 3)
    rng = bench.rng
    await bench.reset()
    last = None
    for trial in range(60):
        for slot in range(NUM_SLOTS):
            bench.configure(slot, random_config(rng), fcw=rng.randrange(1 << 31, 1 << 32),
                            half_spacing=rng.randrange(SPACING_MIN, SPACING_MAX + 1),
                            needed=64)
        for round_index in range(rng.randrange(1, 4)):
            # any slot order, but never the same slot in two cycles running
            order = list(range(NUM_SLOTS))
            rng.shuffle(order)
            if order[0] == last:
                order.reverse()
            last = order[-1]
            for slot in order:
                sec_load = rng.randrange(cm.SEC_PERIOD) if rng.random() < 0.2 else None
                await bench.visit(slot, random_flags=True, sec_load=sec_load)
    await bench.drain()
    bench.finish("open replies")


@cocotb.test()
async def test_idle_fields_ignored(dut):
    """Idle requests with every other field set change no slot, even the one being written back."""
    bench = Bench(dut, 4)
    rng = bench.rng
    rounds = int(os.environ.get("CODE_SHORT_ROUNDS", "6000")) // 4
    await bench.reset()
    for slot in range(NUM_SLOTS):
        bench.configure(slot, random_config(rng), fcw=rng.randrange(1 << 30, 1 << 32),
                        half_spacing=rng.randrange(SPACING_MIN, SPACING_MAX + 1),
                        slew_rate=0.05, needed=rounds)
    for round_index in range(rounds):
        order = list(range(NUM_SLOTS))
        if round_index % 2:
            rng.shuffle(order)
        for slot in order:
            await bench.visit(slot)
            if rng.random() < 0.2:
                await bench.idle(noise=True)
        for _ in range(rng.choice((1, 2, 3))):
            await bench.idle(noise=True)
    await bench.drain()
    bench.finish("idle fields ignored")
