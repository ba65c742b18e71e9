import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge

from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiWriteBus, AxiRamWrite

PERIOD_NS = 2
# limits in clock cycles, far above the slowest passing case
PREADY_CYCLES = 100
EVENT_CYCLES = 2000

# register map
ID = 0x000
CTRL = 0x004
STATUS = 0x008
IRQ_ENABLE = 0x00C
CMD = 0x010
CMD_ERR = 0x014
RX_TIME_LO = 0x018
RX_TIME_HI = 0x01C
RING_BASE_LO = 0x020
RING_BASE_HI = 0x024
RING_SIZE = 0x028
RING_WR = 0x02C
RING_RD = 0x030
COAL_THRESHOLD = 0x034
COAL_TIMEOUT = 0x038
DROP_DUMP = 0x040
DROP_MEAS = 0x044
DROP_ACQ = 0x048
DROP_MARK = 0x04C
OVERRUNS = 0x050
TIC_PERIOD = 0x080
TIC_START_LO = 0x084
TIC_START_HI = 0x088
PPS_OFFSET = 0x08C
PPS_OFFSET_FRAC = 0x090
PPS_WIDTH = 0x094
PPS_TICS = 0x098
TIC_COUNT = 0x09C
TIC_SKIPPED = 0x0A0
MARK_COUNT = 0x0A4
MARK_OVERRUN = 0x0A8
ACQ_CFG = 0x0C0
ACQ_G2 = 0x0C4
ACQ_DOPP_START = 0x0C8
ACQ_DOPP_STEP = 0x0CC
ACQ_DOPP_COUNT = 0x0D0
ACQ_STATUS = 0x0D4
ACQ_CAP_LO = 0x0D8
ACQ_CAP_HI = 0x0DC
ACQ_CYCLES = 0x0E0
CH_SIG = 0x100
CH_CODE0 = 0x104
CH_CODE1 = 0x108
CH_CODE2 = 0x10C
CH_CODE_LEN = 0x110
CH_SHORT_LEN = 0x114
CH_NH_DATA = 0x118
CH_NH_PILOT = 0x11C
CH_HALF_SPACING = 0x120
CH_CARR_FCW = 0x124
CH_CODE_FCW = 0x128
CH_SLEW_CHIPS = 0x12C
CH_SLEW_FRAC = 0x130
CH_COH = 0x134
LOOP_CTRL = 0x140
LOOP_COEF0 = 0x144
AGC_WINDOW = 0x200
AGC_STATUS = 0x204
AGC_HIST = 0x300
CHAN_BASE = 0x1000

OP_OPEN, OP_CLOSE, OP_STEER, OP_LOOPS, OP_TIC, OP_ACQ, OP_ACQ_ABORT = range(1, 8)
CHAN_NOP, CHAN_OPEN, CHAN_CLOSE, CHAN_STEER, CHAN_LOOPS_ON, CHAN_LOOPS_OFF = range(6)
ERR_OPCODE, ERR_CHANNEL, ERR_CLOSED, ERR_LOOP_MODE, ERR_BUILD, ERR_BUSY, ERR_ARGUMENT = range(1, 8)

ST_RECORD, ST_RING_ERROR, ST_RING_DROP, ST_CMD_ERROR, ST_OVERRUN = 0, 1, 2, 3, 4
ST_TIC, ST_MARK, ST_ACQ_DONE, ST_AGC, ST_TIC_SKIP, ST_DUMP_LOST = 5, 6, 7, 8, 9, 10

REC_DUMP, REC_MEAS, REC_ACQ, REC_MARK = 1, 2, 3, 4
NUM_CHANNELS = 36
RING_BASE = 0x12_3400_0000


class Layout:
    """Packed struct layout, fields listed from the most significant end."""

    def __init__(self, *fields):
        self.width = sum(width for _, width in fields)
        self.fields = {}
        position = self.width
        for name, width in fields:
            position -= width
            self.fields[name] = (position, width)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            position, width = self.fields[name]
            word |= (value & ((1 << width) - 1)) << position
        return word

    def unpack(self, word):
        return {name: (word >> pos) & ((1 << width) - 1) for name, (pos, width) in self.fields.items()}


SLOT_CFG = Layout(("enable", 1), ("sig", 2), ("band", 2), ("rec_en", 1), ("code0", 27), ("code1", 27),
                  ("code2", 13), ("code_len", 20), ("short_len", 20), ("nh_data", 20), ("nh_pilot", 20),
                  ("half_spacing", 32))
UPDATE = Layout(("valid", 1), ("from_loop", 1), ("carr_fcw", 32), ("code_fcw", 32), ("slew_chips", 32),
                ("slew_frac", 32), ("coh_valid", 1), ("coh", 3), ("sec_valid", 1), ("sec_phase", 5))
CHAN_CMD = Layout(("op", 3), ("chan", 6), ("cfg", SLOT_CFG.width), ("update", UPDATE.width))
TIC_CFG = Layout(("period", 32), ("start", 64), ("pps_offset", 32), ("pps_offset_frac", 16),
                 ("pps_width", 32), ("pps_tics", 16))
ACQ_CFG_T = Layout(("band", 2), ("shift", 4), ("coh", 2), ("ncoh", 3), ("capture", 1), ("g2_init", 10),
                   ("dopp_start", 32), ("dopp_step", 32), ("dopp_count", 7))
ACQ_STATUS_T = Layout(("busy", 1), ("capturing", 1), ("snapshot_valid", 1), ("capture_start", 64),
                      ("search_cycles", 32))
LOOP_CFG = Layout(("ctrl", 32), ("coef", 256))
DUMP_HDR = Layout(("epoch", 32), ("rx_time", 64), ("carr_fcw_used", 32), ("code_fcw_used", 32),
                  ("carr_fcw_next", 32), ("code_fcw_next", 32), ("gen", 8), ("flags", 6), ("align", 18))
MBOX = Layout(("hdr", DUMP_HDR.width), ("sums", 384))
STREAM = Layout(("first", 1), ("last", 1), ("count", 8), ("data", 512))


def beats_to_int(beats):
    return sum((b & (2**64 - 1)) << (64 * k) for k, b in enumerate(beats))


def header(rtype, chan=0, flags=0, word=0, seq=0):
    return rtype | (chan << 4) | (flags << 10) | (seq << 16) | (word << 32)


def single(beats):
    return STREAM.pack(first=1, last=1, count=1, data=beats_to_int(beats))


def tic_set(index, channels, rx_time=0):
    """A TIC mark record and one measurement record per channel."""
    count = 1 + len(channels)
    records = [[header(REC_MARK, flags=1, word=index), rx_time, count << 32, 0, 0, 0, 0, 0]]
    for chan in channels:
        records.append([header(REC_MEAS, chan=chan, word=0x100 + chan), rx_time, (chan << 32) | 0x55,
                        0x1111 * chan, 0x2222, 0, index, 0])
    streams = []
    for k, beats in enumerate(records):
        streams.append(STREAM.pack(first=int(k == 0), last=int(k == count - 1), count=count,
                                   data=beats_to_int(beats)))
    return records, streams


def acq_record(index):
    return [header(REC_ACQ, word=index | (21 << 16)), 0x777, (5 << 32) | 1000 + index, 3, 4, 0x155, 0, 0]


def mark_record(index):
    return [header(REC_MARK, word=index), 0x888 + index, 17, 0, 0, 0, 0, 0]


def mbox_entry(chan, epoch, flags=0):
    sums = 0
    for k in range(6):
        i_sum = (chan * 1000 + epoch * 10 + k) & 0xFFFFFFFF
        q_sum = (-(chan * 1000 + epoch * 10 + k)) & 0xFFFFFFFF
        sums |= ((q_sum << 32) | i_sum) << (64 * k)
    hdr = DUMP_HDR.pack(epoch=epoch, rx_time=0x5000_0000 + 1000 * chan + epoch, carr_fcw_used=1, code_fcw_used=2,
                        carr_fcw_next=3, code_fcw_next=4, gen=chan, flags=flags)
    return MBOX.pack(hdr=hdr, sums=sums)


def dump_beats(chan, epoch, flags=0):
    beats = [header(REC_DUMP, chan=chan, flags=flags, word=epoch), 0x5000_0000 + 1000 * chan + epoch]
    for k in range(6):
        i_sum = (chan * 1000 + epoch * 10 + k) & 0xFFFFFFFF
        q_sum = (-(chan * 1000 + epoch * 10 + k)) & 0xFFFFFFFF
        beats.append((q_sum << 32) | i_sum)
    return beats


def with_seq(beats, seq):
    out = list(beats)
    out[0] = (out[0] & ~(0xFFFF << 16)) | ((seq & 0xFFFF) << 16)
    return out


class StreamSource:
    """valid/ready driver for one record stream of the unit under test."""

    def __init__(self, env, valid, ready, data):
        self.env = env
        self.valid = valid
        self.ready = ready
        self.data = data
        self.queue = deque()
        self.current = None
        self.sent = 0
        valid.value = 0
        data.value = 0
        cocotb.start_soon(self._run())

    def send(self, word):
        self.queue.append(word)

    async def _run(self):
        while True:
            await FallingEdge(self.env.clk)
            fire = self.current is not None and int(self.valid.value) and int(self.ready.value)
            await RisingEdge(self.env.clk)
            if fire:
                self.current = None
                self.sent += 1
            if self.current is None and self.queue:
                self.current = self.queue.popleft()
                self.data.value = self.current
                self.valid.value = 1
            elif self.current is None:
                self.valid.value = 0

    def reset(self):
        self.queue.clear()
        self.current = None
        self.valid.value = 0

    def idle(self):
        return not self.queue and not int(self.valid.value)


class FaultyRam(AxiRamWrite):
    """AxiRam write side that answers SLVERR for the record at a chosen address.

    A held record (address, event) waits for the event before it fails, and every burst behind it waits too.
    """

    fail_address = None
    held = None

    async def _write(self, address, data):
        if self.fail_address is not None and address == self.fail_address:
            self.fail_address = None
            raise ValueError("injected fault")
        if self.held is not None and address == self.held[0]:
            event = self.held[1]
            self.held = None
            await event.wait()
            raise ValueError("injected fault after a hold")
        await super()._write(address, data)


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.clk = dut.clk
        self.cycle = 0
        self.cmd_log = []
        self.loop_cfg_log = []
        self.tic_cmd_log = []
        self.acq_log = []
        self.aw_log = []

    async def start(self, faulty=False):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        for name in ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata",
                     "s_apb_pstrb", "s_apb_pprot", "dump_valid", "dump_chan", "dump_entry", "dump_lost",
                     "tic_event", "tic_skip", "mark_event", "acq_done", "agc_ready", "overrun", "tic_count",
                     "tic_skipped", "mark_count", "mark_lost", "agc_windows", "acq_status", "rx_time"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk, timeout_max=PREADY_CYCLES)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        ram_class = FaultyRam if faulty else AxiRamWrite
        self.ram = ram_class(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                             size=2**40)
        self.ram.log.setLevel("WARNING")
        self.tic = StreamSource(self, dut.tic_valid, dut.tic_ready, dut.tic_rec)
        self.mark = StreamSource(self, dut.mark_valid, dut.mark_ready, dut.mark_rec)
        self.acq = StreamSource(self, dut.acq_valid, dut.acq_ready, dut.acq_rec)
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._monitor())
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    async def _count(self):
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(self.clk)
            if int(dut.rst_n.value) == 0:
                continue
            if int(dut.cmd_valid.value):
                self.cmd_log.append((self.cycle, int(dut.cmd.value)))
            if int(dut.loop_cfg_valid.value):
                self.loop_cfg_log.append((self.cycle, int(dut.loop_cfg_chan.value), int(dut.loop_cfg.value)))
            if int(dut.tic_cmd.value):
                self.tic_cmd_log.append((self.cycle, int(dut.tic_enable.value), int(dut.tic_cfg.value)))
            if int(dut.acq_start.value) or int(dut.acq_abort.value):
                self.acq_log.append((self.cycle, int(dut.acq_start.value), int(dut.acq_abort.value),
                                     int(dut.acq_cfg.value)))
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.aw_log.append(int(dut.m_axi_awaddr.value))

    async def write(self, address, data, error=False):
        await self.apb.write(address, data & 0xFFFFFFFF, error_expected=error)

    async def read(self, address, error=False):
        return await self.apb.read(address, error_expected=error)

    async def pin_access(self, operations, align=True):
        """Back-to-back APB transfers driven by pin, one (write, address, data) each.

        Returns (cycle of the completing access phase, read data, slave error) per transfer.
        """
        dut = self.dut
        results = []
        if align:
            await ClockCycles(self.clk, 3)
        for write, address, data in operations:
            dut.s_apb_psel.value = 1
            dut.s_apb_penable.value = 0
            dut.s_apb_pwrite.value = int(write)
            dut.s_apb_paddr.value = address
            dut.s_apb_pwdata.value = data & 0xFFFFFFFF
            await RisingEdge(self.clk)
            dut.s_apb_penable.value = 1
            for _ in range(PREADY_CYCLES):
                await FallingEdge(self.clk)
                if int(dut.s_apb_pready.value):
                    break
            else:
                raise AssertionError(f"no pready for 0x{address:03x} within {PREADY_CYCLES} cycles")
            results.append((self.cycle, int(dut.s_apb_prdata.value), int(dut.s_apb_pslverr.value)))
            await RisingEdge(self.clk)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        return results

    async def pulse(self, signal):
        await RisingEdge(self.clk)
        signal.value = 1
        await RisingEdge(self.clk)
        signal.value = 0

    async def dump(self, chan, entry):
        dut = self.dut
        await RisingEdge(self.clk)
        dut.dump_valid.value = 1
        dut.dump_chan.value = chan
        dut.dump_entry.value = entry
        await RisingEdge(self.clk)
        dut.dump_valid.value = 0

    async def dumps(self, items):
        """Several dumps into the mailbox in one cycle each, back to back."""
        dut = self.dut
        await RisingEdge(self.clk)
        for chan, entry in items:
            dut.dump_valid.value = 1
            dut.dump_chan.value = chan
            dut.dump_entry.value = entry
            await RisingEdge(self.clk)
        dut.dump_valid.value = 0

    async def ring_setup(self, size, base=RING_BASE):
        await self.write(RING_BASE_LO, base & 0xFFFFFFFF)
        await self.write(RING_BASE_HI, base >> 32)
        await self.write(RING_SIZE, size)
        await self.write(RING_RD, 0)
        await self.write(CTRL, 1)
        self.base = base
        self.size = size

    def ring_record(self, slot):
        data = self.ram.read((self.base + 64 * slot) % self.ram.size, 64)
        return [int.from_bytes(data[8 * k:8 * k + 8], "little") for k in range(8)]

    async def settle(self, cycles=400):
        for _ in range(cycles // 20):
            await ClockCycles(self.clk, 20)
            if (self.tic.idle() and self.mark.idle() and self.acq.idle()
                    and int(self.dut.rec_pending.value) == 0 and not int(self.dut.m_axi_awvalid.value)
                    and not int(self.dut.m_axi_wvalid.value)):
                break
        else:
            raise AssertionError(f"no idle record path within {cycles} cycles")
        await ClockCycles(self.clk, 40)

    async def response(self):
        """Cycle of the next write response."""
        for _ in range(EVENT_CYCLES):
            if int(self.dut.m_axi_bvalid.value):
                return self.cycle
            await RisingEdge(self.clk)
        raise AssertionError(f"no write response within {EVENT_CYCLES} cycles")

    async def irq(self):
        await FallingEdge(self.clk)
        return int(self.dut.irq.value)

    async def wait_irq(self, limit=5000):
        start = self.cycle
        while not await self.irq():
            check(self.cycle - start < limit, f"no interrupt within {limit} cycles")
        return self.cycle - start

    async def drops(self):
        return [await self.read(a) for a in (DROP_DUMP, DROP_MEAS, DROP_ACQ, DROP_MARK)]


def release(channel):
    channel.clear_pause_generator()
    channel.pause = False


def check(condition, message):
    assert condition, message


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_register_access(dut):
    env = Env(dut)
    await env.start()

    expected_id = (0xC9A5 << 16) | (4 << 12) | (1 << 11) | (1 << 10) | (1 << 9) | (1 << 8) | 1
    check(await env.read(ID) == expected_id, "ID value")

    # reset values
    zero_regs = [CTRL, STATUS, IRQ_ENABLE, CMD, CMD_ERR, RX_TIME_LO, RX_TIME_HI, RING_BASE_LO, RING_BASE_HI,
                 RING_SIZE, RING_WR, RING_RD, COAL_THRESHOLD, COAL_TIMEOUT, DROP_DUMP, DROP_MEAS, DROP_ACQ,
                 DROP_MARK, OVERRUNS, TIC_PERIOD, TIC_START_LO, TIC_START_HI, PPS_OFFSET, PPS_OFFSET_FRAC,
                 PPS_WIDTH, PPS_TICS, TIC_COUNT, TIC_SKIPPED, MARK_COUNT, MARK_OVERRUN, ACQ_CFG, ACQ_G2,
                 ACQ_DOPP_START, ACQ_DOPP_STEP, ACQ_DOPP_COUNT, ACQ_STATUS, ACQ_CAP_LO, ACQ_CAP_HI, ACQ_CYCLES,
                 CH_SIG, CH_CODE0, CH_CODE1, CH_CODE2, CH_CODE_LEN, CH_SHORT_LEN, CH_NH_DATA, CH_NH_PILOT,
                 CH_HALF_SPACING, CH_CARR_FCW, CH_CODE_FCW, CH_SLEW_CHIPS, CH_SLEW_FRAC, CH_COH, LOOP_CTRL,
                 AGC_WINDOW, AGC_STATUS] + [LOOP_COEF0 + 4 * k for k in range(8)]
    for address in zero_regs:
        value = await env.read(address)
        check(value == 0, f"reset value of 0x{address:03x} is 0x{value:08x}")

    # read-write registers and their implemented bits
    rw_masks = {IRQ_ENABLE: 0x7FF, RING_BASE_LO: 0xFFFFFFC0, RING_BASE_HI: 0xFFFFFFFF, RING_SIZE: 0xFFFFFF,
                RING_RD: 0xFFFFFF, COAL_THRESHOLD: 0xFFFFFFFF, COAL_TIMEOUT: 0xFFFFFFFF, TIC_PERIOD: 0xFFFFFFFF,
                TIC_START_LO: 0xFFFFFFFF, TIC_START_HI: 0xFFFFFFFF, PPS_OFFSET: 0xFFFFFFFF,
                PPS_OFFSET_FRAC: 0xFFFF, PPS_WIDTH: 0xFFFFFFFF, PPS_TICS: 0xFFFF, ACQ_CFG: 0xFFF, ACQ_G2: 0x3FF,
                ACQ_DOPP_START: 0xFFFFFFFF, ACQ_DOPP_STEP: 0xFFFFFFFF, ACQ_DOPP_COUNT: 0x7F, CH_SIG: 0x1F,
                CH_CODE0: 0x7FFFFFF, CH_CODE1: 0x7FFFFFF, CH_CODE2: 0x1FFF, CH_CODE_LEN: 0xFFFFF,
                CH_SHORT_LEN: 0xFFFFF, CH_NH_DATA: 0xFFFFF, CH_NH_PILOT: 0xFFFFF, CH_HALF_SPACING: 0xFFFFFFFF,
                CH_CARR_FCW: 0xFFFFFFFF, CH_CODE_FCW: 0xFFFFFFFF, CH_SLEW_CHIPS: 0xFFFFFFFF,
                CH_SLEW_FRAC: 0xFFFFFFFF, CH_COH: 0x3FF, LOOP_CTRL: 0xFFFFFFFF, AGC_WINDOW: 0xFFFFFFFF}
    for k in range(8):
        rw_masks[LOOP_COEF0 + 4 * k] = 0xFFFFFFFF
    for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A):
        for address, mask in rw_masks.items():
            await env.write(address, pattern ^ address)
        for address, mask in rw_masks.items():
            value = await env.read(address)
            check(value == (pattern ^ address) & mask, f"readback of 0x{address:03x}: 0x{value:08x}")
    check(int(dut.agc_window.value) == (0x5A5A5A5A ^ AGC_WINDOW), "AGC window output")
    for address in rw_masks:
        await env.write(address, 0)

    # read-only registers ignore writes, CMD reads as zero
    dut.tic_count.value = 0x11
    dut.tic_skipped.value = 0x22
    dut.mark_count.value = 0x33
    dut.mark_lost.value = 0x44
    dut.agc_windows.value = 0x55
    dut.acq_status.value = ACQ_STATUS_T.pack(busy=1, capturing=0, snapshot_valid=1,
                                             capture_start=0x0000_00AB_1234_5678, search_cycles=0x66)
    for address in (RING_WR, DROP_DUMP, DROP_MEAS, DROP_ACQ, DROP_MARK, OVERRUNS, TIC_COUNT, TIC_SKIPPED,
                    MARK_COUNT, MARK_OVERRUN, ACQ_STATUS, ACQ_CYCLES, AGC_STATUS, RX_TIME_HI, ID):
        before = await env.read(address)
        await env.write(address, 0xFFFFFFFF)
        check(await env.read(address) == before, f"read-only 0x{address:03x} changed by a write")
    check(await env.read(TIC_COUNT) == 0x11, "TIC_COUNT")
    check(await env.read(TIC_SKIPPED) == 0x22, "TIC_SKIPPED")
    check(await env.read(MARK_COUNT) == 0x33, "MARK_COUNT")
    check(await env.read(MARK_OVERRUN) == 0x44, "MARK_OVERRUN")
    check(await env.read(AGC_STATUS) == 0x55, "AGC_STATUS")
    check(await env.read(ACQ_STATUS) == 0x5, "ACQ_STATUS")
    check(await env.read(ACQ_CYCLES) == 0x66, "ACQ_CYCLES")
    await env.write(CMD_ERR, 0)
    check(await env.read(CMD) == 0, "CMD reads as zero")

    # unmapped addresses
    for address in (0x03C, 0x054, 0x07C, 0x0AC, 0x0E4, 0x138, 0x13C, 0x164, 0x208, 0x2FC, 0x480, 0x1000 + 0x2C,
                    0x1000 + 35 * 0x40 + 0x3C, 0x1900, 0x2000, 0x8000, 0xFFFC):
        await env.read(address, error=True)
        await env.write(address, 0x12345678, error=True)
    check(await env.read(CMD_ERR) == 0, "unmapped access left CMD_ERR alone")

    # wide values latch their high word on the low-word read
    dut.rx_time.value = 0x0000_0012_3456_789A
    await RisingEdge(dut.clk)
    check(await env.read(RX_TIME_LO) == 0x3456789A, "RX_TIME_LO")
    dut.rx_time.value = 0x0000_0099_0000_0001
    check(await env.read(RX_TIME_HI) == 0x12, "RX_TIME_HI latched at the low read")
    check(await env.read(RX_TIME_LO) == 1, "RX_TIME_LO second read")
    check(await env.read(RX_TIME_HI) == 0x99, "RX_TIME_HI second latch")
    check(await env.read(ACQ_CAP_LO) == 0x12345678, "ACQ_CAP_LO")
    dut.acq_status.value = 0
    check(await env.read(ACQ_CAP_HI) == 0xAB, "ACQ_CAP_HI latched")

    # channel status window
    for chan in (0, 5, 17, 30, 35):
        state = (chan & 0x1F) | (((chan + 1) & 0xFF) << 8)
        expected = {0x00: state, 0x04: 0x1000 + chan, 0x08: 0x2000 + chan, 0x0C: 0x30 + chan,
                    0x10: 0xB0000000 + chan, 0x14: 0xA0000000 + chan, 0x18: (-chan) & 0xFFFFFFFF,
                    0x1C: (0x100 + chan) | ((chan & 0x1F) << 16) | ((chan & 0x1F) << 21)
                          | (((chan >> 5) & 1) << 26),
                    0x20: 0xC0000000 + chan, 0x24: 0xD0000000 + chan, 0x28: 0x40 + chan}
        for offset, value in expected.items():
            got = await env.read(CHAN_BASE + 0x40 * chan + offset)
            check(got == value, f"channel {chan} offset 0x{offset:02x}: 0x{got:08x} != 0x{value:08x}")

    # histogram window
    for band, q_part, bin_index in ((0, 0, 0), (0, 1, 15), (1, 0, 7), (2, 1, 8), (2, 1, 15)):
        got = await env.read(AGC_HIST + 0x80 * band + 0x40 * q_part + 4 * bin_index)
        check(got == (0x4A000000 | (band << 8) | (q_part << 4) | bin_index), f"histogram {band} {q_part} {bin_index}")

    # overruns count and set their status bit
    for _ in range(3):
        await env.pulse(dut.overrun)
    check(await env.read(OVERRUNS) == 3, "OVERRUNS")
    check(await env.read(STATUS) == (1 << ST_OVERRUN), "overrun status")
    await env.write(STATUS, 1 << ST_OVERRUN)
    check(await env.read(STATUS) == 0, "overrun status cleared")


async def stage_channel(env, sig=2, band=2, rec_en=1, half=0x40000000):
    values = {CH_SIG: sig | (band << 2) | (rec_en << 4), CH_CODE0: 0x1FFF, CH_CODE1: 0x0ABCDEF, CH_CODE2: 0x1234,
              CH_CODE_LEN: 10230, CH_SHORT_LEN: 8190, CH_NH_DATA: 0x35035, CH_NH_PILOT: 0x0AB12,
              CH_HALF_SPACING: half, CH_CARR_FCW: 0xFFFF0123, CH_CODE_FCW: 0x41789ABC, CH_SLEW_CHIPS: 0xFFFFFFFE,
              CH_SLEW_FRAC: 0xC0000000, CH_COH: 0x2 | (1 << 3) | (7 << 4) | (1 << 9)}
    for address, value in values.items():
        await env.write(address, value)
    return values


async def command(env, op, chan=0, enable=0, error=False):
    await env.write(CMD, op | (chan << 8) | (enable << 16), error=error)


async def expect_reject(env, op, chan, code, enable=0):
    await command(env, op, chan, enable, error=True)
    value = await env.read(CMD_ERR)
    check(value == (code | (op << 4) | ((chan & 0x3F) << 8)), f"CMD_ERR 0x{value:04x} for op {op} chan {chan}")
    check((await env.read(STATUS)) & (1 << ST_CMD_ERROR), "command error status")
    await env.write(CMD_ERR, 0)
    await env.write(STATUS, 1 << ST_CMD_ERROR)
    check(await env.read(CMD_ERR) == 0, "CMD_ERR cleared by a write")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_commands(dut):
    env = Env(dut)
    await env.start()
    staged = await stage_channel(env)

    # OPEN reaches the engines in the cycle after the access
    [(w_cycle, _, error)] = await env.pin_access([(True, CMD, OP_OPEN | (7 << 8))])
    check(not error, "OPEN accepted")
    await ClockCycles(dut.clk, 3)
    check([c for c, _ in env.cmd_log] == [w_cycle + 1], f"OPEN at W+1 only: {env.cmd_log} W={w_cycle}")
    fields = CHAN_CMD.unpack(env.cmd_log[-1][1])
    cfg = SLOT_CFG.unpack(fields["cfg"])
    update = UPDATE.unpack(fields["update"])
    check(fields["op"] == CHAN_OPEN and fields["chan"] == 7, "OPEN opcode and channel")
    check(cfg == dict(enable=1, sig=2, band=2, rec_en=1, code0=0x1FFF, code1=0x0ABCDEF, code2=0x1234,
                      code_len=10230, short_len=8190, nh_data=0x35035, nh_pilot=0x0AB12, half_spacing=0x40000000),
          f"OPEN configuration {cfg}")
    check(update["carr_fcw"] == 0xFFFF0123 and update["code_fcw"] == 0x41789ABC and update["valid"] == 0,
          "OPEN initial FCWs")

    # STEER on the open channel
    env.cmd_log.clear()
    await command(env, OP_STEER, 7)
    await ClockCycles(dut.clk, 2)
    fields = CHAN_CMD.unpack(env.cmd_log[-1][1])
    update = UPDATE.unpack(fields["update"])
    check(fields["op"] == CHAN_STEER and fields["chan"] == 7, "STEER opcode")
    check(update == dict(valid=1, from_loop=0, carr_fcw=0xFFFF0123, code_fcw=0x41789ABC, slew_chips=0xFFFFFFFE,
                         slew_frac=0xC0000000, coh_valid=1, coh=2, sec_valid=1, sec_phase=7), f"STEER update {update}")

    # rejections
    await expect_reject(env, OP_STEER, 8, ERR_CLOSED)
    await expect_reject(env, OP_LOOPS, 8, ERR_CLOSED, enable=1)
    for op in (0, 8, 15):
        await expect_reject(env, op, 3, ERR_OPCODE)
    await expect_reject(env, OP_OPEN, 36, ERR_CHANNEL)
    await expect_reject(env, OP_CLOSE, 63, ERR_CHANNEL)
    await env.write(CH_SIG, 3 | (2 << 2))
    await expect_reject(env, OP_OPEN, 4, ERR_ARGUMENT)
    await env.write(CH_SIG, 0 | (3 << 2))
    await expect_reject(env, OP_OPEN, 4, ERR_ARGUMENT)
    await env.write(CH_SIG, staged[CH_SIG])
    for half in (0x0CCCCCCC, 0x80000001, 0):
        await env.write(CH_HALF_SPACING, half)
        await expect_reject(env, OP_OPEN, 4, ERR_ARGUMENT)
    for half in (0x0CCCCCCD, 0x80000000):
        await env.write(CH_HALF_SPACING, half)
        await command(env, OP_OPEN, 4)
    await env.write(CH_COH, 6 | (1 << 3))
    await expect_reject(env, OP_STEER, 4, ERR_ARGUMENT)
    await env.write(CH_COH, 6)
    await command(env, OP_STEER, 4)
    check(await env.read(STATUS) == 0, "no error status after good commands")
    check(len(env.loop_cfg_log) == 0, "no loop configuration yet")

    # LOOPS on and off, STEER in loop mode
    await env.write(LOOP_CTRL, 0xABCD0000)
    for k in range(8):
        await env.write(LOOP_COEF0 + 4 * k, 0x1000 * (k + 1) + k)
    env.cmd_log.clear()
    [(w_cycle, _, error)] = await env.pin_access([(True, CMD, OP_LOOPS | (7 << 8) | (1 << 16))])
    await ClockCycles(dut.clk, 3)
    check(not error and [c for c, _ in env.cmd_log] == [w_cycle + 1], "LOOPS at W+1")
    check(CHAN_CMD.unpack(env.cmd_log[-1][1])["op"] == CHAN_LOOPS_ON, "LOOPS on opcode")
    cycle, chan, loop_cfg = env.loop_cfg_log[-1]
    loop_fields = LOOP_CFG.unpack(loop_cfg)
    check(cycle == w_cycle + 1 and chan == 7, "loop configuration cycle and channel")
    check(loop_fields["ctrl"] == 0xABCD0001, f"loop ctrl 0x{loop_fields['ctrl']:08x}")
    for k in range(8):
        check((loop_fields["coef"] >> (32 * k)) & 0xFFFFFFFF == 0x1000 * (k + 1) + k, f"loop coefficient {k}")
    await expect_reject(env, OP_STEER, 7, ERR_LOOP_MODE)
    await command(env, OP_LOOPS, 7, enable=0)
    await ClockCycles(dut.clk, 2)
    check(CHAN_CMD.unpack(env.cmd_log[-1][1])["op"] == CHAN_LOOPS_OFF, "LOOPS off opcode")
    check(LOOP_CFG.unpack(env.loop_cfg_log[-1][2])["ctrl"] == 0xABCD0000, "loop ctrl enable clear")
    await command(env, OP_STEER, 7)

    # CLOSE
    await command(env, OP_CLOSE, 7)
    await ClockCycles(dut.clk, 2)
    fields = CHAN_CMD.unpack(env.cmd_log[-1][1])
    check(fields["op"] == CHAN_CLOSE and SLOT_CFG.unpack(fields["cfg"])["enable"] == 0, "CLOSE")
    await expect_reject(env, OP_STEER, 7, ERR_CLOSED)

    # commands written back to back are checked against the one just issued
    env.cmd_log.clear()
    results = await env.pin_access([(True, CMD, OP_OPEN | (3 << 8)), (True, CMD, OP_STEER | (3 << 8)),
                                    (True, CMD, OP_CLOSE | (3 << 8)), (True, CMD, OP_STEER | (3 << 8)),
                                    (True, CMD, OP_OPEN | (3 << 8)), (True, CMD, OP_LOOPS | (3 << 8) | (1 << 16)),
                                    (True, CMD, OP_STEER | (3 << 8))])
    check([e for _, _, e in results] == [0, 0, 0, 1, 0, 0, 1], f"back-to-back checks {results}")
    check(results[1][0] == results[0][0] + 2, "zero wait states back to back")
    check(await env.read(CMD_ERR) == ERR_LOOP_MODE | (OP_STEER << 4) | (3 << 8), "last rejection kept")
    await env.write(CMD_ERR, 0)
    await env.write(STATUS, 0x7FF)

    # TIC
    tic_values = {TIC_PERIOD: 40000, TIC_START_LO: 0x89ABCDEF, TIC_START_HI: 0x12, PPS_OFFSET: 123,
                  PPS_OFFSET_FRAC: 0x8001, PPS_WIDTH: 50, PPS_TICS: 25}
    for address, value in tic_values.items():
        await env.write(address, value)
    [(w_cycle, _, error)] = await env.pin_access([(True, CMD, OP_TIC | (63 << 8) | (1 << 16))])
    await ClockCycles(dut.clk, 3)
    check(not error and env.tic_cmd_log[-1][0] == w_cycle + 1, "TIC pulse at W+1")
    check(env.tic_cmd_log[-1][1] == 1, "TIC enable")
    check(TIC_CFG.unpack(env.tic_cmd_log[-1][2]) == dict(period=40000, start=0x12_89ABCDEF, pps_offset=123,
                                                        pps_offset_frac=0x8001, pps_width=50, pps_tics=25),
          "TIC configuration")
    # the settings stay staged in the measurement unit and only a command takes them
    await env.write(TIC_PERIOD, 1)
    check(len(env.tic_cmd_log) == 1 and TIC_CFG.unpack(env.tic_cmd_log[0][2])["period"] == 40000,
          "TIC configuration of the command unchanged by a later write")
    await command(env, OP_TIC, 0, enable=0)
    await ClockCycles(dut.clk, 2)
    check(len(env.tic_cmd_log) == 2 and env.tic_cmd_log[-1][1] == 0, "TIC stop")
    check(TIC_CFG.unpack(env.tic_cmd_log[-1][2])["period"] == 1, "TIC configuration of the next command")
    check(int(dut.tic_enable.value) == 0, "TIC enable level")

    # ACQ
    acq_values = {ACQ_CFG: 2 | (5 << 2) | (1 << 6) | (2 << 8) | (1 << 11), ACQ_G2: 0x3A5,
                  ACQ_DOPP_START: (-5000 * 1074) & 0xFFFFFFFF, ACQ_DOPP_STEP: 500 * 1074, ACQ_DOPP_COUNT: 21}
    for address, value in acq_values.items():
        await env.write(address, value)
    [(w_cycle, _, error)] = await env.pin_access([(True, CMD, OP_ACQ)])
    await ClockCycles(dut.clk, 3)
    cycle, start, abort, acq_cfg = env.acq_log[-1]
    check(not error and cycle == w_cycle + 1 and start == 1 and abort == 0, "ACQ start pulse")
    check(ACQ_CFG_T.unpack(acq_cfg) == dict(band=2, shift=5, coh=1, ncoh=2, capture=1, g2_init=0x3A5,
                                            dopp_start=(-5000 * 1074) & 0xFFFFFFFF, dopp_step=500 * 1074,
                                            dopp_count=21), "ACQ configuration")
    await command(env, OP_ACQ_ABORT)
    await ClockCycles(dut.clk, 2)
    check(env.acq_log[-1][2] == 1 and env.acq_log[-1][1] == 0, "ACQ_ABORT pulse")

    dut.acq_status.value = ACQ_STATUS_T.pack(busy=1)
    await expect_reject(env, OP_ACQ, 0, ERR_BUSY)
    dut.acq_status.value = ACQ_STATUS_T.pack(capturing=1)
    await expect_reject(env, OP_ACQ, 0, ERR_BUSY)
    dut.acq_status.value = 0
    await env.write(ACQ_DOPP_COUNT, 0)
    await expect_reject(env, OP_ACQ, 0, ERR_ARGUMENT)
    await env.write(ACQ_DOPP_COUNT, 21)
    await env.write(ACQ_CFG, (2 << 6) | (2 << 8) | (1 << 11))
    await expect_reject(env, OP_ACQ, 0, ERR_ARGUMENT)
    await env.write(ACQ_CFG, 3)
    await expect_reject(env, OP_ACQ, 0, ERR_ARGUMENT)
    await env.write(ACQ_CFG, (2 << 6) | (1 << 8))
    await expect_reject(env, OP_ACQ, 0, ERR_ARGUMENT)
    dut.acq_status.value = ACQ_STATUS_T.pack(snapshot_valid=1)
    await command(env, OP_ACQ)

    # a second ACQ right behind the first sees it as busy
    results = await env.pin_access([(True, CMD, OP_ACQ), (True, CMD, OP_ACQ)])
    check([e for _, _, e in results] == [0, 1], f"second ACQ back to back is busy {results}")
    check(await env.read(CMD_ERR) == ERR_BUSY | (OP_ACQ << 4), "busy code")


def check_ring(env, expected, start_slot=0, start_seq=0):
    for k, beats in enumerate(expected):
        slot = (start_slot + k) % env.size
        got = env.ring_record(slot)
        want = with_seq(beats, start_seq + k)
        check(got == want, f"ring slot {slot}: got {[hex(b) for b in got]} want {[hex(b) for b in want]}")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_record_order(dut):
    env = Env(dut)
    await env.start()
    await env.ring_setup(64)

    # hold the bus so that every source is waiting when the arbiter chooses
    env.ram.aw_channel.set_pause_generator(iter(lambda: True, None))
    env.ram.w_channel.set_pause_generator(iter(lambda: True, None))
    fillers = [acq_record(100), acq_record(101)]
    for beats in fillers:
        env.acq.send(single(beats))
    await ClockCycles(dut.clk, 20)

    dump_channels = [0, 3, 10, 20, 27, 35]
    entries = [(chan, mbox_entry(chan, 7 + chan, flags=chan & 0x1F)) for chan in dump_channels]
    await env.dumps(entries)
    tic_records, tic_streams = tic_set(4, [1, 9, 33])
    marks = [mark_record(0), mark_record(1)]
    for beats in marks:
        env.mark.send(single(beats))
    env.acq.send(single(acq_record(1)))
    for word in tic_streams:
        env.tic.send(word)
    await ClockCycles(dut.clk, 20)

    release(env.ram.aw_channel)
    release(env.ram.w_channel)
    await env.settle()

    dump_order = [0, 10, 20, 27, 3, 35]
    expected = fillers + tic_records + marks + [acq_record(1)]
    expected += [dump_beats(chan, 7 + chan, flags=chan & 0x1F) for chan in dump_order]
    wr = await env.read(RING_WR)
    kinds = [(b[0] & 0xF, (b[0] >> 4) & 0x3F, b[0] >> 32) for b in (env.ring_record(k) for k in range(wr))]
    check(wr == len(expected), f"write index {wr}, drops {await env.drops()}, ring {kinds}")
    check_ring(env, expected)
    check(env.aw_log == [RING_BASE + 64 * k for k in range(len(expected))], "burst addresses")
    check(await env.drops() == [0, 0, 0, 0], "no drops")
    check(int(dut.rec_pending.value) == 0, "every mailbox flag taken")
    check(await env.read(STATUS) == 0, "status clean")


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_backpressure(dut):
    env = Env(dut)
    await env.start()
    await env.ring_setup(512)
    rng = random.Random(11)

    def pauses(probability):
        while True:
            yield rng.random() < probability

    env.ram.aw_channel.set_pause_generator(pauses(0.5))
    env.ram.w_channel.set_pause_generator(pauses(0.4))
    env.ram.b_channel.set_pause_generator(pauses(0.6))

    offered = {"tic": [], "mark": [], "acq": [], "dump": []}
    tic_index = 0
    for step in range(60):
        choice = rng.randrange(4)
        if choice == 0:
            records, streams = tic_set(tic_index, sorted(rng.sample(range(36), rng.randrange(0, 6))))
            tic_index += 1
            offered["tic"].append(records)
            for word in streams:
                env.tic.send(word)
        elif choice == 1:
            beats = mark_record(step)
            offered["mark"].append(beats)
            env.mark.send(single(beats))
        elif choice == 2:
            beats = acq_record(step)
            offered["acq"].append(beats)
            env.acq.send(single(beats))
        else:
            chan = rng.randrange(36)
            for _ in range(EVENT_CYCLES):
                if not (int(dut.rec_pending.value) >> chan) & 1:
                    break
                await RisingEdge(dut.clk)
            else:
                raise AssertionError(f"no take of the dump of channel {chan} within {EVENT_CYCLES} cycles")
            await env.dump(chan, mbox_entry(chan, step))
            offered["dump"].append(dump_beats(chan, step))
        await ClockCycles(dut.clk, rng.randrange(1, 30))
    await env.settle(4000)

    total = sum(len(s) for s in offered["tic"]) + len(offered["mark"]) + len(offered["acq"]) + len(offered["dump"])
    wr = await env.read(RING_WR)
    check(wr == total, f"write index {wr}, offered {total}")
    ring = [env.ring_record(k) for k in range(total)]
    for k, beats in enumerate(ring):
        check((beats[0] >> 16) & 0xFFFF == k, f"sequence of slot {k}")
    stripped = [with_seq(b, 0) for b in ring]

    # every source keeps its order, and a TIC set is contiguous
    sets = [r for r in stripped if r[0] & 0xF == REC_MARK and (r[0] >> 10) & 1]
    check(len(sets) == len(offered["tic"]), "TIC set count")
    for records in offered["tic"]:
        position = stripped.index(records[0])
        check(stripped[position:position + len(records)] == records, "TIC set whole and contiguous")
    check([r for r in stripped if r[0] & 0xF == REC_MARK and not (r[0] >> 10) & 1] == offered["mark"], "marks")
    check([r for r in stripped if r[0] & 0xF == REC_ACQ] == offered["acq"], "acquisition records")
    check(sorted(r for r in stripped if r[0] & 0xF == REC_DUMP) == sorted(offered["dump"]), "dump records")
    check(env.aw_log == [RING_BASE + 64 * k for k in range(total)], "burst addresses")
    check(await env.drops() == [0, 0, 0, 0], "no drops")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_full_ring(dut):
    env = Env(dut)
    await env.start()
    await env.ring_setup(8)

    records = [acq_record(k) for k in range(10)]
    for beats in records:
        env.acq.send(single(beats))
    await env.settle()
    check(await env.read(RING_WR) == 7, "a ring of 8 holds 7 records")
    check(await env.drops() == [0, 0, 3, 0], "three acquisition records dropped")
    check((await env.read(STATUS)) & (1 << ST_RING_DROP), "drop status")
    check_ring(env, records[:7])

    await env.dump(12, mbox_entry(12, 1))
    await env.settle()
    check(await env.drops() == [1, 0, 3, 0], "dump dropped on a full ring")
    check(int(dut.rec_pending.value) == 0, "dropped dump taken from the mailbox")

    # firmware consumes, the ring wraps
    await env.write(RING_RD, 7)
    more = [mark_record(k) for k in range(3)]
    for beats in more:
        env.mark.send(single(beats))
    await env.settle()
    wr = await env.read(RING_WR)
    check(wr == 2, f"write index wrapped {wr} drops {await env.drops()}")
    check_ring(env, more, start_slot=7, start_seq=7)
    check(env.aw_log[-3:] == [RING_BASE + 64 * 7, RING_BASE, RING_BASE + 64], "wrapped burst addresses")

    # a disabled ring drops and enabling clears the counters
    await env.write(CTRL, 0)
    env.acq.send(single(acq_record(50)))
    await env.settle()
    check(await env.drops() == [1, 0, 4, 0], "disabled ring drops")
    await env.write(RING_RD, 0)
    await env.write(CTRL, 1)
    await ClockCycles(dut.clk, 4)
    check(await env.drops() == [0, 0, 0, 0], "counters cleared by enable")
    check(await env.read(RING_WR) == 0, "write index cleared by enable")
    env.acq.send(single(acq_record(51)))
    await env.settle()
    check_ring(env, [acq_record(51)])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_tic_set_dropped_whole(dut):
    env = Env(dut)
    await env.start()
    await env.ring_setup(8)

    filler = [acq_record(k) for k in range(4)]
    for beats in filler:
        env.acq.send(single(beats))
    await env.settle()

    big_records, big_streams = tic_set(0, [2, 4, 6, 8])
    for word in big_streams:
        env.tic.send(word)
    await env.settle()
    check(await env.drops() == [0, 4, 0, 1], "a set of five dropped whole with room for three")
    check(await env.read(RING_WR) == 4, "nothing of the set visible")

    small_records, small_streams = tic_set(1, [3, 5])
    for word in small_streams:
        env.tic.send(word)
    await env.settle()
    check(await env.read(RING_WR) == 7, "a set of three fits exactly")
    check_ring(env, filler + small_records)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_error_in_tic_set(dut):
    env = Env(dut)
    await env.start(faulty=True)
    await env.ring_setup(64)
    await env.write(IRQ_ENABLE, 1 << ST_RING_ERROR)

    # responses held back so that several bursts are outstanding at the error
    rng = random.Random(5)

    def pauses():
        while True:
            yield rng.random() < 0.7

    env.ram.b_channel.set_pause_generator(pauses())
    env.ram.fail_address = (RING_BASE + 64 * 4) % env.ram.size
    records, streams = tic_set(0, list(range(9)))
    for word in streams:
        env.tic.send(word)
    await env.settle(3000)

    check(await env.read(RING_WR) == 0, "failed set not visible")
    check(await env.drops() == [0, 6, 0, 0], "failing record and the rest of the set dropped")
    status = await env.read(STATUS)
    check(status & (1 << ST_RING_ERROR), "ring error status")
    check(await env.irq() == 1, "interrupt raised")

    # a stopped ring drops, and CTRL alone does not restart it
    await env.dump(5, mbox_entry(5, 1))
    await env.settle()
    await env.write(CTRL, 1)
    env.acq.send(single(acq_record(0)))
    await env.settle()
    await env.write(CTRL, 0)
    await env.write(CTRL, 1)
    env.mark.send(single(mark_record(0)))
    await env.settle()
    check(await env.drops() == [1, 6, 1, 1], "records dropped while stopped")
    check(await env.read(RING_WR) == 0, "still stopped")

    # clear the error, enable again
    await env.write(STATUS, 1 << ST_RING_ERROR)
    await env.write(CTRL, 1)
    await ClockCycles(dut.clk, 4)
    check(await env.drops() == [0, 0, 0, 0], "counters cleared on restart")
    check(await env.irq() == 0, "interrupt cleared")
    release(env.ram.b_channel)
    again, again_streams = tic_set(1, [0, 1])
    for word in again_streams:
        env.tic.send(word)
    await env.dump(6, mbox_entry(6, 2))
    await env.settle()
    check(await env.read(RING_WR) == 4, "ring running after restart")
    check_ring(env, again + [dump_beats(6, 2)])
    check(env.aw_log[-4:] == [RING_BASE + 64 * k for k in range(4)], "issue pointer back at slot 0")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_ring_rd_every_access(dut):
    env = Env(dut)
    await env.start()
    await env.ring_setup(16)

    # a TIC set and single records offered while firmware writes RING_RD in every access
    tic_records, tic_streams = tic_set(2, [4, 8])
    first = [acq_record(k) for k in range(3)]
    for word in tic_streams:
        env.tic.send(word)
    env.mark.send(single(mark_record(0)))
    for beats in first:
        env.acq.send(single(beats))
    done = await env.pin_access([(True, RING_RD, 0)] * 200)
    check(all(b[0] - a[0] == 2 for a, b in zip(done, done[1:])), "RING_RD written in every access")
    check(len(env.aw_log) == 7, f"{len(env.aw_log)} of 7 records issued while RING_RD was written")

    # the full ring drops while RING_RD is written
    more = [acq_record(10 + k) for k in range(10)]
    for beats in more:
        env.acq.send(single(beats))
    await env.pin_access([(True, RING_RD, 0)] * 200)
    check(env.acq.idle(), "records still offered after 200 RING_RD writes")
    check(len(env.aw_log) == 15, f"{len(env.aw_log)} of 15 records issued while RING_RD was written")
    await env.settle()
    check(await env.drops() == [0, 0, 2, 0], "two records dropped on the full ring")
    check(await env.read(RING_WR) == 15, "a ring of 16 holds 15 records")
    check_ring(env, tic_records + [mark_record(0)] + first + more[:8])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_enable_clears_indices(dut):
    env = Env(dut)
    await env.start()
    await env.ring_setup(8)
    await env.write(COAL_THRESHOLD, 1)
    for k in range(5):
        env.acq.send(single(acq_record(k)))
    await env.settle()
    check(await env.read(RING_WR) == 5, "five records written")
    await env.write(RING_RD, 3)

    # enabling sets both indices to zero and leaves no unread record
    await env.write(CTRL, 0)
    await env.write(CTRL, 1)
    await ClockCycles(dut.clk, 4)
    check(await env.read(RING_RD) == 0, "RING_RD cleared by enable")
    check(await env.read(RING_WR) == 0, "RING_WR cleared by enable")
    await env.write(STATUS, 1 << ST_RECORD)
    await ClockCycles(dut.clk, 10)
    check(not (await env.read(STATUS)) >> ST_RECORD & 1, "record bit set with no unread record")

    records = [acq_record(20 + k) for k in range(7)]
    for beats in records:
        env.acq.send(single(beats))
    await env.settle()
    check(await env.read(RING_WR) == 7, "a ring of 8 holds 7 records after the enable")
    check(await env.drops() == [0, 0, 0, 0], "no drops after the enable")
    check_ring(env, records)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_error_after_clear(dut):
    env = Env(dut)
    await env.start(faulty=True)
    await env.ring_setup(64)
    await env.write(IRQ_ENABLE, 1 << ST_RING_ERROR)

    # four bursts outstanding, the second fails and the fourth fails later
    env.ram.b_channel.pause = True
    env.ram.fail_address = (RING_BASE + 64) % env.ram.size
    fourth = Event()
    env.ram.held = ((RING_BASE + 64 * 3) % env.ram.size, fourth)
    for k in range(4):
        env.acq.send(single(acq_record(k)))
    await ClockCycles(dut.clk, 100)
    check(len(env.aw_log) == 4, f"{len(env.aw_log)} bursts outstanding")
    release(env.ram.b_channel)
    await ClockCycles(dut.clk, 20)
    check((await env.read(STATUS)) >> ST_RING_ERROR & 1, "first error response")
    check(await env.read(RING_WR) == 1, "write index stops before the failed record")

    # firmware clears the bit and enables while the fourth response is still held
    await env.write(STATUS, 1 << ST_RING_ERROR)
    await ClockCycles(dut.clk, 2)
    check(await env.irq() == 0, "interrupt cleared")
    await env.write(CTRL, 1)
    fourth.set()
    await ClockCycles(dut.clk, 20)
    check((await env.read(STATUS)) >> ST_RING_ERROR & 1, "a later error response sets the bit again")
    check(await env.irq() == 1, "interrupt raised again")

    # the ring stays stopped until the bit is cleared again
    env.acq.send(single(acq_record(9)))
    await env.settle()
    check(await env.read(RING_WR) == 1, "ring stopped after the drained error")
    check(await env.drops() == [0, 0, 4, 0], "three failed or drained records and one offered while stopped")
    await env.write(STATUS, 1 << ST_RING_ERROR)
    await env.write(CTRL, 1)
    await ClockCycles(dut.clk, 4)
    check(await env.read(RING_WR) == 0, "write index cleared on restart")
    env.acq.send(single(acq_record(30)))
    await env.settle()
    check(await env.read(RING_WR) == 1, "ring running after the restart")
    check_ring(env, [acq_record(30)])


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_coalescing(dut):
    env = Env(dut)
    await env.start()
    await env.ring_setup(64)
    await env.write(IRQ_ENABLE, 1 << ST_RECORD)

    # threshold only
    await env.write(COAL_THRESHOLD, 3)
    for k in range(2):
        env.acq.send(single(acq_record(k)))
    await env.settle()
    check(await env.read(STATUS) == 0, "two records below the threshold")
    env.acq.send(single(acq_record(2)))
    await env.settle()
    check(await env.read(STATUS) == 1 << ST_RECORD, "threshold reached")
    check(await env.irq() == 1, "record interrupt")
    await env.write(STATUS, 1 << ST_RECORD)
    check(await env.read(STATUS) == 1 << ST_RECORD, "still at the threshold")
    await env.write(RING_RD, 3)
    await ClockCycles(dut.clk, 6)
    await env.write(STATUS, 1 << ST_RECORD)
    check(await env.read(STATUS) == 0, "cleared once consumed")

    # timeout only
    await env.write(COAL_THRESHOLD, 0)
    await env.write(COAL_TIMEOUT, 200)
    env.acq.send(single(acq_record(3)))
    landed = await env.response()
    await env.wait_irq()
    waited = env.cycle - landed
    check(200 <= waited <= 210, f"timeout after {waited} cycles")

    # a RING_RD write restarts the timer
    await env.write(STATUS, 1 << ST_RECORD)
    await ClockCycles(dut.clk, 150)
    await env.write(RING_RD, 3)
    restart = env.cycle
    await env.write(STATUS, 1 << ST_RECORD)
    await ClockCycles(dut.clk, 2)
    await env.wait_irq()
    check(195 <= env.cycle - restart <= 210, f"timer restarted, fired {env.cycle - restart} cycles later")

    # RING_RD written in the cycle the timer expires
    await env.write(RING_RD, 3)
    await env.write(STATUS, 1 << ST_RECORD)
    timer = dut.u_host.u_irq.timer_q
    for _ in range(EVENT_CYCLES):
        if int(timer.value) == 199:
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError(f"no coalescing timer at 199 within {EVENT_CYCLES} cycles")
    [(w_cycle, _, _)] = await env.pin_access([(True, RING_RD, 3)], align=False)
    check(int(timer.value) == 200, "RING_RD write lands in the expiry cycle")
    await ClockCycles(dut.clk, 3)
    check(await env.irq() == 0, "no record bit in the cycle of the RING_RD write")
    check(await env.read(STATUS) == 0, "timer restarted instead")

    # both, threshold first
    await env.write(RING_RD, 4)
    await env.write(COAL_THRESHOLD, 4)
    await env.write(COAL_TIMEOUT, 1000)
    await ClockCycles(dut.clk, 5)
    await env.write(STATUS, 1 << ST_RECORD)
    for k in range(4):
        env.acq.send(single(acq_record(10 + k)))
    start = env.cycle
    await env.wait_irq()
    check(env.cycle - start < 200, "threshold before the timeout")
    await env.write(RING_RD, 8)
    await ClockCycles(dut.clk, 6)
    await env.write(STATUS, 1 << ST_RECORD)

    # both, timeout first
    env.acq.send(single(acq_record(20)))
    landed = await env.response()
    await env.wait_irq()
    check(1000 <= env.cycle - landed <= 1010, "timeout with one record below the threshold")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_status_collision(dut):
    env = Env(dut)
    await env.start()
    await env.write(IRQ_ENABLE, 1 << ST_TIC)

    # event and clear in the same cycle: the bit stays
    await env.pulse(dut.tic_event)
    await ClockCycles(dut.clk, 2)
    check(await env.irq() == 1, "TIC interrupt")

    event_cycles = []

    async def event_in_access():
        await RisingEdge(dut.clk)
        dut.tic_event.value = 1
        await FallingEdge(dut.clk)
        event_cycles.append(env.cycle)
        await RisingEdge(dut.clk)
        dut.tic_event.value = 0

    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    cocotb.start_soon(event_in_access())
    [(w_cycle, _, _)] = await env.pin_access([(True, STATUS, 1 << ST_TIC)], align=False)
    check(event_cycles == [w_cycle], f"event in the access cycle {event_cycles} {w_cycle}")
    check(await env.read(STATUS) == 1 << ST_TIC, "set wins over clear")

    # clear alone
    await env.write(STATUS, 1 << ST_TIC)
    check(await env.read(STATUS) == 0, "clear")
    await ClockCycles(dut.clk, 2)
    check(await env.irq() == 0, "interrupt follows")

    # every event sets its own bit, irq only for enabled bits, one cycle behind
    events = {ST_TIC: dut.tic_event, ST_MARK: dut.mark_event, ST_ACQ_DONE: dut.acq_done, ST_AGC: dut.agc_ready,
              ST_TIC_SKIP: dut.tic_skip, ST_DUMP_LOST: dut.dump_lost, ST_OVERRUN: dut.overrun}
    await env.write(IRQ_ENABLE, 0)
    for bit, signal in events.items():
        await env.pulse(signal)
        check(await env.read(STATUS) == 1 << bit, f"status bit {bit}")
        check(await env.irq() == 0, "disabled interrupt")
        await env.write(IRQ_ENABLE, 1 << bit)
        await ClockCycles(dut.clk, 2)
        check(await env.irq() == 1, f"interrupt for bit {bit}")
        await env.write(STATUS, 1 << bit)
        await env.write(IRQ_ENABLE, 0)

    await RisingEdge(dut.clk)
    dut.mark_event.value = 1
    await RisingEdge(dut.clk)
    dut.mark_event.value = 0
    await env.write(IRQ_ENABLE, 1 << ST_MARK)
    check(await env.irq() == 0, "irq registered one cycle behind the enable")
    check(await env.irq() == 1, "irq a cycle later")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_reset_mid_burst(dut):
    env = Env(dut)
    await env.start()
    await env.ring_setup(64)
    await env.write(IRQ_ENABLE, 0x7FF)
    await env.pulse(dut.tic_event)

    rng = random.Random(3)

    def pauses():
        while True:
            yield rng.random() < 0.3

    env.ram.w_channel.set_pause_generator(pauses())
    for k in range(6):
        env.acq.send(single(acq_record(k)))
    for _ in range(EVENT_CYCLES):
        if int(dut.m_axi_wvalid.value) and int(dut.u_host.u_ring.beat_q.value) == 3:
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError(f"no fourth beat of a burst within {EVENT_CYCLES} cycles")

    # reset in the middle of a burst, with a setup phase in its last cycle
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    env.acq.reset()
    for _ in range(3):
        await FallingEdge(dut.clk)
        check(int(dut.s_apb_pready.value) == 0, "pready low in reset")
        check(int(dut.m_axi_awvalid.value) == 0 and int(dut.m_axi_wvalid.value) == 0, "no AXI valid in reset")
        check(int(dut.m_axi_bready.value) == 0, "bready low in reset")
        check(int(dut.irq.value) == 0, "irq low in reset")
    await RisingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = ID
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.s_apb_penable.value = 1
    await FallingEdge(dut.clk)
    check(int(dut.s_apb_pready.value) == 1, "access completes in the first cycle after reset")
    check(int(dut.s_apb_prdata.value) == (0xC9A5 << 16) | 0x4F01, "ID read across the reset")
    check(int(dut.s_apb_pslverr.value) == 0, "no error")
    await RisingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0

    # reset values, and an access that starts in the first cycle after a second reset
    for address in (CTRL, STATUS, IRQ_ENABLE, RING_WR, RING_SIZE, DROP_ACQ):
        check(await env.read(address) == 0, f"0x{address:03x} back at its reset value")
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    results = await env.pin_access([(True, RING_SIZE, 16), (False, RING_SIZE, 0)], align=False)
    check(results[0][2] == 0 and results[1][1] == 16, "write and read right after reset")

    # the ring works again
    release(env.ram.w_channel)
    env.aw_log.clear()
    await env.ring_setup(16, base=RING_BASE + 0x10000)
    env.acq.send(single(acq_record(40)))
    await env.settle()
    wr = await env.read(RING_WR)
    check(wr == 1, f"ring after reset {wr} drops {await env.drops()} ctrl {await env.read(CTRL)}")
    check_ring(env, [acq_record(40)])
    check(env.aw_log == [RING_BASE + 0x10000], "first burst at the base")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_record_copied_at_take(dut):
    env = Env(dut)
    await env.start()
    await env.ring_setup(64)
    env.ram.w_channel.set_pause_generator(iter(lambda: True, None))

    # mailbox contents as the arbiter sees them, one cycle behind the dump
    chan = 22
    visible = {"entry": None}
    takes = []

    async def watch_takes():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.rec_take.value):
                check(int(dut.rec_sel.value) == chan, "take of another channel")
                takes.append((env.cycle, visible["entry"]))

    cocotb.start_soon(watch_takes())
    await RisingEdge(dut.clk)
    dut.dump_valid.value = 1
    dut.dump_chan.value = chan
    dut.dump_entry.value = mbox_entry(chan, 1)
    written = 1
    await RisingEdge(dut.clk)
    visible["entry"] = written
    dut.dump_valid.value = 0
    for _ in range(EVENT_CYCLES):
        if takes:
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError(f"no take of channel {chan} within {EVENT_CYCLES} cycles")

    # a new dump in every cycle after the take, so later takes also race a dump
    for epoch in range(2, 40):
        dut.dump_valid.value = 1
        dut.dump_entry.value = mbox_entry(chan, epoch, flags=epoch & 0x1F)
        written = epoch
        await RisingEdge(dut.clk)
        visible["entry"] = written
    dut.dump_valid.value = 0
    await ClockCycles(dut.clk, 200)
    check(await env.read(RING_WR) == 0, "nothing lands while WREADY is low")

    release(env.ram.w_channel)
    await env.settle(2000)
    check(len(takes) >= 3, f"only {len(takes)} takes")
    check(takes[0][1] == 1, "first take saw the first entry")
    check(await env.read(RING_WR) == len(takes), f"{len(takes)} takes, write index {await env.read(RING_WR)}")
    expected = [dump_beats(chan, epoch, flags=0 if epoch == 1 else epoch & 0x1F) for _, epoch in takes]
    check_ring(env, expected)
    check(await env.drops() == [0, 0, 0, 0], "no drops")


async def expect_sequence(env, commands, errors, last_error=None):
    """Back-to-back CMD writes, checked against the expected error flags and issued commands."""
    await ClockCycles(env.clk, 2)
    env.cmd_log.clear()
    results = await env.pin_access([(True, CMD, word) for word in commands])
    await ClockCycles(env.clk, 3)
    check([e for _, _, e in results] == errors, f"errors {[e for _, _, e in results]}, expected {errors}")
    issued = [w_cycle + 1 for (w_cycle, _, e) in results if not e]
    check([c for c, _ in env.cmd_log] == issued, f"commands issued in {env.cmd_log}, expected {issued}")
    value = await env.read(CMD_ERR)
    check(value == (last_error or 0), f"CMD_ERR 0x{value:04x}, expected 0x{last_error or 0:04x}")
    await env.write(CMD_ERR, 0)
    await env.write(STATUS, 1 << ST_CMD_ERROR)
    return [CHAN_CMD.unpack(word)["op"] for _, word in env.cmd_log]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_back_to_back_commands(dut):
    env = Env(dut)
    await env.start()
    await stage_channel(env)
    await env.write(CH_COH, 0)
    chan = 12

    def word(op, enable=0):
        return op | (chan << 8) | (enable << 16)

    ops = await expect_sequence(env, [word(OP_OPEN), word(OP_STEER)], [0, 0])
    check(ops == [CHAN_OPEN, CHAN_STEER], f"OPEN then STEER issued {ops}")

    ops = await expect_sequence(env, [word(OP_CLOSE), word(OP_STEER)], [0, 1],
                                ERR_CLOSED | (OP_STEER << 4) | (chan << 8))
    check(ops == [CHAN_CLOSE], f"CLOSE then STEER issued {ops}")

    await command(env, OP_OPEN, chan)
    ops = await expect_sequence(env, [word(OP_LOOPS, 1), word(OP_STEER)], [0, 1],
                                ERR_LOOP_MODE | (OP_STEER << 4) | (chan << 8))
    check(ops == [CHAN_LOOPS_ON], f"LOOPS then STEER issued {ops}")

    # the channel is in loop mode here, and the second OPEN takes it out
    ops = await expect_sequence(env, [word(OP_OPEN), word(OP_LOOPS, 1), word(OP_OPEN), word(OP_STEER)],
                                [0, 0, 0, 0])
    check(ops == [CHAN_OPEN, CHAN_LOOPS_ON, CHAN_OPEN, CHAN_STEER], f"OPEN LOOPS OPEN STEER issued {ops}")

    ops = await expect_sequence(env, [word(OP_LOOPS, 1), word(OP_LOOPS, 0), word(OP_STEER)], [0, 0, 0])
    check(ops == [CHAN_LOOPS_ON, CHAN_LOOPS_OFF, CHAN_STEER], f"LOOPS on, off, STEER issued {ops}")

    ops = await expect_sequence(env, [word(OP_LOOPS, 1), word(OP_CLOSE), word(OP_LOOPS, 1), word(OP_STEER)],
                                [0, 0, 1, 1], ERR_CLOSED | (OP_STEER << 4) | (chan << 8))
    check(ops == [CHAN_LOOPS_ON, CHAN_CLOSE], f"LOOPS CLOSE LOOPS STEER issued {ops}")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_secondary_index_range(dut):
    env = Env(dut)
    await env.start()
    await stage_channel(env)
    await command(env, OP_OPEN, 30)

    for sec in (20, 21, 31):
        await env.write(CH_COH, (sec << 4) | (1 << 9))
        await expect_reject(env, OP_STEER, 30, ERR_ARGUMENT)
    await env.write(CH_COH, 6 | (1 << 3) | (20 << 4) | (1 << 9))
    await expect_reject(env, OP_STEER, 30, ERR_ARGUMENT)

    # the index is only checked when its valid bit is set
    for coh in ((19 << 4) | (1 << 9), 25 << 4, 31 << 4):
        env.cmd_log.clear()
        await env.write(CH_COH, coh)
        await command(env, OP_STEER, 30)
        await ClockCycles(dut.clk, 2)
        update = UPDATE.unpack(CHAN_CMD.unpack(env.cmd_log[-1][1])["update"])
        valid = (coh >> 9) & 1
        check(update["sec_valid"] == valid and (not valid or update["sec_phase"] == 19),
              f"STEER with CH_COH 0x{coh:03x} gave {update}")
    check(await env.read(STATUS) == 0, "no command error for accepted steers")
