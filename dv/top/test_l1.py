import cocotb

from cph_bench import Bench, compare_dumps, dumps_by_channel, run_model
from cph_cases import FAST_CA, ca, l2c, l5
from cph_chan import Update
from cph_codes import CA_G2_DELAY, SIG_CA, ca_g2_init
from cph_driver import OP_OPEN, REG, ST_CMD_ERROR, cmd_word, slew_words
from cph_synth import Satellite, carr_fcw, code_fcw, random_samples, synthesize


@cocotb.test()
async def test_l1_build(dut):
    """The L1-only build reports itself, rejects L2C and L5 and tracks C/A bit-exact."""
    bench = Bench(dut, seed=41)
    await bench.start()
    drv = bench.drv
    ident = await drv.reg("ID")
    assert ident >> 16 == 0xC9A5
    assert (ident >> 8) & 3 == 0, f"ID {ident:#x} reports L2C or L5"

    await drv.chan_open(3, l5(1, 2), error=True)
    assert (await drv.reg("CMD_ERR")) & 0xF == 5
    await drv.chan_open(3, l2c(), error=True)
    assert (await drv.reg("CMD_ERR")) & 0xF == 5

    doppler = -2300.0
    sat = Satellite(SIG_CA, 2, 0x3FF, ca_g2_init(CA_G2_DELAY[17]), delay_chips=77.7,
                    doppler_hz=doppler, cn0_dbhz=50.0, seed=17)
    samples_i, samples_q = synthesize([sat], 24_000, seed=41)
    bench.load(samples_i, samples_q)
    await bench.ring()
    cfgs = {35: ca(17, 2, 2 * code_fcw(SIG_CA, 2, doppler), carr_fcw(doppler), 0x4000_0000),
            0: ca(2, 0, FAST_CA)}
    starts = {}
    for chan, cfg in cfgs.items():
        starts[chan] = bench.sample_seeing(await drv.chan_open(chan, cfg), chan)
    await bench.play()
    await bench.wait_play_done()
    seen = dumps_by_channel(await bench.records())
    problems = []
    for chan, cfg in cfgs.items():
        problems += compare_dumps(bench.log, chan, run_model(bench, chan, cfg, starts[chan]).dumps,
                                  seen.get(chan, []))
    assert not problems, problems[0]


@cocotb.test()
async def test_l1_build_ids_and_bands(dut):
    """ID of the L1-only build, build errors for L2C and L5 on every band, C/A on all bands bit-exact."""
    bench = Bench(dut, seed=42)
    await bench.start()
    drv = bench.drv
    problems = []
    ident = await drv.reg("ID")
    if ident != 0xC9A5_4C01:
        problems.append(f"ID {ident:#010x}, expected 0xc9a54c01")

    for chan, cfg in ((0, l5(1, 2)), (17, l5(2, 0)), (35, l2c(band=1)), (9, l2c(band=2))):
        await drv.write(REG["STATUS"], 1 << ST_CMD_ERROR)
        await drv.stage_cfg(cfg)
        _, error = await drv.probe(REG["CMD"], True, cmd_word(OP_OPEN, chan))
        err = await drv.reg("CMD_ERR")
        status = await drv.reg("STATUS")
        if not error or (err & 0xF, err >> 4 & 0xF, err >> 8 & 0x3F) != (5, OP_OPEN, chan):
            problems.append(f"OPEN of signal {cfg.sig} on ch{chan}: PSLVERR {int(error)}, CMD_ERR {err:#x}")
        if not status >> ST_CMD_ERROR & 1:
            problems.append(f"OPEN of signal {cfg.sig} on ch{chan}: no command-error status")
        if (await drv.chan_reg(chan, "STATE")) & 1:
            problems.append(f"ch{chan} open after a rejected OPEN")

    samples_i, samples_q = random_samples(16_000, seed=42)
    bench.load(samples_i, samples_q)
    await bench.ring()
    cfgs = {0: ca(1, 0), 10: ca(2, 1, code_fcw=0xC000_0000), 20: ca(3, 2, code_fcw=0xE000_0000, half=0x1000_0000),
            35: ca(4, 2, code_fcw=FAST_CA + 99), 27: ca(5, 1, code_fcw=0x7000_0000, half=0x0CCC_CCCD)}
    cfgs[20].nh_data = 0x35035
    starts = {}
    for chan, cfg in cfgs.items():
        starts[chan] = bench.sample_seeing(await drv.chan_open(chan, cfg), chan)
    await bench.play()
    await bench.wait_sample(4000)
    posts = {chan: [] for chan in cfgs}
    for chan, coh, sec, slew in ((10, 1, None, 3.25), (20, 2, 9, -1.5), (35, None, 4, 0)):
        cfg = cfgs[chan]
        done = await drv.chan_steer(chan, cfg.carr_fcw + 0x777, cfg.code_fcw - 11, slew, coh=coh, sec=sec)
        whole, frac = slew_words(slew)
        whole = whole - (1 << 32) if whole >> 31 else whole
        posts[chan].append((bench.sample_seeing(done, chan),
                            Update(cfg.carr_fcw + 0x777, cfg.code_fcw - 11, whole, frac, coh, sec)))
    await bench.wait_play_done()
    seen = dumps_by_channel(await bench.records())
    for chan, cfg in cfgs.items():
        result = run_model(bench, chan, cfg, starts[chan], posts=posts[chan])
        if len(result.applied) != len(posts[chan]):
            problems.append(f"ch{chan}: STEER not applied inside the run")
        problems += compare_dumps(bench.log, chan, result.dumps, seen.get(chan, []))
    for p in problems[:10]:
        bench.log.error(p)
    assert not problems, problems[0]
