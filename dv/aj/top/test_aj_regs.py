import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

import aj_model as am
from aj_bench import REG, Bench, Command, band_reg, check

MASK32 = (1 << 32) - 1


def mapped_addresses():
    addrs = [reg[0] for reg in am.GLOBAL_REGS.values()]
    for band in range(am.NUM_BANDS):
        addrs += [band_reg(band, name) for name in am.BAND_REGS]
        addrs += [am.STATS_BASE + am.BAND_STRIDE * band + offset for offset in range(0, 0x34, 4)]
        for section in range(am.NUM_SECTIONS):
            base = am.EVENT_BASE + am.EVENT_STRIDE * (am.NUM_SECTIONS * band + section)
            addrs += [base + offset for offset in am.EVENT_REGS.values()]
    return sorted(addrs)


def writable():
    """Address and writable mask of every read-write register."""
    regs = {REG[name]: mask for name, (_, access, mask, _) in am.GLOBAL_REGS.items() if access == "rw"}
    for band in range(am.NUM_BANDS):
        for offset, mask in am.BAND_REG_MASKS.items():
            regs[am.BAND_BASE + am.BAND_STRIDE * band + offset] = mask
    return regs


async def compare_all(bench, model, problems, skip=()):
    for addr in mapped_addresses():
        if addr in skip:
            continue
        want, _ = model.read(addr)
        data, err, _, _ = await bench.access(addr)
        if err:
            problems.append(f"read {addr:#05x}: PSLVERR on a mapped register")
        elif data != want:
            problems.append(f"read {addr:#05x}: {data:#010x}, expected {want:#010x}")


@cocotb.test()
async def test_reset_values(dut):
    """Every mapped register reads its reset value after reset."""
    bench = Bench(dut)
    await bench.start()
    problems = []
    await compare_all(bench, am.Block(), problems)
    bench.check_tb(problems)
    check(problems, bench.log)


@cocotb.test()
async def test_read_write_fields(dut):
    """Every read-write field holds what is written and nothing outside its fields; byte strobes are ignored."""
    bench = Bench(dut, seed=2)
    await bench.start()
    model = am.Block()
    problems = []
    patterns = [0, MASK32, 0xA5A5A5A5, 0x5A5A5A5A]
    for pattern in patterns + [int(x) for x in bench.rng.integers(0, 1 << 32, size=4, dtype="u8")]:
        for addr in writable():
            dut.s_apb_pstrb.value = int(bench.rng.integers(0, 16))
            data = pattern ^ (addr * 0x01010101) & MASK32
            _, err, _, _ = await bench.access(addr, write=True, data=data)
            model.write(addr, data)
            if err:
                problems.append(f"write {addr:#05x}: PSLVERR on a read-write register")
        dut.s_apb_pstrb.value = 0xF
        await compare_all(bench, model, problems)
    bench.check_tb(problems)
    check(problems, bench.log)


@cocotb.test()
async def test_errors(dut):
    """Unmapped addresses and writes to read-only registers answer PSLVERR, read zero and change nothing."""
    bench = Bench(dut, seed=3)
    await bench.start()
    model = am.Block()
    problems = []
    mapped = set(mapped_addresses())
    read_only = {REG[name] for name, reg in am.GLOBAL_REGS.items() if reg[1] == "ro"}
    for band in range(am.NUM_BANDS):
        read_only.add(band_reg(band, "STATE"))
    read_only |= {a for a in mapped if a >= am.STATS_BASE}

    for addr in range(0, 1 << 12, 4):
        if addr in mapped:
            continue
        data, err, _, _ = await bench.access(addr)
        if not err or data:
            problems.append(f"read of unmapped {addr:#05x}: pslverr {int(err)}, data {data:#x}")
        _, err, _, _ = await bench.access(addr, write=True, data=MASK32)
        if not err:
            problems.append(f"write to unmapped {addr:#05x}: no PSLVERR")
    for addr in sorted(read_only):
        _, err, _, _ = await bench.access(addr, write=True, data=MASK32)
        if not err:
            problems.append(f"write to read-only {addr:#05x}: no PSLVERR")
    # address bits 1:0 are ignored
    for addr in (REG["ID"], REG["STATS_WINDOW"], band_reg(1, "NOTCH"), 0x02C, 0x124):
        want = model.read(addr)
        for low in (1, 2, 3):
            data, err, _, _ = await bench.access(addr + low)
            if (data, err) != want:
                problems.append(f"read of {addr + low:#05x}: {data:#x}, pslverr {int(err)}, expected "
                                f"{want[0]:#x}, pslverr {int(want[1])}")
    # COMMIT is write-only and reads as zero without an error
    data, err, _, _ = await bench.access(REG["COMMIT"])
    if err or data:
        problems.append(f"read of COMMIT: pslverr {int(err)}, data {data:#x}")
    await compare_all(bench, model, problems)
    bench.check_tb(problems)
    check(problems, bench.log)


@cocotb.test()
async def test_staging_until_commit(dut):
    """Staged registers read back at once, and reach the band only with a commit naming it."""
    bench = Bench(dut, seed=4)
    await bench.start()
    problems = []
    # the gain code is the one staged field that shows live, through STATE
    for band, code in ((0, 17), (1, 201), (2, 96)):
        await bench.write(band_reg(band, "GAIN"), code)
        if await bench.read(band_reg(band, "GAIN")) != code:
            problems.append(f"band {band}: GAIN does not read back the staged code")
        state = await bench.read(band_reg(band, "STATE"))
        if state >> 8 != am.RESET_GAIN:
            problems.append(f"band {band}: gain code {state >> 8} before the commit")
    await bench.write(REG["COMMIT"], 0x2)
    for band in range(3):
        state = await bench.read(band_reg(band, "STATE"))
        if state >> 8 != am.RESET_GAIN:
            problems.append(f"band {band}: gain code {state >> 8} after a commit without LOAD_GAIN")
    # the commit applies at the next frame, so one strobe is played
    await bench.write(REG["COMMIT"], 0x15)
    run = await bench.play(*zeros(1), [9])
    expected = bench.expect(run)
    for band, code in ((0, 17), (1, am.RESET_GAIN), (2, 96)):
        state = await bench.read(band_reg(band, "STATE"))
        if state >> 8 != code:
            problems.append(f"band {band}: gain code {state >> 8} after COMMIT 0x15, expected {code}")
    bench.check_outputs(run, expected, problems)
    bench.check_tb(problems)
    check(problems, bench.log)


def zeros(count):
    return np.zeros((count, 3), dtype=np.int64), np.zeros((count, 3), dtype=np.int64)


@cocotb.test()
async def test_access_first_cycle_after_reset(dut):
    """An access started in the first cycle after rst_ni rises is held until the internal reset ends."""
    bench = Bench(dut, seed=5)
    await bench.start()
    problems = []
    for write, addr, data in ((True, REG["IRQ_ENABLE"], 0x2A), (False, REG["ID"], 0)):
        await bench.edge()
        dut.rst_n.value = 0
        await bench.cycles(5)
        # rst_n and the setup phase go up together
        dut.rst_n.value = 1
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_pwdata.value = data
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        rise = bench.now()
        bench.after_reset(rise)
        await bench.edge()
        dut.s_apb_penable.value = 1
        done = None
        for _ in range(10):
            await FallingEdge(dut.clk)
            if int(dut.s_apb_pready.value):
                done = bench.now()
                break
        if done is None:
            problems.append(f"{'write' if write else 'read'} after reset: no pready within 10 cycles")
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            dut.s_apb_pwrite.value = 0
            continue
        rdata = int(dut.s_apb_prdata.value)
        err = int(dut.s_apb_pslverr.value)
        await bench.edge()
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        # the apb master leaves pwrite alone on a read
        dut.s_apb_pwrite.value = 0
        if done < rise + 2:
            problems.append(f"access after reset completed in cycle {done}, inside the internal reset")
        if err:
            problems.append("access after reset answered PSLVERR")
        if not write and rdata != am.ID_VALUE:
            problems.append(f"ID read after reset: {rdata:#x}")
        if write:
            value = await bench.read(addr)
            if value != data:
                problems.append(f"write of {data:#x} to {addr:#x} with its setup phase in cycle {rise}, when "
                                f"rst_n rose, completed in cycle {done}, but the register reads {value:#x}")
    bench.check_tb(problems)
    check(problems, bench.log)


@cocotb.test()
async def test_out_index(dut):
    """OUT_INDEX counts output strobes, and reading the low word latches the high word."""
    bench = Bench(dut, seed=6)
    await bench.start()
    problems = []
    count = 700
    adc_i, adc_q = zeros(count)
    gaps = bench.rng.integers(9, 14, size=count)
    start = bench.now() + 60
    cycles = start + np.concatenate([[0], np.cumsum(gaps[:-1])])
    # reads placed clear of the output strobes, so the count is exact
    commands = []
    for k in (0, 1, 100, 431, 699):
        at = int(cycles[k]) + am.OUT_DELAY + 2
        commands.append(Command(at, REG["OUT_INDEX_LO"], write=False, tag=k + 1))
        commands.append(Command(at + 2, REG["OUT_INDEX_HI"], write=False, tag=0))
    run = bench.prepare(adc_i, adc_q, gaps, start, commands)
    await bench.play_and_check(run, problems, tb=False)
    for cmd in run.commands:
        if cmd.rdata != cmd.tag or cmd.pslverr:
            problems.append(f"{cmd.addr:#x} read in cycle {cmd.done}: {cmd.rdata}, expected {cmd.tag}")
    if await bench.read(REG["OUT_INDEX_LO"]) != count or await bench.read(REG["OUT_INDEX_HI"]) != 0:
        problems.append("OUT_INDEX after the run")
    bench.check_tb(problems)
    check(problems, bench.log)
