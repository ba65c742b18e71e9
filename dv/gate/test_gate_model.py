import cocotb

from cph_bench import Bench, check, compare_dumps, dumps_by_channel, run_model
from cph_cases import ca
from cph_synth import random_samples
from gate_state import randomize_unreset_flops

# 0.9375 chip per sample gives a C/A epoch every 1092 samples
GATE_CA = 0xF000_0000
SAMPLES = 2250


@cocotb.test()
async def test_ca_dumps(dut):
    """One C/A channel from the sample ports to two dump records in the ring, sums bit-exact."""
    bench = Bench(dut, seed=1)
    flops = randomize_unreset_flops(dut, seed=7)
    bench.log.info("%d flops without reset start from random values", flops)
    await bench.start()
    samples_i, samples_q = random_samples(SAMPLES, seed=41)
    bench.load(samples_i, samples_q)
    cfg = ca(3, 0, code_fcw=GATE_CA)
    await bench.ring()
    cycle = await bench.drv.chan_open(0, cfg)
    start = bench.sample_seeing(cycle, 0)
    await bench.play()
    await bench.wait_play_done(tail_cycles=300)

    expected = run_model(bench, 0, cfg, start).dumps
    seen = dumps_by_channel(await bench.records())
    bench.log.info("start sample %d, dumps expected at samples %s, %d seen", start,
                   [d.sample for d in expected], len(seen[0]))
    assert len(expected) == 2
    check(compare_dumps(bench.log, 0, expected, seen[0]))
    assert list(seen) == [0], f"dump records of channels {sorted(seen)}"
