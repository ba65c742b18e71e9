import cocotb
from cocotb.triggers import ClockCycles

from test_host import (ACQ_CAP_HI, ACQ_CAP_LO, ACQ_CFG, ACQ_CYCLES, ACQ_DOPP_COUNT, ACQ_DOPP_START,
                       ACQ_DOPP_STEP, ACQ_G2, ACQ_STATUS, ACQ_STATUS_T, CH_HALF_SPACING, CH_SIG, CHAN_CMD,
                       CHAN_OPEN, CMD_ERR, ERR_ARGUMENT, ERR_BUILD, ERR_CLOSED, ID, LOOP_COEF0, LOOP_CTRL,
                       OP_ACQ, OP_ACQ_ABORT, OP_CLOSE, OP_LOOPS, OP_OPEN, SLOT_CFG, STATUS, Env, check,
                       command, expect_reject, stage_channel)

# this module runs on the build with L2C, L5, acquisition and loops left out
ACQ_REGS = [ACQ_CFG, ACQ_G2, ACQ_DOPP_START, ACQ_DOPP_STEP, ACQ_DOPP_COUNT]
LOOP_REGS = [LOOP_CTRL] + [LOOP_COEF0 + 4 * k for k in range(8)]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_reduced_build(dut):
    env = Env(dut)
    await env.start()

    expected_id = (0xC9A5 << 16) | (4 << 12) | 1
    got = await env.read(ID)
    check(got == expected_id, f"ID 0x{got:08x}, expected 0x{expected_id:08x}")

    # left-out registers accept writes and read as zero
    dut.acq_status.value = ACQ_STATUS_T.pack(busy=1, capturing=1, snapshot_valid=1,
                                             capture_start=0x0000_0012_3456_789A, search_cycles=0x777)
    for address in ACQ_REGS + LOOP_REGS:
        await env.write(address, 0xFFFFFFFF)
    for address in ACQ_REGS + LOOP_REGS + [ACQ_STATUS, ACQ_CAP_LO, ACQ_CAP_HI, ACQ_CYCLES]:
        value = await env.read(address)
        check(value == 0, f"0x{address:03x} reads 0x{value:08x} in the reduced build")

    # OPEN of a left-out signal, build beats argument
    staged = await stage_channel(env, sig=0, band=0)
    for sig in (1, 2):
        await env.write(CH_SIG, sig | (sig << 2) | (1 << 4))
        await expect_reject(env, OP_OPEN, 3, ERR_BUILD)
    await env.write(CH_HALF_SPACING, 0)
    await expect_reject(env, OP_OPEN, 3, ERR_BUILD)
    await env.write(CH_SIG, 0)
    await expect_reject(env, OP_OPEN, 3, ERR_ARGUMENT)
    await env.write(CH_HALF_SPACING, staged[CH_HALF_SPACING])

    # C/A still opens, on any band
    for band in (0, 1, 2):
        env.cmd_log.clear()
        await env.write(CH_SIG, band << 2)
        await command(env, OP_OPEN, 3 + band)
        await ClockCycles(dut.clk, 2)
        fields = CHAN_CMD.unpack(env.cmd_log[-1][1])
        cfg = SLOT_CFG.unpack(fields["cfg"])
        check(fields["op"] == CHAN_OPEN and cfg["sig"] == 0 and cfg["band"] == band, f"C/A OPEN on band {band}")

    # loops, on or off, and acquisition are rejected, a closed channel reports closed first
    await expect_reject(env, OP_LOOPS, 3, ERR_BUILD, enable=1)
    await expect_reject(env, OP_LOOPS, 3, ERR_BUILD, enable=0)
    await expect_reject(env, OP_LOOPS, 20, ERR_CLOSED, enable=1)
    dut.acq_status.value = 0
    await expect_reject(env, OP_ACQ, 0, ERR_BUILD)
    await expect_reject(env, OP_ACQ_ABORT, 0, ERR_BUILD)
    await command(env, OP_CLOSE, 3)

    check(not env.loop_cfg_log and not env.acq_log, "loop or acquisition output in the reduced build")
    check(await env.read(STATUS) == 0, "status clean")
    check(await env.read(CMD_ERR) == 0, "CMD_ERR clean")
