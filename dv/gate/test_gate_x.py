import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from cph_bench import Bench
from cph_cases import FAST_CA, ca
from cph_driver import REG, ST_RECORD, ST_TIC
from cph_synth import random_samples

# testbench names of the watched outputs and their port names
WATCHED = {
    "s_apb_pready": "pready_o",
    "s_apb_pslverr": "pslverr_o",
    "m_axi_awvalid": "awvalid_o",
    "m_axi_wvalid": "wvalid_o",
    "m_axi_bready": "bready_o",
    "m_axi_arvalid": "arvalid_o",
    "m_axi_rready": "rready_o",
    "irq": "irq_o",
    "pps": "pps_o",
}

ID_REDUCED = 0xC9A5_1F01
UNLISTED_ADDR = 0x03C
SAMPLES = 420
TIC_PERIOD = 120


class KnownMonitor:
    """Fails the test at the first cycle in which a watched output is X or Z."""

    def __init__(self, dut):
        self.dut = dut
        self.signals = {port: getattr(dut, name) for name, port in WATCHED.items()}
        self.cycles = 0
        self.high = dict.fromkeys(self.signals, 0)
        self.first_cycle = None

    async def run(self):
        dut = self.dut
        while str(dut.rst_n.value) != "1":
            await RisingEdge(dut.clk)
        self.first_cycle = int(dut.cycle.value)
        while True:
            await FallingEdge(dut.clk)
            bad = [f"{port}={value}" for port, value in
                   ((port, str(signal.value)) for port, signal in self.signals.items())
                   if value not in ("0", "1")]
            if bad:
                raise AssertionError(f"cycle {int(dut.cycle.value)}: {', '.join(bad)}")
            for port, signal in self.signals.items():
                self.high[port] += int(signal.value)
            self.cycles += 1


@cocotb.test()
async def test_outputs_known(dut):
    """From X with no initial values: control outputs stay 0 or 1 from the end of reset on."""
    bench = Bench(dut, seed=11)
    drv = bench.drv
    monitor = KnownMonitor(dut)
    cocotb.start_soon(monitor.run())
    await bench.start()

    # register accesses
    ident = await drv.reg("ID")
    assert ident == ID_REDUCED, f"ID {ident:#010x}, expected {ID_REDUCED:#010x}"
    _, error = await drv.probe(UNLISTED_ADDR)
    assert error, f"read of unlisted address {UNLISTED_ADDR:#05x} completed without pslverr_o"
    await drv.write(REG["IRQ_ENABLE"], 1 << ST_RECORD | 1 << ST_TIC)
    await bench.ring(size=32, threshold=1)

    # one channel and a TIC schedule with a PPS edge at every TIC
    samples_i, samples_q = random_samples(SAMPLES, seed=31)
    bench.load(samples_i, samples_q)
    await drv.chan_open(0, ca(5, 0, code_fcw=FAST_CA))
    await bench.play()
    await drv.tic(TIC_PERIOD, bench.current_sample() + 20, pps_offset=3, pps_frac=0x8000,
                  pps_width=4, pps_tics=1)

    # drain the ring while samples arrive
    records = []
    while int(dut.play_busy.value):
        await bench.cycles(400)
        records += await bench.records()
        await drv.write(REG["STATUS"], await drv.reg("STATUS"))
    await bench.cycles(300)
    records += await bench.records()

    bench.log.info("%d cycles checked from cycle %d, %d records, cycles high %s", monitor.cycles,
                   monitor.first_cycle, len(records), monitor.high)
    assert records, "no record reached the ring"
    for port in ("awvalid_o", "wvalid_o", "bready_o", "irq_o", "pps_o"):
        assert monitor.high[port], f"{port} never rose, so the run did not exercise it"
