# Gate-level checks

`make gate` simulates the synthesized netlist of the reduced build (`NumEngines` 1, `AcqCorrelators`
32, every feature in) with the ASAP7 RVT cell models of the platform and the macro models in this
folder. It is not part of `make test` or CI, because a run takes more than an hour and a half.

## Netlist

`make synth-reduced` synthesizes the block at that size through the flow (`CPH_PNR_PARAMS_cph_top`
in `syn/config_pnr.mk`) and leaves the netlist in `build/syn/results/asap7/pnr_cph_top/base`, as
`1_synth.v` or, where the ORFS release writes no `1_synth.v`, as `1_2_yosys.v`. `make gate` runs it
first, unless `NETLIST=<file>` names another netlist.

The build folder holds a copy of the netlist whose top module is renamed `cph_top_gate`. `cph_top.sv`
wraps it under the name `cph_top` with the parameters of the RTL and stops the simulation for any
other values, so `dv/top/tb_top.sv` with its shared pieces (`dv/lib/cph_tb_player.sv` and
`dv/lib/cph_tb_engine.sv`, with the includes `cph_tb_ports.svh` and `cph_tb_body.svh`), the bench and the driver of the top-level tests are used as they are.
The netlist sits at `tb_top.engine.dut.u_netlist`. The rtl check puts the RTL converted by Yosys
(`cph_top_rtl.v`, also renamed `cph_top_gate`) in its place. All three checks run in Icarus under
cocotb.

## Checks

| check | test | passes when |
|---|---|---|
| model | `test_gate_model.test_ca_dumps` | one C/A channel (PRN 3, 0.9375 chip per sample) on 2,250 random samples writes two dump records whose epoch, receiver time, flags and sums equal the NumPy model, and no other dump record appears |
| rtl | `test_gate_model.test_ca_dumps` | as for model, on the RTL of the same build, with every unwritten macro word and every flop without reset unknown |
| known | `test_gate_x.test_outputs_known` | `pready_o`, `pslverr_o`, `awvalid_o`, `wvalid_o`, `bready_o`, `arvalid_o`, `rready_o`, `irq_o` and `pps_o` are 0 or 1 at every falling clock edge from the first cycle after `rst_ni` rises to the end of the run |

The known check starts with every flop and every macro unknown and sets no initial value. After reset
it reads `ID` against the specification, reads an unlisted address that must end with `pslverr_o`,
enables the record and TIC interrupts, sets up a ring with a threshold of one record, opens channel 0
and plays 420 samples while a TIC falls every 120 samples with a PPS edge at each. The records are
written through an AXI RAM that accepts every burst and read back while the samples arrive. The run
fails at the first cycle with an X or Z and names the signal, and it also fails when no record lands
or when `awvalid_o`, `wvalid_o`, `bready_o`, `irq_o` or `pps_o` never rises.

The model check gives the flops without reset random values before reset (`gate_state.py`), as the
2-state RTL tests do, and fills every macro word and read latch with random bits (`+macro_seed`,
`MACRO_SEED` in the Makefile, 11 by default). This is needed because the netlist forms some cleared
values from logic that reconverges on the old value. In the accumulators of `cph_corr_accum`, for
example, the sum of a new interval is built from the old word of the accumulator register file
although the clear masks it. With an unknown old word, Icarus gives unknown bits in the first sum of
the interval (bits 31, 26 and 15 of the early I sum of the data component, for instance), and they
spread through the carries into the dump record, although the sum is exact in silicon. The code rate
is higher than the nominal rate of `top::test_ca_one_channel`, so that two code epochs fit into
about 20,600 cycles.

Random macro contents would also hide a record that carries a word never written. The rtl check
covers that case. `make gate-rtl` converts the RTL of the reduced build with Yosys (slang front
end, `CPH_ASAP7_MACROS` defined, processes only, no optimization) into Verilog that Icarus reads,
with the macro models of this folder in place of the register files and RAM macros. The flops
without reset, the macro contents and the behavioural arrays all start unknown, so a record beat
that carries an unwritten word or a flop that was never loaded ends the run on the AXI write. Yosys
writes each `if` of the RTL as a `?:` operator, so an unknown condition gives unknown bits where the
two branches differ instead of taking the else branch. The check needs no netlist or flow and takes
about three minutes.

## Macro models

| model | address | data |
|---|---|---|
| `fakeram7_128x64` | 7 bits | 64 bits |
| `fakeram7_256x256` | 8 bits | 256 bits |
| `fakeram7_2048x39` | 11 bits | 39 bits |
| `fakeregfile_32x46` | 5 bits | 46 bits |
| `fakeregfile_64x64` | 6 bits | 64 bits |
| `fakeregfile_128x64` | 7 bits | 64 bits |

The pins are those of the platform LEF views and the read delay is the clock-to-`rd_out` delay of the
liberty views (0.218 ns for all three). With `ce_in` high and `we_in` low the addressed word appears on
`rd_out` 0.218 ns after the rising edge of `clk`. With `ce_in` and `we_in` high the word is written
and `rd_out` becomes unknown, because the views give no read data for a write cycle. With `ce_in` low
`rd_out` holds. An unknown `ce_in` or `we_in` makes the addressed word unknown, and an unknown address
in a write makes the whole array unknown. The contents start unknown, or random with `+macro_seed`.
The random fill is applied at the first falling clock edge, because the edge at time 0 comes before
the reset and writes with an unknown enable and address.

The three register files share `cph_fakeregfile_model.v`. They have a read port (`rclk`, `ren_in`,
`raddr_in`, `rdata_out`) and a write port with a bit mask (`wclk`, `wen_in`, `waddr_in`, `wdata_in`,
`wmask_in`), and the same read delay. With `ren_in` high the addressed word appears on `rdata_out`
0.218 ns after the rising edge of `rclk`, and a word written at the same edge is read as it was
before the write, which is the rule of the RAM wrapper. With `ren_in` low `rdata_out` holds. With
`wen_in` high the bits whose mask bit is set are written. An unknown enable or mask bit makes the
bits it may have written unknown, an unknown write address the whole array, and an unknown read
enable or address the read data. Their contents start as those of the RAM macros.

## Simulator

Icarus simulates the netlist (about 165,000 cells) at about 4 cycles per second, from the model
check's run time in the results below. Verilator needed more than 20 minutes and 6.5 GB only to
translate an earlier netlist of the block, and its C++ build ran out of memory next to a layout
run. It is therefore not used, although it would have run the unchanged `top::test_ca_one_channel`,
about 795,000 cycles and some 40 times the model check.

## Results

The checks ran from 1bc104b, whose RTL is that of this revision. The known and model checks ran on
the netlist of the reduced build that `make synth-reduced` made from it (Yosys 0.69): 164,747 cells.
The rtl check ran on its RTL as `make gate-rtl` converts it. The netlist's flop and macro counts,
its slack before placement and the cycle and record counts of the checks were not recorded.

| check | result | run time |
|---|---|---|
| known | passed | 874 s |
| model | passed | 5,131 s |
| rtl | passed | 191 s |

Each check passed as its row in the checks table above defines. The model check ran beside layout
runs.
