import copy
import logging
import os
from dataclasses import dataclass, field

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

import aj_model as am
from aj_signals import pack_adc

PERIOD_NS = 2
MIN_SPACING = 9
LIVE_CYCLES = 36
MASK32 = (1 << 32) - 1
# cycles past the last planned strobe or access that the player and the sequencer may take
FINISH_CYCLES = 10_000
# well above the longest run between resets, about 280,000 cycles
WATCHDOG_CYCLES = 2_000_000

REG = {name: reg[0] for name, reg in am.GLOBAL_REGS.items()}


class WindowBoundError(Exception):
    """The model blanked more than the blanker's window bound allows.

    It is no AssertionError, so a test marked as a known failure still fails on it.
    """


class TracedBand(am.Band):
    """A model band that keeps, frame by frame, its blank flag, its blanker configuration and state.

    idle marks a frame after which nothing is left in the blanker (no episode, no post extension and
    no hit in the look-ahead line), so all later blanking comes from episodes that start later.
    """

    def __init__(self, index):
        super().__init__(index)
        self.trace = {name: [] for name in ("blank", "setting", "idle", "hit", "quiet", "post", "zero", "run")}

    def stage_entry(self, samples, cfg, frame0, continuous):
        # section 0 as the entry sees it, before this frame's notch stage
        zero = complex(am.z18(self.sections[0].zi), am.z18(self.sections[0].zq)) / 2**16
        before = self.post_entry
        out = super().stage_entry(samples, cfg, frame0, continuous)
        trace = self.trace
        for _, _, hit in out:
            trace["hit"].append(hit)
            trace["quiet"].append(self.quiet)
            trace["post"].append(before)
            trace["zero"].append(zero)
            trace["run"].append(self.run)
        return out

    def stage_decision(self, line, count, cfg, first):
        out = super().stage_decision(line, count, cfg, first)
        setting = (cfg.blank_en, cfg.pre, cfg.post, cfg.max_run)
        idle = (self.run == 0 and self.post_entry == 0 and self.post_decision == 0
                and not any(hit for _, _, hit in self.line_decision))
        for _, _, blank in out:
            self.trace["blank"].append(blank)
            self.trace["setting"].append(setting)
            self.trace["idle"].append(idle)
        return out


def traced_block():
    model = am.Block()
    model.bands = [TracedBand(n) for n in range(am.NUM_BANDS)]
    return model


def window_bound(setting):
    """(window, most blanked in it) of a blanker setting (blank_en, pre, post, max_run) as written."""
    _, pre, post, max_run = setting
    pre = am.clamp(pre, 0, am.MAX_PRE)
    max_run = am.clamp(max_run, 2, 65535)
    return max_run + post + 31, max_run - 1 + pre + post


def window_excess(trace):
    """The first window of frames that blanks more than the bound of its setting, or None.

    Each stretch of one setting is checked from its first idle frame on, so that every episode
    in the checked frames starts and ends under that setting.
    """
    blank = np.asarray(trace["blank"], dtype=np.int64)
    settings = trace["setting"]
    idle = trace["idle"]
    start = 0
    while start < len(settings):
        setting = settings[start]
        end = start
        while end < len(settings) and settings[end] == setting:
            end += 1
        first = next((f + 1 for f in range(start, end) if idle[f]), end)
        if setting[0] and end > first:
            window, most = window_bound(setting)
            span = min(window, end - first)
            sums = np.cumsum(np.concatenate([[0], blank[first:end]]))
            counts = sums[span:] - sums[:-span]
            worst = int(np.argmax(counts))
            if counts[worst] > most:
                return first + worst, span, int(counts[worst]), most
        start = end
    return None


def band_reg(band, name):
    return am.BAND_BASE + am.BAND_STRIDE * band + am.BAND_REGS[name]


def stats_reg(band, name):
    return am.STATS_BASE + am.BAND_STRIDE * band + am.STATS_REGS[name]


def event_reg(band, section, name):
    return am.EVENT_BASE + am.EVENT_STRIDE * (am.NUM_SECTIONS * band + section) + am.EVENT_REGS[name]


def stats_addresses():
    """Every register of a statistics set, STATS_SEQ first and last so a set is read consistently."""
    addrs = [REG["STATS_SEQ"], REG["STATS_INDEX_LO"], REG["STATS_INDEX_HI"]]
    for band in range(am.NUM_BANDS):
        base = am.STATS_BASE + am.BAND_STRIDE * band
        addrs += [base + offset for offset in range(0, 0x34, 4)]
    return addrs + [REG["STATS_SEQ"]]


@dataclass
class Command:
    """One scheduled APB access: setup phase in `cycle` (or when the previous one is done)."""
    cycle: int
    addr: int
    data: int = 0
    write: bool = True
    tag: object = None
    setup: int = -1
    done: int = -1
    rdata: int = 0
    pslverr: bool = False


@dataclass
class Run:
    """What one played schedule produced at the ports."""
    strobe_cycles: np.ndarray
    adc_i: np.ndarray
    adc_q: np.ndarray
    out_cycles: np.ndarray = None
    out_words: np.ndarray = None
    commands: list = field(default_factory=list)
    irq_changes: list = field(default_factory=list)
    start: int = 0


@dataclass
class Expected:
    """Model results of a run: one entry per accepted frame, and what the frames produced."""
    frames: np.ndarray
    frame_cycles: np.ndarray
    words: np.ndarray
    gain: np.ndarray
    engaged: np.ndarray
    stats: list
    events: list
    continuous: list
    dropped: np.ndarray = None
    initial: dict = None
    blank: np.ndarray = None
    entry: dict = None

    def frames_before(self, cycle, margin=0):
        """Number of this run's frames whose accepted strobe is more than margin cycles before cycle."""
        return int(np.searchsorted(self.frame_cycles, cycle - margin, side="left"))

    def live_range(self, access):
        """Frame counts whose state a live register can show to a read with its access phase in access.

        The specification places live updates within their frame but not at a cycle, so any frame
        whose strobe came in the LIVE_CYCLES before the access may or may not show.
        """
        return self.frames_before(access, LIVE_CYCLES), self.frames_before(access)

    def state_word(self, band, count):
        if count == 0:
            return self.initial["state"][band]
        return int(self.engaged[count - 1, band]) | int(self.gain[count - 1, band]) << 8

    def event_word(self, band, section, offset, count):
        limit = self.frames[0] + count if len(self.frames) else 0
        last = self.initial["events"][band][section]
        for event in self.events:
            if event.frame >= limit:
                break
            if (event.band, event.section) == (band, section):
                last = event
        engaged = (self.initial["state"][band] if count == 0 else int(self.engaged[count - 1, band])) >> section & 1
        return am.event_words(last, engaged)[offset]

    def status_sources(self):
        """(bit, earliest cycle, latest cycle) of every status bit set in the run."""
        sources = []
        for stats in self.stats:
            latch = int(self.frame_cycles[stats.frame - self.frames[0]]) + am.STATS_LATCH_CYCLES
            sources.append((am.ST_STATS_READY, latch, latch))
            if stats.blank_frac:
                sources.append((am.ST_BLANK_FRAC, latch, latch))
        for event in self.events:
            cycle = int(self.frame_cycles[event.frame - self.frames[0]])
            sources.append((am.ST_ENGAGE if event.engage else am.ST_RELEASE, cycle, cycle + LIVE_CYCLES))
        for frame, _ in self.continuous:
            cycle = int(self.frame_cycles[frame - self.frames[0]])
            sources.append((am.ST_CONTINUOUS, cycle, cycle + LIVE_CYCLES))
        for cycle in self.dropped:
            sources.append((am.ST_OVERRUN, int(cycle), int(cycle) + LIVE_CYCLES))
        return sources


def place(fixed, flexible):
    """Commands in sequencer order: fixed ones at their cycle, flexible ones in the next free slots.

    An access takes its setup and access cycles. Flexible commands keep their order and move later
    only, so a group of reads stays in order.
    """
    busy = set()
    for cmd in fixed:
        if cmd.cycle in busy or cmd.cycle + 1 in busy:
            raise ValueError(f"two fixed accesses meet in cycle {cmd.cycle}")
        busy |= {cmd.cycle, cmd.cycle + 1}
    last = -2
    for cmd in sorted(flexible, key=lambda c: c.cycle):
        cycle = max(cmd.cycle, last + 2)
        while cycle in busy or cycle + 1 in busy:
            cycle += 1
        cmd.cycle = cycle
        busy |= {cycle, cycle + 1}
        last = cycle
    return sorted(list(fixed) + list(flexible), key=lambda c: c.cycle)


def merge(before, after, reset_cycle):
    """Expected outputs of a run split by a reset: outputs due before the reset, then the new frames."""
    due = before.frame_cycles + am.OUT_DELAY < reset_cycle
    return Expected(
        frames=np.concatenate([before.frames[due], after.frames]),
        frame_cycles=np.concatenate([before.frame_cycles[due], after.frame_cycles]),
        words=np.concatenate([before.words[due], after.words]),
        gain=np.concatenate([before.gain, after.gain]),
        engaged=np.concatenate([before.engaged, after.engaged]),
        stats=before.stats + after.stats,
        events=before.events + after.events,
        continuous=before.continuous + after.continuous,
    )


def read_memh(path, width_bits):
    values = []
    if not os.path.exists(path):
        return values
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//") or line.startswith("@"):
                continue
            values.append(int(line.split()[0], 16) & ((1 << width_bits) - 1))
    return values


class Bench:
    def __init__(self, dut, seed=1, watchdog_cycles=WATCHDOG_CYCLES):
        self.dut = dut
        self.watchdog_cycles = watchdog_cycles
        self.watchdog_task = None
        self.log = logging.getLogger("cocotb.aj")
        self.rng = np.random.default_rng(seed)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk, timeout_max=200)
        logging.getLogger("cocotb.apb_host.s_apb").setLevel(logging.WARNING)
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        build = os.environ.get("AJ_BUILD_DIR", ".")
        self.files = {name: os.path.join(build, f"{name}.hex") for name in ("adc", "cmd", "out", "log", "irq")}
        self.model = traced_block()
        self.frame_cycles = []
        self.ready_cycle = 0
        self.last_accepted = None
        self.clock_started = False

    # clock and reset

    async def start(self, reset_cycles=8):
        dut = self.dut
        dut.rst_n.value = 0
        if not self.clock_started:
            cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
            self.clock_started = True
        if self.watchdog_task is not None:
            self.watchdog_task.cancel()
        self.watchdog_task = cocotb.start_soon(self.watchdog())
        for name in ("load", "play", "cmd_load", "cmd_run", "dump", "log_clear"):
            getattr(dut, name).value = 0
        dut.play_cycle.value = 0
        dut.play_count.value = 0
        dut.cmd_count.value = 0
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = 0
        dut.s_apb_pwdata.value = 0
        dut.s_apb_pstrb.value = 0xF
        dut.s_apb_pprot.value = 0
        await self.reset(reset_cycles)
        await self.clear_logs()
        await self.cycles(4)

    async def watchdog(self):
        """Fail a test that is still running after watchdog_cycles, so that a hang ends with an error."""
        await Timer(self.watchdog_cycles * PERIOD_NS, unit="ns")
        raise AssertionError(f"watchdog: test still running after {self.watchdog_cycles} cycles")

    async def clear_logs(self):
        dut = self.dut
        dut.log_clear.value = 1
        await self.edge()
        dut.log_clear.value = 0
        for name in ("out", "log", "irq"):
            if os.path.exists(self.files[name]):
                os.remove(self.files[name])

    async def reset(self, cycles=8):
        """Hold rst_n low for the given cycles and release it just after a rising edge.

        Returns the cycle in which rst_n rose. The internal reset ends two edges later, so the first
        strobe the block can accept is two cycles after it.
        """
        dut = self.dut
        await self.edge()
        dut.rst_n.value = 0
        for _ in range(cycles):
            await self.edge()
        dut.rst_n.value = 1
        rise = self.now()
        self.after_reset(rise)
        return rise

    def after_reset(self, rise):
        self.model = traced_block()
        self.frame_cycles = []
        self.ready_cycle = rise + 2
        self.last_accepted = None

    def now(self):
        return int(self.dut.cycle.value)

    async def edge(self):
        """Return just after a rising edge, once the testbench cycle count has stepped."""
        await RisingEdge(self.dut.clk)
        await Timer(1, unit="ps")

    async def cycles(self, count):
        for _ in range(count):
            await self.edge()

    async def wait_cycle(self, cycle):
        """Return just after the rising edge that starts the given cycle."""
        left = cycle - self.now()
        if left > 4:
            await Timer((left - 2) * PERIOD_NS, unit="ns")
        while self.now() < cycle:
            await self.edge()

    # register access

    async def read(self, addr):
        data = await self.apb.read(addr)
        return int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else int(data)

    async def write(self, addr, data):
        await self.apb.write(addr, data & MASK32)
        self.model.write(addr, data)

    async def access(self, addr, write=False, data=0, limit=64):
        """One APB access driven on the pins; returns (rdata, pslverr, setup cycle, access cycle)."""
        dut = self.dut
        if not self.apb.idle:
            await self.apb.wait()
        await self.edge()
        setup = self.now()
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_pwdata.value = data & MASK32
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        await self.edge()
        dut.s_apb_penable.value = 1
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if int(dut.s_apb_pready.value):
                break
        else:
            raise AssertionError(f"no pready for {addr:#x} within {limit} cycles")
        done = self.now()
        rdata = int(dut.s_apb_prdata.value)
        pslverr = bool(int(dut.s_apb_pslverr.value))
        await self.edge()
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        return rdata, pslverr, setup, done

    # playback

    def schedule(self, count, spacing=9, start=None):
        """Strobe gaps for count strobes at a fixed spacing."""
        return np.full(count, spacing, dtype=np.int64)

    async def play(self, adc_i, adc_q, gaps, start=None, commands=(), tail=64):
        """Play the ADC samples with the given gaps and run the commands; returns a Run."""
        run = self.prepare(adc_i, adc_q, gaps, self.now() + 40 if start is None else start, commands)
        await self.arm(run)
        await self.finish(run, tail)
        return run

    def prepare(self, adc_i, adc_q, gaps, start, commands=()):
        """Write the player and sequencer files; returns the Run to arm.

        adc_i, adc_q: int arrays [strobe, band] of 12-bit samples; gaps[k] is the number of cycles from
        strobe k to strobe k + 1 (below nine gives an overrun). The first strobe is in cycle `start`.
        Commands keep their order and take the bus as soon as their cycle has come.
        """
        adc_i = np.asarray(adc_i, dtype=np.int64).reshape(-1, am.NUM_BANDS)
        adc_q = np.asarray(adc_q, dtype=np.int64).reshape(-1, am.NUM_BANDS)
        gaps = np.asarray(gaps, dtype=np.int64)
        count = adc_i.shape[0]
        if count and gaps.min() < 1:
            raise ValueError("a strobe gap must be at least one cycle")
        cycles = start + np.concatenate([[0], np.cumsum(gaps[:-1])]) if count else np.zeros(0, np.int64)

        words = pack_adc(adc_i, adc_q)
        with open(self.files["adc"], "w") as handle:
            for k in range(count):
                word = int(gaps[k]) << 72 | int(words[k, 2]) << 48 | int(words[k, 1]) << 24 | int(words[k, 0])
                handle.write(f"{word:022x}\n")
        commands = sorted(commands, key=lambda c: c.cycle)
        with open(self.files["cmd"], "w") as handle:
            for cmd in commands:
                word = cmd.cycle << 64 | int(cmd.write) << 48 | cmd.addr << 32 | (cmd.data & MASK32)
                handle.write(f"{word:032x}\n")
            if not commands:
                handle.write("0\n")

        return Run(cycles, adc_i, adc_q, commands=commands, start=start)

    async def arm(self, run):
        """Load the files of a prepared run and start the player and the sequencer."""
        dut = self.dut
        count = len(run.strobe_cycles)
        start = run.start
        dut.load.value = 1
        dut.cmd_load.value = 1
        await self.edge()
        dut.load.value = 0
        dut.cmd_load.value = 0
        if count and self.now() + 3 >= start:
            raise RuntimeError(f"playback for cycle {start} armed too late")
        dut.play_cycle.value = int(start)
        dut.play_count.value = count
        dut.cmd_count.value = len(run.commands)
        dut.play.value = 1
        dut.cmd_run.value = 1
        await self.edge()
        dut.play.value = 0
        dut.cmd_run.value = 0
        await self.edge()

    async def finish(self, run, tail=64):
        """Wait for the player and the sequencer, then read the logs."""
        dut = self.dut
        count = len(run.strobe_cycles)
        end = max([int(run.strobe_cycles[-1]) if count else 0] + [c.cycle for c in run.commands])
        await self.wait_cycle(end + 1)
        deadline = end + 2 * len(run.commands) + FINISH_CYCLES
        while int(dut.play_busy.value) or int(dut.cmd_busy.value):
            if self.now() > deadline:
                raise AssertionError(f"player or sequencer still busy in cycle {self.now()} (strobe "
                                     f"{int(dut.play_index.value)} of {count}, access {int(dut.cmd_index.value)} "
                                     f"of {len(run.commands)})")
            await Timer(16 * PERIOD_NS, unit="ns")
        await self.cycles(tail)
        await self.collect(run)

    async def collect(self, run):
        dut = self.dut
        dut.dump.value = 1
        await self.edge()
        dut.dump.value = 0
        await self.edge()
        out = read_memh(self.files["out"], 88)
        run.out_cycles = np.asarray([w >> 24 for w in out], dtype=np.int64)
        run.out_words = np.asarray([w & 0xFFFFFF for w in out], dtype=np.int64)
        log = read_memh(self.files["log"], 192) if run.commands else []
        for cmd, entry in zip(run.commands, log):
            cmd.setup = entry >> 128
            cmd.done = (entry >> 64) & ((1 << 64) - 1)
            cmd.rdata = (entry >> 32) & MASK32
            cmd.pslverr = bool(entry & 1)
        changes = read_memh(self.files["irq"], 128)
        run.irq_changes = [(w >> 64, w & 1) for w in changes]
        await self.clear_logs()

    # model

    def expect(self, run, since=0, until=None):
        """Step the model through a run: accepted frames, with each write applied at its frame.

        A write lands before the first frame whose accepted strobe comes after its access phase, and a
        staging write also before a frame whose strobe is in its access phase. Only
        strobes and writes in cycles from `since` up to `until` are taken, to split a run at a reset.
        """
        cycles = run.strobe_cycles
        until = 1 << 62 if until is None else until
        keep = np.zeros(len(cycles), dtype=bool)
        for k, cycle in enumerate(cycles):
            if cycle < since or cycle >= until:
                continue
            if cycle >= self.ready_cycle and (self.last_accepted is None or cycle - self.last_accepted >= MIN_SPACING):
                keep[k] = True
                self.last_accepted = int(cycle)
        indices = np.nonzero(keep)[0]
        inside = (cycles >= max(since, self.ready_cycle)) & (cycles < until)
        dropped = cycles[inside & ~keep]
        first = self.model.frame
        initial = {
            "state": [b.engaged() | b.gain << 8 for b in self.model.bands],
            "events": [list(row) for row in self.model.last_event],
        }
        writes = [c for c in run.commands if c.write and since <= c.done < until]
        parts = []
        position = 0
        for cmd in writes + [None]:
            if cmd is None:
                stop = len(indices)
            elif am.BAND_BASE <= cmd.addr < am.STATS_BASE:
                # a staging write counts for a commit at a frame whose strobe is in its access cycle
                stop = int(np.searchsorted(cycles[indices], cmd.done, side="left"))
            else:
                stop = int(np.searchsorted(cycles[indices], cmd.done, side="right"))
            stop = max(stop, position)
            if stop > position:
                rows = indices[position:stop]
                parts.append(self.model.run(run.adc_i[rows], run.adc_q[rows]))
                position = stop
            if cmd is not None:
                self.model.write(cmd.addr, cmd.data)
        frame_cycles = cycles[indices]
        self.frame_cycles += frame_cycles.tolist()
        self.check_blank_windows()
        frames = slice(first, first + len(indices))
        traces = [band.trace for band in self.model.bands]
        blank = np.stack([np.asarray(t["blank"][frames], dtype=np.uint8) for t in traces], axis=1)
        entry = {name: np.stack([np.asarray(t[name][frames]) for t in traces], axis=1)
                 for name in ("hit", "quiet", "post", "zero", "run")}
        empty = np.zeros((0, am.NUM_BANDS), dtype=np.int64)
        out_i = np.concatenate([p.out_i for p in parts]) if parts else empty
        out_q = np.concatenate([p.out_q for p in parts]) if parts else empty
        packed = am.pack_output(out_i, out_q)
        words = packed[:, 0] | packed[:, 1] << 8 | packed[:, 2] << 16
        return Expected(
            frames=np.arange(first, first + len(indices)),
            frame_cycles=frame_cycles,
            words=words,
            gain=np.concatenate([p.gain for p in parts]) if parts else empty,
            engaged=np.concatenate([p.engaged for p in parts]) if parts else empty,
            stats=[s for p in parts for s in p.stats],
            events=[e for p in parts for e in p.events],
            continuous=[c for p in parts for c in p.continuous],
            dropped=dropped,
            initial=initial,
            blank=blank,
            entry=entry,
        )

    def check_blank_windows(self):
        """The window bound of the blanker on the model's blank flags of every frame so far."""
        for n, band in enumerate(self.model.bands):
            excess = window_excess(band.trace)
            if excess is not None:
                frame, span, count, most = excess
                raise WindowBoundError(f"model band {n}: {count} samples blanked in the {span} frames from "
                                       f"frame {frame}, at most {most} allowed")

    def preview(self, run):
        """Expected results of a prepared run with every access at its planned cycle, model untouched."""
        saved = (copy.deepcopy(self.model), list(self.frame_cycles), self.last_accepted)
        planned = [c.done for c in run.commands]
        for cmd in run.commands:
            cmd.done = cmd.cycle + 1
        expected = self.expect(run)
        for cmd, done in zip(run.commands, planned):
            cmd.done = done
        self.model, self.frame_cycles, self.last_accepted = saved
        return expected

    # checks

    def check_outputs(self, run, expected, problems, shown=8):
        """Every output strobe six cycles after its accepted strobe, and every sample bit-exact."""
        want_cycles = expected.frame_cycles + am.OUT_DELAY
        if len(run.out_cycles) != len(want_cycles):
            problems.append(f"{len(run.out_cycles)} output strobes, expected {len(want_cycles)}")
        count = min(len(run.out_cycles), len(want_cycles))
        bad_cycle = np.nonzero(run.out_cycles[:count] != want_cycles[:count])[0]
        for k in bad_cycle[:shown]:
            problems.append(f"frame {expected.frames[k]}: output strobe in cycle {run.out_cycles[k]}, "
                            f"expected {want_cycles[k]}")
        bad = np.nonzero(run.out_words[:count] != expected.words[:count])[0]
        for k in bad[:shown]:
            problems.append(f"frame {expected.frames[k]} (sample {expected.frames[k] - am.LATENCY}): "
                            f"output {run.out_words[k]:06x}, expected {expected.words[k]:06x}")
        if len(bad) > shown:
            problems.append(f"{len(bad)} output samples differ in all")

    def check_commands(self, commands, problems):
        """Each scheduled access started in its own cycle and took no wait state."""
        for cmd in commands:
            if cmd.done < 0:
                problems.append(f"access {cmd.addr:#x} at cycle {cmd.cycle} never completed")
            elif cmd.setup != cmd.cycle or cmd.done != cmd.setup + 1:
                problems.append(f"access {cmd.addr:#x} planned at {cmd.cycle}: setup {cmd.setup}, "
                                f"access {cmd.done}")

    async def play_and_check(self, run, problems, tb=True):
        """Play a prepared run, add the problems of its accesses, outputs and, with `tb`, the testbench
        assertions, and return the model's results."""
        await self.arm(run)
        await self.finish(run)
        expected = self.expect(run)
        self.check_commands(run.commands, problems)
        self.check_outputs(run, expected, problems)
        if tb:
            self.check_tb(problems)
        return expected

    def check_tb(self, problems):
        errors = int(self.dut.check_errors.value)
        if errors:
            problems.append(f"{errors} testbench assertion failures, the first in cycle "
                            f"{int(self.dut.check_first_error.value)}")

    def irq_at(self, run, cycle, before=0):
        """Value of irq in a cycle from the logged changes (before: the value ahead of the run)."""
        value = before
        for change_cycle, level in run.irq_changes:
            if change_cycle > cycle:
                break
            value = level
        return value


def check(problems, log=None, shown=20):
    """Log the problems and fail the test if there are any."""
    if log is not None:
        for p in problems[:shown]:
            log.error(p)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
