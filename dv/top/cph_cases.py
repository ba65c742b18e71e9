from cph_chan import ChanConfig
from cph_codes import CA_G2_DELAY, SIG_CA, SIG_L2C, SIG_L5, ca_g2_init, stages_to_word, L5_XB


# fast code rates keep epochs a few thousand samples apart
FAST_CA = 0x9999_999A        # 0.6 chip per sample
FAST_L5 = 0xE666_6666        # 0.9 chip per sample
FAST_L2C = 0xCCCC_CCCD       # 0.8 chip per sample


def ca(prn, band=0, code_fcw=FAST_CA, carr_fcw=0x0123_4567, half=0x8000_0000, rec_en=True):
    return ChanConfig(SIG_CA, band, 0x3FF, ca_g2_init(CA_G2_DELAY[prn]), 0, 1023, 1023, 0, 0, half,
                      carr_fcw, code_fcw, rec_en)


def l5(prn=1, band=2, code_fcw=FAST_L5, carr_fcw=-0x0211_0000, half=0x4000_0000, code_len=10230,
       short_len=8190, nh_data=0x35035, nh_pilot=0x4D3CA, rec_en=True):
    xbi = stages_to_word(L5_XB[(prn, "I5")][1])
    xbq = stages_to_word(L5_XB.get((prn, "Q5"), L5_XB[(1, "Q5")])[1])
    return ChanConfig(SIG_L5, band, 0x1FFF, xbi, xbq, code_len, short_len, nh_data, nh_pilot, half,
                      carr_fcw, code_fcw, rec_en)


def l2c(cm=0x2A5F0C3, cl=0x5B1E2D7, band=1, code_fcw=FAST_L2C, carr_fcw=0x0456_789A,
        half=0x8000_0000, short_len=10230, code_len=767250, rec_en=True):
    return ChanConfig(SIG_L2C, band, cm, cl, 0, code_len, short_len, 0, 0, half, carr_fcw,
                      code_fcw, rec_en)


def mixed_channels(rng, count=36, code_scale=1.0):
    """Channel configurations with every signal on every band."""
    cfgs = []
    for chan in range(count):
        sig = chan % 3
        band = (chan // 3) % 3
        fcw = int(rng.integers(0x5000_0000, 0xF000_0000) * code_scale) & 0xFFFF_FFFF
        carr = int(rng.integers(-(1 << 27), 1 << 27))
        half = int(rng.integers(0x0CCC_CCCD, 0x8000_0001))
        if sig == SIG_CA:
            cfg = ca(1 + chan % 32, band, fcw, carr, half)
        elif sig == SIG_L5:
            cfg = l5(1 + chan % 2, band, fcw, carr, half, code_len=int(rng.integers(1500, 2500)),
                     short_len=int(rng.integers(1000, 1400)),
                     nh_data=int(rng.integers(0, 1 << 20)), nh_pilot=int(rng.integers(0, 1 << 20)))
        else:
            cfg = l2c(int(rng.integers(1, 1 << 27)), int(rng.integers(1, 1 << 27)), band, fcw, carr, half,
                      short_len=int(rng.integers(300, 1200)), code_len=int(rng.integers(300, 5000)))
        cfgs.append(cfg)
    return cfgs
