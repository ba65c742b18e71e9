import cocotb
import numpy as np

from aj_bench import Bench, check
from aj_cases import mixed


async def reset_with_strobes(bench, offsets, count=300, seed=15):
    """Release reset while strobes come at the given cycles after rst_n rises, then every nine cycles."""
    dut = bench.dut
    await bench.edge()
    dut.rst_n.value = 0
    rise = bench.now() + 40
    adc_i, adc_q = mixed(count, seed=seed)
    first = rise + offsets[0]
    gaps = np.full(count, 9)
    gaps[:len(offsets) - 1] = np.diff(offsets)
    run = bench.prepare(adc_i, adc_q, gaps, first)
    await bench.arm(run)
    await bench.wait_cycle(rise)
    dut.rst_n.value = 1
    bench.after_reset(rise)
    await bench.finish(run)
    return run, rise


@cocotb.test()
async def test_strobe_first_cycle_after_reset(dut):
    """Strobes inside the internal reset are ignored; one in the first cycle after it is frame 0."""
    bench = Bench(dut, seed=15)
    await bench.start()
    problems = []
    for offsets in ([0, 1, 2, 11, 21], [2, 11, 20], [1, 2, 3, 12], [1, 10]):
        run, rise = await reset_with_strobes(bench, offsets)
        expected = bench.expect(run)
        first = int(expected.frame_cycles[0]) - rise
        want = next(o for o in offsets if o >= 2)
        if first != want:
            problems.append(f"strobes at {offsets}: the reference takes {first} as frame 0, meant {want}")
        before = len(problems)
        bench.check_outputs(run, expected, problems)
        if len(problems) > before:
            problems.insert(before, f"strobes at {offsets} cycles after rst_n rose:")
    bench.check_tb(problems)
    check(problems, bench.log)
