# Gate-level checks

`make gate` simulates the flow's netlist of the reduced block (`make synth-reduced`) in Icarus with
the platform's standard cell models and the memory models of this folder. The platform ships timing
views only, so every macro that the netlist instantiates needs a model here, and `make gate` stops
when one is missing.

| macro | model | ports | read during write |
|---|---|---|---|
| `fakeram7_128x64`, `fakeram7_256x256`, `fakeram7_2048x39` | `cph_fakeram_model.v` | one read or write port (`ce_in`, `we_in`) | read data unknown in a write cycle |
| `fakeregfile_32x46`, `fakeregfile_64x64`, `fakeregfile_128x64` | `cph_fakeregfile_model.v` | one read port (`ren_in`, `rclk`), one write port with a bit mask (`wen_in`, `wmask_in`, `wclk`) | old word |

Both models delay the read data by the clock-to-output time of the Liberty view (218 ps), start with
unknown contents, hold the read data while no read is issued, and corrupt what an unknown enable or
address may have written.
