import functools

import numpy as np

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

# stage k of a register is bit k-1 of its state word


def _tap_mask(taps):
    mask = 0
    for stage in taps:
        mask |= 1 << (stage - 1)
    return mask


def fibonacci_step(state, taps, stages):
    out = (state >> (stages - 1)) & 1
    feedback = bin(state & _tap_mask(taps)).count("1") & 1
    state = ((state << 1) | feedback) & ((1 << stages) - 1)
    return out, state


def l2c_step(state):
    out = (state >> 26) & 1
    state = (state << 1) & ((1 << 27) - 1)
    if out:
        state ^= 1 | (_tap_mask(L2C_TAPS) << 1)
    return out, state


def l2c_icd_chips(octal_state, count):
    """Chips of the published L2C register started from an IS-GPS-200 octal state."""
    state = reverse_bits(octal_state, 27)
    chips = np.zeros(count, dtype=np.uint8)
    for n in range(count):
        chips[n], state = l2c_icd_step(state)
    return chips, reverse_bits(state, 27)


def fibonacci_chips(init, taps, stages, count):
    chips = np.zeros(count, dtype=np.uint8)
    state = init
    for n in range(count):
        chips[n], state = fibonacci_step(state, taps, stages)
    return chips


@functools.lru_cache(maxsize=256)
def _l2c_chips_cached(init, count):
    chips = np.zeros(count, dtype=np.uint8)
    state = init
    for n in range(count):
        chips[n], state = l2c_step(state)
    chips.setflags(write=False)
    return chips


def l2c_chips(init, count):
    return _l2c_chips_cached(int(init), int(count))


def l2c_state_after(init, steps):
    state = init
    for _ in range(steps):
        _, state = l2c_step(state)
    return state


@functools.lru_cache(maxsize=256)
def ca_period(g1_init, g2_init, code_len):
    g1 = fibonacci_chips(g1_init, G1_TAPS, 10, code_len)
    g2 = fibonacci_chips(g2_init, G2_TAPS, 10, code_len)
    chips = g1 ^ g2
    chips.setflags(write=False)
    return chips


@functools.lru_cache(maxsize=256)
def l5_period(xa_init, xbi_init, xbq_init, code_len, short_len):
    # xa restarts once, after short_len chips of the period, and again at its end
    chip = np.arange(code_len)
    xa_run = fibonacci_chips(xa_init, XA_TAPS, 13, max(short_len, code_len - short_len))
    xa = xa_run[np.where(chip < short_len, chip, chip - short_len)]
    xbi = fibonacci_chips(xbi_init, XB_TAPS, 13, code_len)
    xbq = fibonacci_chips(xbq_init, XB_TAPS, 13, code_len)
    data = xa ^ xbi
    pilot = xa ^ xbq
    data.setflags(write=False)
    pilot.setflags(write=False)
    return data, pilot


def ca_g2_init(delay):
    # g2 state whose output is the all-ones g2 sequence delayed by delay chips
    state = 0x3FF
    for _ in range(1023 - delay):
        _, state = fibonacci_step(state, G2_TAPS, 10)
    return state


def xb_state_after(advance):
    state = 0x1FFF
    for _ in range(advance):
        _, state = fibonacci_step(state, XB_TAPS, 13)
    return state


# published C/A phase selections and G2 delays, IS-GPS-200 table 3-Ia
CA_PHASE_TAPS = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8), 8: (2, 9),
    9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7), 14: (7, 8), 15: (8, 9),
    16: (9, 10), 17: (1, 4), 18: (2, 5), 19: (3, 6), 20: (4, 7), 21: (5, 8), 22: (6, 9),
    23: (1, 3), 24: (4, 6), 25: (5, 7), 26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6),
    30: (2, 7), 31: (3, 8), 32: (4, 9),
}
CA_G2_DELAY = {
    1: 5, 2: 6, 3: 7, 4: 8, 5: 17, 6: 18, 7: 139, 8: 140, 9: 141, 10: 251, 11: 252,
    12: 254, 13: 255, 14: 256, 15: 257, 16: 258, 17: 469, 18: 470, 19: 471, 20: 472,
    21: 473, 22: 474, 23: 509, 24: 512, 25: 513, 26: 514, 27: 515, 28: 516, 29: 859,
    30: 860, 31: 861, 32: 862,
}
CA_FIRST_CHIPS_OCTAL = {
    1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 5: 0o1133, 6: 0o1455, 7: 0o1131,
    8: 0o1454, 9: 0o1626, 10: 0o1504, 11: 0o1642, 12: 0o1750, 13: 0o1764, 14: 0o1772,
    15: 0o1775, 16: 0o1776, 17: 0o1156, 18: 0o1467, 19: 0o1633, 20: 0o1715, 21: 0o1746,
    22: 0o1763, 23: 0o1063, 24: 0o1706, 25: 0o1743, 26: 0o1761, 27: 0o1770, 28: 0o1774,
    29: 0o1127, 30: 0o1453, 31: 0o1625, 32: 0o1712,
}

# L2C register states of PRN 1 in octal, stage 1 in the leftmost digit, IS-GPS-200 table 3-IIa
L2CM_PRN1_INIT = 0o742417664
L2CM_PRN1_END = 0o552566002
L2CL_PRN1_INIT = 0o624145772
L2CL_PRN1_END = 0o267724236

# L5 XB code advance and initial state, stage 1 leftmost, IS-GPS-705 table 3-Ia
L5_XB = {
    (1, "I5"): (266, "0101011100100"),
    (1, "Q5"): (1701, "1001011001100"),
    (2, "I5"): (365, "1100000110101"),
    (2, "Q5"): (323, "0100011110110"),
    (3, "I5"): (804, "0100000001000"),
    (4, "I5"): (1138, "1011000100110"),
}


def stages_to_word(text):
    """State word from a string of stage values, stage 1 first."""
    return int(text[::-1], 2)


def word_to_stages(word, stages):
    return format(word, f"0{stages}b")[::-1]


def reverse_bits(word, stages):
    return int(format(word, f"0{stages}b")[::-1], 2)


def l2c_icd_step(state):
    return l2c_step_taps(state, L2C_TAPS)


def l2c_step_taps(state, taps):
    out = (state >> 26) & 1
    state = (state << 1) & ((1 << 27) - 1)
    if out:
        state ^= 1 | (_tap_mask(taps) << 1)
    return out, state


def ca_prn_g2(prn):
    return ca_g2_init(CA_G2_DELAY[prn])


def ca_phase_select_chips(prn, count=1023):
    first, second = CA_PHASE_TAPS[prn]
    g1 = 0x3FF
    g2 = 0x3FF
    chips = np.zeros(count, dtype=np.uint8)
    for n in range(count):
        selected = ((g2 >> (first - 1)) ^ (g2 >> (second - 1))) & 1
        chips[n] = ((g1 >> 9) & 1) ^ selected
        _, g1 = fibonacci_step(g1, G1_TAPS, 10)
        _, g2 = fibonacci_step(g2, G2_TAPS, 10)
    return chips


def bits_to_octal(chips):
    value = 0
    for chip in chips:
        value = (value << 1) | int(chip)
    return value


class PrimaryCode:
    """Chips of one channel configuration as 0/1 arrays indexed by global step count."""

    def __init__(self, sig, code0, code1, code2, code_len, short_len):
        self.sig = sig
        self.code0 = code0
        self.code1 = code1
        self.code2 = code2
        self.code_len = code_len
        self.short_len = short_len
        if sig == SIG_L2C:
            self.epoch_len = L2C_EPOCH_CHIPS
        else:
            self.epoch_len = code_len
        self._cm = None
        self._cl = None

    def chips(self, index):
        """Return (data, data_en, pilot, pilot_en) for global chip indices (int64 array)."""
        index = np.asarray(index, dtype=np.int64)
        ones = np.ones(index.shape, dtype=bool)
        zeros = np.zeros(index.shape, dtype=bool)
        if self.sig == SIG_CA:
            period = ca_period(self.code0 & 0x3FF, self.code1 & 0x3FF, self.code_len)
            data = period[index % self.code_len]
            return data, ones, np.zeros_like(data), zeros
        if self.sig == SIG_L5:
            data_period, pilot_period = l5_period(
                self.code0 & 0x1FFF, self.code1 & 0x1FFF, self.code2 & 0x1FFF,
                self.code_len, self.short_len)
            chip = index % self.code_len
            return data_period[chip], ones, pilot_period[chip], ones
        is_cm = (index % 2) == 0
        component = index // 2
        need = int(index.max()) // 2 + 1 if index.size else 1
        cm = l2c_chips(self.code0, min(self.short_len, need))
        cl = l2c_chips(self.code1, min(self.code_len, need))
        cm_chip = cm[np.minimum(component % self.short_len, cm.size - 1)]
        cl_chip = cl[np.minimum(component % self.code_len, cl.size - 1)]
        data = np.where(is_cm, cm_chip, 0).astype(np.uint8)
        pilot = np.where(is_cm, 0, cl_chip).astype(np.uint8)
        return data, is_cm, pilot, ~is_cm
