SIG_CA = 0
SIG_L2C = 1
SIG_L5 = 2

SEC_PERIOD = 20
L2C_EPOCH_CHIPS = 1023

G1_TAPS = (3, 10)
G2_TAPS = (2, 3, 6, 8, 9, 10)
XA_TAPS = (9, 10, 12, 13)
XB_TAPS = (1, 3, 4, 6, 7, 8, 12, 13)
L2C_TAPS = (3, 6, 8, 11, 14, 16, 18, 21, 22, 23, 24)

# C/A phase taps and G2 delays from Navstar GPS Space Segment/Navigation User Segment
# Interfaces, Table 3-Ia
CA_PHASE_TAPS = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8), 8: (2, 9),
    9: (3, 10), 10: (2, 3), 19: (3, 6), 24: (4, 6), 32: (4, 9),
}
CA_G2_DELAY = {
    1: 5, 2: 6, 3: 7, 4: 8, 5: 17, 6: 18, 7: 139, 8: 140, 9: 141, 10: 251, 19: 471, 24: 512,
    32: 862,
}
# first ten C/A chips in octal, same table
CA_FIRST_CHIPS = {
    1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 5: 0o1133, 6: 0o1455, 7: 0o1131, 8: 0o1454,
    9: 0o1626, 10: 0o1504,
}

NH10 = (0, 0, 0, 0, 1, 1, 0, 1, 0, 1)
NH20 = (0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0)


def bits_to_word(bits):
    return sum(b << j for j, b in enumerate(bits))


def fibonacci(state, length, taps, count):
    """Output (last stage) of a Fibonacci register, stage k at bit k-1."""
    out = []
    mask = (1 << length) - 1
    for _ in range(count):
        out.append((state >> (length - 1)) & 1)
        feedback = 0
        for tap in taps:
            feedback ^= (state >> (tap - 1)) & 1
        state = ((state << 1) | feedback) & mask
    return out


def l2c_modular(state, count):
    out = []
    xor_mask = sum(1 << k for k in L2C_TAPS)
    for _ in range(count):
        top = (state >> 26) & 1
        out.append(top)
        state = ((state << 1) & ((1 << 27) - 1)) | top
        if top:
            state ^= xor_mask
    return out


def ca_g2_state_from_taps(prn):
    """G2 state whose output is the phase-selector sequence of the PRN."""
    first, second = CA_PHASE_TAPS[prn]
    state = (1 << 10) - 1
    selected = []
    for _ in range(10):
        selected.append(((state >> (first - 1)) ^ (state >> (second - 1))) & 1)
        feedback = 0
        for tap in G2_TAPS:
            feedback ^= (state >> (tap - 1)) & 1
        state = ((state << 1) | feedback) & 0x3FF
    # stage k reaches the output after 10-k shifts
    return sum(selected[10 - k] << (k - 1) for k in range(1, 11))


def ca_g2_state_from_delay(prn):
    g2 = fibonacci(0x3FF, 10, G2_TAPS, 1023)
    delayed = [g2[(n - CA_G2_DELAY[prn]) % 1023] for n in range(10)]
    return sum(delayed[10 - k] << (k - 1) for k in range(1, 11))


class SlotConfig:
    def __init__(self, sig, code0=0, code1=0, code2=0, code_len=1023, short_len=0, nh_data=0,
                 nh_pilot=0, half_spacing=0x80000000):
        self.sig = sig
        self.code0 = code0
        self.code1 = code1
        self.code2 = code2
        self.code_len = code_len
        self.short_len = short_len
        self.nh_data = nh_data
        self.nh_pilot = nh_pilot
        self.half_spacing = half_spacing

    @staticmethod
    def ca(prn, nh_data=0, code_len=1023, **kw):
        return SlotConfig(SIG_CA, code0=0x3FF, code1=ca_g2_state_from_delay(prn),
                          code_len=code_len, nh_data=nh_data, **kw)


class ChipSequence:
    """Data and pilot chips by position since the start sample."""

    def __init__(self, cfg, needed):
        self.cfg = cfg
        self.sig = cfg.sig
        if cfg.sig == SIG_CA:
            count = min(cfg.code_len, needed + 2)
            g1 = fibonacci(cfg.code0 & 0x3FF, 10, G1_TAPS, count)
            g2 = fibonacci(cfg.code1 & 0x3FF, 10, G2_TAPS, count)
            self.data = [a ^ b for a, b in zip(g1, g2)]
        elif cfg.sig == SIG_L2C:
            half = needed // 2 + 2
            self.cm = l2c_modular(cfg.code0, min(cfg.short_len, half))
            self.cl = l2c_modular(cfg.code1, min(cfg.code_len, half))
        elif cfg.sig == SIG_L5:
            count = min(cfg.code_len, needed + 2)
            xa = fibonacci(cfg.code0 & 0x1FFF, 13, XA_TAPS, min(cfg.short_len, count))
            xbi = fibonacci(cfg.code1 & 0x1FFF, 13, XB_TAPS, count)
            xbq = fibonacci(cfg.code2 & 0x1FFF, 13, XB_TAPS, count)
            self.data = []
            self.pilot = []
            for p in range(count):
                # XA restarts once in the period, after short_len chips
                a = xa[p] if p < cfg.short_len else xa[p - cfg.short_len]
                self.data.append(a ^ xbi[p])
                self.pilot.append(a ^ xbq[p])

    def epoch_len(self):
        return L2C_EPOCH_CHIPS if self.sig == SIG_L2C else self.cfg.code_len

    def chip(self, n):
        """((data_en, data_bit), (pilot_en, pilot_bit)) of position n."""
        if self.sig == SIG_CA:
            return (1, self.data[n % self.cfg.code_len]), (0, 0)
        if self.sig == SIG_L2C:
            if n % 2 == 0:
                return (1, self.cm[(n // 2) % self.cfg.short_len]), (0, 0)
            return (0, 0), (1, self.cl[(n // 2) % self.cfg.code_len])
        p = n % self.cfg.code_len
        return (1, self.data[p]), (1, self.pilot[p])


def pair_bits(chip, nh_data, nh_pilot):
    """chip_pair_t as {data.en, data.sign, pilot.en, pilot.sign}."""
    (data_en, data_bit), (pilot_en, pilot_bit) = chip
    data_sign = data_en & (data_bit ^ nh_data)
    pilot_sign = pilot_en & (pilot_bit ^ nh_pilot)
    return (data_en << 3) | (data_sign << 2) | (pilot_en << 1) | pilot_sign


class SlotModel:
    """Prompt position, secondary index and the expected reply of every visit."""

    def __init__(self, enable_l2c=True, enable_l5=True):
        self.seq = None
        self.enable_l2c = enable_l2c
        self.enable_l5 = enable_l5
        self.position = 0
        self.sec = 0

    def open(self, cfg, needed):
        self.cfg = cfg
        self.seq = ChipSequence(cfg, needed)
        self.position = 0
        self.sec = 0

    def _enabled(self):
        if self.cfg.sig == SIG_L2C:
            return self.enable_l2c
        if self.cfg.sig == SIG_L5:
            return self.enable_l5
        return self.cfg.sig == SIG_CA

    def _value(self, n, sec):
        if n < 0 or not self._enabled():
            return 0
        nh_data = (self.cfg.nh_data >> sec) & 1
        nh_pilot = (self.cfg.nh_pilot >> sec) & 1
        return pair_bits(self.seq.chip(n), nh_data, nh_pilot)

    def visit(self, step, early_next, late_prev, sec_load=False, sec_phase=0):
        """Returns (early, prompt, late, chip, sec, wrap, sec_next) and advances."""
        if sec_load:
            self.sec = sec_phase
        n = self.position
        epoch_len = self.seq.epoch_len()
        index = n % epoch_len
        sec_next = (self.sec + 1) % SEC_PERIOD
        sec_prev = (self.sec - 1) % SEC_PERIOD
        prompt = self._value(n, self.sec)
        early = prompt
        late = prompt
        if early_next:
            early = self._value(n + 1, sec_next if index == epoch_len - 1 else self.sec)
        if late_prev:
            late = self._value(n - 1, sec_prev if index == 0 else self.sec)
        wrap = bool(step) and index == epoch_len - 1
        reply = (early, prompt, late, index, self.sec, int(wrap), sec_next)
        if step:
            self.position += 1
            if wrap:
                self.sec = sec_next
        return reply
