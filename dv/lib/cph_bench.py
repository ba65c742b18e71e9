import logging
import os
from collections import defaultdict

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiWriteBus
from cocotbext.axi.axi_ram import AxiRamWrite

import cph_records
from cph_chan import ChannelModel, first_sample_seeing
from cph_driver import HANDSHAKE_CYCLES, CphDriver
from cph_synth import write_memh

PERIOD_NS = 2
RING_BASE = 0x40000
RAM_BYTES = 1 << 20
# above a full sample memory played at spacing 9 (9.4 M cycles) and its setup
WATCHDOG_CYCLES = 20_000_000


class FaultyRam(AxiRamWrite):
    """AxiRamWrite that answers SLVERR for chosen bursts, counted from the next burst on."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.bursts = 0
        self.fail_bursts = set()
        self.burst_log = []

    async def _write(self, address, data):
        if address % cph_records.RECORD_BYTES == 0:
            self.bursts += 1
            self.burst_log.append(address)
        if self.bursts in self.fail_bursts:
            raise IOError(f"injected error at {address:#x}")
        await super()._write(address, data)


class Bench:
    def __init__(self, dut, seed=1, watchdog_cycles=WATCHDOG_CYCLES):
        self.dut = dut
        self.watchdog_cycles = watchdog_cycles
        self.log = logging.getLogger("cocotb.bench")
        self.rng = np.random.default_rng(seed)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk, seednum=seed, timeout_max=2000)
        logging.getLogger("cocotb.apb_host.s_apb").setLevel(logging.WARNING)
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        self.ram = FaultyRam(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                             reset_active_level=False, size=RAM_BYTES)
        self.ram.log.setLevel(logging.WARNING)
        self.drv = CphDriver(dut, self.apb, self.ram, PERIOD_NS)
        self.sample_file = os.environ.get("CPH_SAMPLE_FILE", "samples.hex")
        self.samples_i = None
        self.samples_q = None
        self.spacing = 9
        self.playing = False

    async def start(self, reset_cycles=8):
        dut = self.dut
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        cocotb.start_soon(self.watchdog())
        for name in ("play", "load", "extra_en", "timed_arm", "time_mark", "mark_arm"):
            getattr(dut, name).value = 0
        dut.mark_cycle.value = 0
        dut.mark_width.value = 1
        dut.play_count.value = 0
        dut.play_spacing.value = 9
        dut.extra_after.value = 0
        dut.extra_gap.value = 0
        dut.timed_cycle.value = 0
        dut.timed_addr.value = 0
        dut.timed_data.value = 0
        dut.s_apb_pstrb.value = 0xF
        dut.s_apb_pprot.value = 0
        await self.stop_play()
        await self.reset(reset_cycles)

    async def watchdog(self):
        """Fail a test that is still running after watchdog_cycles, so that a hang ends with an error."""
        await Timer(self.watchdog_cycles * PERIOD_NS, unit="ns")
        raise AssertionError(f"watchdog: test still running after {self.watchdog_cycles} cycles")

    async def stop_play(self):
        """Stop a playback left running, for instance by a failed test."""
        dut = self.dut
        dut.play_count.value = 0
        dut.play.value = 1
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        dut.play.value = 0
        await RisingEdge(dut.clk)
        self.playing = False

    async def reset(self, cycles=8):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    # samples

    def load(self, samples_i, samples_q):
        self.samples_i = samples_i
        self.samples_q = samples_q
        write_memh(self.sample_file, samples_i, samples_q)

    async def play(self, spacing=9, extra_after=None, extra_gap=4, count=None):
        dut = self.dut
        self.spacing = spacing
        dut.load.value = 1
        await RisingEdge(dut.clk)
        dut.load.value = 0
        dut.play_count.value = self.samples_i.shape[0] if count is None else count
        dut.play_spacing.value = spacing
        dut.extra_en.value = int(extra_after is not None)
        dut.extra_after.value = 0 if extra_after is None else extra_after
        dut.extra_gap.value = extra_gap
        dut.play.value = 1
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        self.playing = True
        dut.play.value = 0
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)

    @property
    def first_strobe(self):
        return int(self.dut.first_strobe_cycle.value)

    def strobe_cycle(self, sample):
        return self.first_strobe + sample * self.spacing

    def strobe_cycles(self):
        return self.first_strobe + np.arange(self.samples_i.shape[0], dtype=np.int64) * self.spacing

    def sample_seeing(self, cmd_cycle, chan):
        """First sample whose visit of the channel sees a command completed in cmd_cycle."""
        if not self.playing:
            return 0
        return first_sample_seeing(cmd_cycle, self.strobe_cycles(), chan)

    def current_sample(self):
        if not self.playing:
            return 0
        return max(0, (int(self.dut.cycle.value) - self.first_strobe) // self.spacing)

    async def wait_sample(self, sample):
        """Return in the strobe cycle of the given sample."""
        await self.drv.wait_cycle(self.strobe_cycle(sample))

    async def wait_play_done(self, tail_cycles=3000):
        dut = self.dut
        left = int(dut.play_count.value) - int(dut.play_index.value)
        deadline = self.now() + max(left, 0) * self.spacing + HANDSHAKE_CYCLES
        while int(dut.play_busy.value):
            if self.now() > deadline:
                raise AssertionError(f"sample player still busy at sample {int(dut.play_index.value)} "
                                     f"in cycle {self.now()}")
            left = int(dut.play_count.value) - int(dut.play_index.value)
            await Timer(max(left * self.spacing, 16) * PERIOD_NS, unit="ns")
        await Timer(tail_cycles * PERIOD_NS, unit="ns")

    async def cycles(self, count):
        await Timer(count * PERIOD_NS, unit="ns")

    def now(self):
        return int(self.dut.cycle.value)

    async def mark_at(self, cycle, width=3):
        """Drive time_mark high from the given cycle for width cycles and wait until it is low again."""
        dut = self.dut
        dut.mark_cycle.value = cycle
        dut.mark_width.value = width
        dut.mark_arm.value = 1
        await RisingEdge(dut.clk)
        dut.mark_arm.value = 0
        await RisingEdge(dut.clk)
        if self.now() >= cycle:
            raise RuntimeError(f"time mark for cycle {cycle} armed too late")
        await self.drv.wait_cycle(cycle + width + 1)
        await self.drv.wait_idle(dut.mark_busy, "time-mark pulse")

    async def apb_writes(self, writes, gap=0):
        """APB writes driven on the pins with gap idle cycles between them; returns their completion cycles."""
        dut = self.dut
        await self.apb.wait()
        await RisingEdge(dut.clk)
        done = []
        for addr, data in writes:
            dut.s_apb_paddr.value = addr
            dut.s_apb_pwrite.value = 1
            dut.s_apb_pwdata.value = data
            dut.s_apb_psel.value = 1
            dut.s_apb_penable.value = 0
            await RisingEdge(dut.clk)
            dut.s_apb_penable.value = 1
            for _ in range(HANDSHAKE_CYCLES):
                await FallingEdge(dut.clk)
                if int(dut.s_apb_pready.value):
                    break
            else:
                raise AssertionError(f"no pready for the write to {addr:#x} within {HANDSHAKE_CYCLES} cycles")
            done.append(self.now())
            await RisingEdge(dut.clk)
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            for _ in range(gap):
                await RisingEdge(dut.clk)
        dut.s_apb_pwrite.value = 0
        return done

    async def write_at(self, setup_cycle, addr, data):
        """APB write whose setup phase is in setup_cycle; returns the cycle its access phase completed."""
        dut = self.dut
        dut.timed_cycle.value = setup_cycle
        dut.timed_addr.value = addr
        dut.timed_data.value = data
        dut.timed_arm.value = 1
        await RisingEdge(dut.clk)
        dut.timed_arm.value = 0
        await RisingEdge(dut.clk)
        if self.now() >= setup_cycle:
            raise RuntimeError(f"timed write for cycle {setup_cycle} armed too late")
        await self.drv.wait_cycle(setup_cycle)
        await self.drv.wait_idle(dut.timed_busy, "timed write")
        await RisingEdge(dut.clk)
        return int(dut.timed_done_cycle.value)

    # ring

    async def ring(self, size=1024, **kwargs):
        await self.drv.ring_setup(RING_BASE, size, **kwargs)

    async def records(self):
        return [cph_records.decode(r) for r in await self.drv.read_records()]


def dumps_by_channel(records):
    found = defaultdict(list)
    for record in records:
        if isinstance(record, cph_records.DumpRecord):
            found[record.chan].append(record)
    return found


def compare_dumps(log, chan, expected, seen, allow_tail=0):
    """Bit-exact comparison of one channel's dump records; returns a list of problems."""
    problems = []
    want = [cph_records.expected_dump(d) for d in expected]
    if len(seen) < len(want) - allow_tail or len(seen) > len(want):
        problems.append(f"ch{chan}: {len(seen)} dump records, expected {len(want)}")
    for k, (w, s) in enumerate(zip(want, seen)):
        if (w.epoch, w.rx_time, w.sums, w.flags) != (s.epoch, s.rx_time, s.sums, s.flags):
            fields = []
            if w.rx_time != s.rx_time:
                fields.append(f"rx_time {s.rx_time} expected {w.rx_time}")
            if w.epoch != s.epoch:
                fields.append(f"epoch {s.epoch} expected {w.epoch}")
            if w.flags != s.flags:
                fields.append(f"flags {s.flags:#x} expected {w.flags:#x}")
            if w.sums != s.sums:
                fields.append(f"sums {s.sums} expected {w.sums}")
            problems.append(f"ch{chan} dump {k}: " + ", ".join(fields))
    for p in problems[:12]:
        log.error(p)
    return problems


def run_model(bench, chan, cfg, start, stop=None, posts=(), tics=(), loop_mode=False, trace=False):
    model = ChannelModel(cfg, start, stop, chan=chan, loop_mode=loop_mode)
    return model.run(bench.samples_i, bench.samples_q, posts=posts, tics=tics, trace=trace)


def check(problems, log=None, shown=None):
    """Logs the problems (the first `shown` of them) and fails the test if there are any."""
    if log is not None:
        for p in problems[:shown]:
            log.error(p)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"


async def within(awaitable, cycles, what, period_ns=PERIOD_NS):
    """Await a trigger, coroutine or task, and fail the test naming what it waited for if that takes
    more than the given clock cycles. A coroutine still running at the limit is ended, a task keeps running."""
    try:
        return await with_timeout(awaitable, cycles * period_ns, "ns")
    except SimTimeoutError:
        raise AssertionError(f"no {what} within {cycles} cycles") from None
