import cocotb
import numpy as np

import aj_model as am
import aj_scene as sc
import target_cases as cases
from aj_bench import REG, Bench, Command, check
from aj_cases import band_writes

MATCH_FRAMES = sc.MATCH_FRAMES
SETUP_CYCLES = 40


@cocotb.test()
@cocotb.parametrize(name=[cocotb.Param(value=case.name, name=case.name) for case in cases.ALL])
async def test_rtl_matches_model(dut, name):
    """The first samples of a target case through the RTL, every output sample against the model."""
    case = cases.BY_NAME[name]
    bench = Bench(dut, seed=3)
    await bench.start()

    samples_i, samples_q = cases.adc_samples(case, MATCH_FRAMES)
    adc_i = np.zeros((MATCH_FRAMES, am.NUM_BANDS), dtype=np.int64)
    adc_q = np.zeros((MATCH_FRAMES, am.NUM_BANDS), dtype=np.int64)
    adc_i[:, case.band] = samples_i
    adc_q[:, case.band] = samples_q

    # configuration committed ahead of the first strobe, the reset values left alone
    now = bench.now()
    commands = []
    if case.fields:
        writes = band_writes(case.band, case.fields) + [(REG["COMMIT"], 1 << case.band)]
        commands = [Command(now + SETUP_CYCLES + 2 * k, addr, data) for k, (addr, data) in enumerate(writes)]
    start = now + 2 * SETUP_CYCLES + 2 * len(commands)
    run = bench.prepare(adc_i, adc_q, bench.schedule(MATCH_FRAMES), start, commands)
    problems = []
    expected = await bench.play_and_check(run, problems)
    engaged = np.count_nonzero(expected.engaged[:, case.band])
    dut._log.info("%s: %d output samples compared, %d frames with a section engaged, %d blanker runs "
                  "past max_run", name, len(run.out_words), engaged, len(expected.continuous))
    check(problems, dut._log)
