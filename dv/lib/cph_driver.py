import math

from cocotb.triggers import FallingEdge, RisingEdge, Timer

import cph_records

# register map, byte addresses
REG = {
    "ID": 0x000, "CTRL": 0x004, "STATUS": 0x008, "IRQ_ENABLE": 0x00C, "CMD": 0x010, "CMD_ERR": 0x014,
    "RX_TIME_LO": 0x018, "RX_TIME_HI": 0x01C, "RING_BASE_LO": 0x020, "RING_BASE_HI": 0x024,
    "RING_SIZE": 0x028, "RING_WR": 0x02C, "RING_RD": 0x030, "COAL_THRESHOLD": 0x034,
    "COAL_TIMEOUT": 0x038, "DROP_DUMP": 0x040, "DROP_MEAS": 0x044, "DROP_ACQ": 0x048,
    "DROP_MARK": 0x04C, "OVERRUNS": 0x050,
    "TIC_PERIOD": 0x080, "TIC_START_LO": 0x084, "TIC_START_HI": 0x088, "PPS_OFFSET": 0x08C,
    "PPS_OFFSET_FRAC": 0x090, "PPS_WIDTH": 0x094, "PPS_TICS": 0x098, "TIC_COUNT": 0x09C,
    "TIC_SKIPPED": 0x0A0, "MARK_COUNT": 0x0A4, "MARK_OVERRUN": 0x0A8,
    "ACQ_CFG": 0x0C0, "ACQ_G2": 0x0C4, "ACQ_DOPP_START": 0x0C8, "ACQ_DOPP_STEP": 0x0CC,
    "ACQ_DOPP_COUNT": 0x0D0, "ACQ_STATUS": 0x0D4, "ACQ_CAP_LO": 0x0D8, "ACQ_CAP_HI": 0x0DC,
    "ACQ_CYCLES": 0x0E0,
    "CH_SIG": 0x100, "CH_CODE0": 0x104, "CH_CODE1": 0x108, "CH_CODE2": 0x10C, "CH_CODE_LEN": 0x110,
    "CH_SHORT_LEN": 0x114, "CH_NH_DATA": 0x118, "CH_NH_PILOT": 0x11C, "CH_HALF_SPACING": 0x120,
    "CH_CARR_FCW": 0x124, "CH_CODE_FCW": 0x128, "CH_SLEW_CHIPS": 0x12C, "CH_SLEW_FRAC": 0x130,
    "CH_COH": 0x134, "LOOP_CTRL": 0x140, "LOOP_COEF0": 0x144,
    "AGC_WINDOW": 0x200, "AGC_STATUS": 0x204, "AGC_HIST": 0x300,
}

# a bench handshake or access that takes longer than this has hung
HANDSHAKE_CYCLES = 2000

CHAN_BASE = 0x1000
CHAN_STRIDE = 0x40
CHAN_REG = {"STATE": 0x00, "EPOCH": 0x04, "APPLIED_EPOCH": 0x08, "REPLACED": 0x0C, "START_LO": 0x10,
            "START_HI": 0x14, "SLEW_LEFT": 0x18, "LOOP_STATUS": 0x1C, "CARR_FCW": 0x20,
            "CODE_FCW": 0x24, "LOST": 0x28}

OP_OPEN = 1
OP_CLOSE = 2
OP_STEER = 3
OP_LOOPS = 4
OP_TIC = 5
OP_ACQ = 6
OP_ACQ_ABORT = 7

ST_RECORD = 0
ST_RING_ERROR = 1
ST_RING_DROP = 2
ST_CMD_ERROR = 3
ST_OVERRUN = 4
ST_TIC = 5
ST_MARK = 6
ST_ACQ_DONE = 7
ST_AGC = 8
ST_TIC_SKIP = 9
ST_DUMP_LOST = 10

MASK32 = (1 << 32) - 1


def cmd_word(op, chan=0, enable=False):
    return (op & 0xF) | (chan & 0x3F) << 8 | int(enable) << 16


def slew_words(slew):
    """SLEW_CHIPS and SLEW_FRAC of a slew in chips: -0.25 gives -1 and 0xC0000000."""
    if isinstance(slew, tuple):
        return slew[0] & MASK32, slew[1] & MASK32
    whole = math.floor(slew)
    frac = int(round((slew - whole) * 2**32))
    if frac == 1 << 32:
        whole, frac = whole + 1, 0
    return whole & MASK32, frac


class CphDriver:
    def __init__(self, dut, apb, ram, period_ns=2):
        self.dut = dut
        self.apb = apb
        self.ram = ram
        self.period_ns = period_ns
        self.ring_base = 0
        self.ring_size = 0
        self.ring_rd = 0

    # register access

    async def write(self, addr, value, error=False):
        await self.apb.write(addr, value & MASK32, error_expected=error)

    async def read(self, addr, error=False):
        data = await self.apb.read(addr, error_expected=error)
        return int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else int(data)

    async def probe(self, addr, write=False, data=0, limit=2000):
        """One APB access driven directly, for accesses that may fail; returns (rdata, pslverr)."""
        dut = self.dut
        await self.apb.wait()
        await RisingEdge(dut.clk)
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_pwdata.value = data & MASK32
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if int(dut.s_apb_pready.value):
                break
        else:
            raise TimeoutError(f"no PREADY for {addr:#06x}")
        result = int(dut.s_apb_prdata.value), bool(int(dut.s_apb_pslverr.value))
        await RisingEdge(dut.clk)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        return result

    async def reg(self, name):
        return await self.read(REG[name])

    async def chan_reg(self, chan, name):
        return await self.read(CHAN_BASE + CHAN_STRIDE * chan + CHAN_REG[name])

    async def command(self, op, chan=0, enable=False, error=False):
        """Execute a command; returns the cycle W in which its access phase completed."""
        await self.write(REG["CMD"], cmd_word(op, chan, enable), error=error)
        # the tb notes W at the edge that ends the access, after the host returns
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        return int(self.dut.cmd_done_cycle.value)

    async def command_at(self, setup_cycle, op, chan=0, enable=False):
        """CMD write whose setup phase is in setup_cycle; returns the completion cycle W."""
        dut = self.dut
        dut.timed_cycle.value = setup_cycle
        dut.timed_addr.value = REG["CMD"]
        dut.timed_data.value = cmd_word(op, chan, enable)
        dut.timed_arm.value = 1
        await RisingEdge(dut.clk)
        dut.timed_arm.value = 0
        await RisingEdge(dut.clk)
        if int(dut.cycle.value) >= setup_cycle:
            raise RuntimeError(f"timed command for cycle {setup_cycle} armed too late")
        await self.wait_cycle(setup_cycle)
        await self.wait_idle(dut.timed_busy, "timed command")
        return int(dut.cmd_done_cycle.value)

    async def wait_idle(self, busy, what, limit=HANDSHAKE_CYCLES):
        """Return at the first edge with the busy flag low; fail after limit cycles."""
        for _ in range(limit):
            if not int(busy.value):
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{what} still busy after {limit} cycles, in cycle {int(self.dut.cycle.value)}")

    async def wait_cycle(self, cycle):
        """Return shortly after the edge that starts the given cycle."""
        now = int(self.dut.cycle.value)
        if cycle - now > 2:
            await Timer((cycle - now - 2) * self.period_ns, unit="ns")
        while int(self.dut.cycle.value) < cycle:
            await RisingEdge(self.dut.clk)

    # channels

    async def stage_open(self, sig, band, code0, code1, code2=0, code_len=1023, short_len=1023,
                         nh_data=0, nh_pilot=0, carr_fcw=0, code_fcw=0, half_spacing=1 << 31,
                         rec_en=True):
        await self.write(REG["CH_SIG"], sig | band << 2 | int(rec_en) << 4)
        await self.write(REG["CH_CODE0"], code0)
        await self.write(REG["CH_CODE1"], code1)
        await self.write(REG["CH_CODE2"], code2)
        await self.write(REG["CH_CODE_LEN"], code_len)
        await self.write(REG["CH_SHORT_LEN"], short_len)
        await self.write(REG["CH_NH_DATA"], nh_data)
        await self.write(REG["CH_NH_PILOT"], nh_pilot)
        await self.write(REG["CH_HALF_SPACING"], half_spacing)
        await self.write(REG["CH_CARR_FCW"], carr_fcw)
        await self.write(REG["CH_CODE_FCW"], code_fcw)

    async def stage_cfg(self, cfg):
        await self.stage_open(cfg.sig, cfg.band, cfg.code0, cfg.code1, cfg.code2, cfg.code_len,
                              cfg.short_len, cfg.nh_data, cfg.nh_pilot, cfg.carr_fcw, cfg.code_fcw,
                              cfg.half_spacing, cfg.rec_en)

    async def chan_open(self, chan, cfg=None, error=False, **kwargs):
        if cfg is not None:
            await self.stage_cfg(cfg)
        else:
            await self.stage_open(**kwargs)
        return await self.command(OP_OPEN, chan, error=error)

    async def chan_close(self, chan, error=False):
        return await self.command(OP_CLOSE, chan, error=error)

    async def stage_steer(self, carr_fcw, code_fcw, slew_chips=0, coh=None, sec=None):
        whole, frac = slew_words(slew_chips)
        coh_word = 0
        if coh is not None:
            coh_word |= (coh & 7) | 1 << 3
        if sec is not None:
            coh_word |= (sec & 0x1F) << 4 | 1 << 9
        await self.write(REG["CH_CARR_FCW"], carr_fcw)
        await self.write(REG["CH_CODE_FCW"], code_fcw)
        await self.write(REG["CH_SLEW_CHIPS"], whole)
        await self.write(REG["CH_SLEW_FRAC"], frac)
        await self.write(REG["CH_COH"], coh_word)

    async def chan_steer(self, chan, carr_fcw, code_fcw, slew_chips=0, coh=None, sec=None,
                         at_cycle=None, error=False):
        """Post an update; returns the cycle W in which the CMD access completed."""
        await self.stage_steer(carr_fcw, code_fcw, slew_chips, coh, sec)
        if at_cycle is not None:
            return await self.command_at(at_cycle, OP_STEER, chan)
        return await self.command(OP_STEER, chan, error=error)

    async def loops(self, chan, enable=True, ctrl=1, coefs=None, error=False):
        if enable:
            if coefs is None:
                try:
                    import cph_loopcoef
                    coefs = cph_loopcoef.loops(15.0, 5.0, 1.0)[1]
                except ImportError:
                    coefs = [0] * 8
            await self.write(REG["LOOP_CTRL"], ctrl)
            for k, coef in enumerate(coefs):
                await self.write(REG["LOOP_COEF0"] + 4 * k, coef)
        return await self.command(OP_LOOPS, chan, enable=enable, error=error)

    # time

    async def tic(self, period, start, pps_offset=0, pps_frac=0, pps_width=1, pps_tics=0,
                  enable=True):
        await self.write(REG["TIC_PERIOD"], period)
        await self.write(REG["TIC_START_LO"], start & MASK32)
        await self.write(REG["TIC_START_HI"], start >> 32)
        await self.write(REG["PPS_OFFSET"], pps_offset)
        await self.write(REG["PPS_OFFSET_FRAC"], pps_frac)
        await self.write(REG["PPS_WIDTH"], pps_width)
        await self.write(REG["PPS_TICS"], pps_tics)
        return await self.command(OP_TIC, enable=enable)

    async def rx_time(self):
        low = await self.reg("RX_TIME_LO")
        return (await self.reg("RX_TIME_HI")) << 32 | low

    # acquisition

    async def acq(self, band=0, g2=0, dopp_start=0, dopp_step=0, dopp_count=1, coh=0, ncoh=1,
                  shift=0, capture=True, error=False):
        await self.write(REG["ACQ_CFG"], band | (shift & 0xF) << 2 | (coh & 3) << 6 |
                         (ncoh & 7) << 8 | int(capture) << 11)
        await self.write(REG["ACQ_G2"], g2)
        await self.write(REG["ACQ_DOPP_START"], dopp_start)
        await self.write(REG["ACQ_DOPP_STEP"], dopp_step)
        await self.write(REG["ACQ_DOPP_COUNT"], dopp_count)
        return await self.command(OP_ACQ, error=error)

    # ring

    async def ring_setup(self, base, size, threshold=0, timeout=0, enable=True):
        self.ring_base = base
        self.ring_size = size
        self.ring_rd = 0
        await self.write(REG["CTRL"], 0)
        await self.write(REG["RING_BASE_LO"], base & MASK32)
        await self.write(REG["RING_BASE_HI"], base >> 32)
        await self.write(REG["RING_SIZE"], size)
        await self.write(REG["RING_RD"], 0)
        await self.write(REG["COAL_THRESHOLD"], threshold)
        await self.write(REG["COAL_TIMEOUT"], timeout)
        if enable:
            await self.write(REG["CTRL"], 1)

    async def ring_restart(self):
        self.ring_rd = 0
        await self.write(REG["STATUS"], 1 << ST_RING_ERROR)
        await self.write(REG["CTRL"], 0)
        await self.write(REG["RING_RD"], 0)
        await self.write(REG["CTRL"], 1)

    def ring_slot(self, index):
        addr = self.ring_base + cph_records.RECORD_BYTES * index
        return bytes(self.ram.read(addr, cph_records.RECORD_BYTES))

    async def read_records(self, consume=True):
        """Records between RING_RD and RING_WR, oldest first."""
        write_index = await self.reg("RING_WR")
        records = []
        index = self.ring_rd
        while index != write_index:
            records.append(cph_records.parse(self.ring_slot(index)))
            index = (index + 1) % self.ring_size
        if consume and records:
            self.ring_rd = index
            await self.write(REG["RING_RD"], index)
        return records
