import cocotb

from cph_bench import Bench, compare_dumps, dumps_by_channel, run_model
from cph_cases import FAST_CA, ca, l2c, l5
from cph_codes import CA_G2_DELAY, SIG_CA, ca_g2_init
from cph_synth import Satellite, carr_fcw, code_fcw, synthesize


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
