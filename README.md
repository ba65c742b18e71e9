# Camphor-GNSS

Camphor-GNSS is a 36-channel triple-band GPS tracking and measurement engine for a timing receiver
chip. It tracks L1 C/A, L2C (CM and CL) and L5 (I5 and Q5) on any channel from three 40 Msps complex
4-bit sample streams, searches L1 C/A with 256 parallel correlators, closes carrier and code loops in
hardware and takes measurement snapshots of all channels on one common sample. It is written in
SystemVerilog for one 360 MHz clock on ASAP7.

```
 sample_l1/l2/l5 ──► cph_fe ──── sample bus (9 cycles per sample) ─────────────┐
 sample_strobe       │ receiver time, histograms, time-mark capture             │
 time_mark ─────────►┘                                                          │
                                                                                ▼
            ┌───────────── cph_corr: 4 engines × 9 slots ─────────────┐    cph_acq
 APB4 ──►   │ carrier/code NCOs, 3-bit sin/cos, 6 complex sums        │    4 Msps snapshot,
 cph_host ─►│ per slot, pending updates applied at the code epoch,    │    256 correlators,
 commands   │ cph_code: one universal generator per engine            │    peak tracker
            └──┬──────────────┬───────────────────┬───────────────────┘         │
               │ mailbox      │ mailbox           │ snapshots                   │
               ▼              ▼                   ▼                             │
           cph_loop ──► posts │              cph_meas ──► pps_o                 │
           CORDIC, divider,   │              TIC sets, PPS, marks               │
           PLL/FLL/DLL        ▼                   │                             │
                         cph_host: record arbiter, AXI4 ring writer ◄───────────┘
                                    │ 64-byte records          irq_o
                                    ▼
                                  AXI4 memory
```

## Features

- 36 channels in four engines of nine slots. A channel is a set of slot registers, never a copy of the
  datapath.
- One universal code generator per engine, time-multiplexed over its nine slots, with C/A, L2C
  (alternating CM and CL chips, both states kept) and L5 (I5 and Q5 on one channel, XA short cycle),
  NH10 and NH20 secondary codes, and early, prompt and late replicas at 0.1 to 1 chip spacing.
- Every NCO update (STEER or loop) lands at the channel's next dump epoch and reports the epoch used.
  Signed slews with a 32-bit fraction never lose or repeat a chip.
- Every TIC snapshots all channels on one sample. PPS placed on the nearest core cycle with the
  residual reported for sawtooth correction.
- Records (dump, measurement, acquisition, time mark) go to a ring in memory over AXI4, with a level
  interrupt and coalescing. Registers are behind an APB4 slave.
- Build parameters leave out L2C, L5, acquisition or the hardware loops.

The ports, registers, records and timing rules are specified in [doc/interface.rst](doc/interface.rst).

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the L1-only build, waivers in `rtl/lint` |
| `make elab` | Yosys (slang front end) elaboration of both builds, failing on a latch, a combinational loop or an undriven or multiply driven net |
| `make test` | unit tests (`dv/unit/*`), top-level tests (`dv/top`, default and L1-only builds) and closed-loop tracking tests (`dv/track`), cocotb on Verilator with assertions on |
| `make formal` | SymbiYosys proofs of chip continuity (`formal/code`, bounded at depth 20) and update hold-off (`formal/corr`, bounded at depth 40) |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv`, each on a copy of `rtl/` |
| `make coverage` | line, branch and cover-point coverage of every test folder |
| `make synth` | full-size synthesis and timing on ASAP7 at 360 MHz (not in CI) |

The test command, which `.ci/run` calls after installing the Python packages, is
`make -k -j$(nproc) lint elab test formal` followed by `make coverage` and `make mutants`.
The RTL file lists are `rtl/cph.f` (default build) and `rtl/cph_l1.f` (L2C and L5 left out). The C register
header is `sw/cph_regs.h`. The documents are in `doc/`: the interface specification, the tracking loops,
the acquisition engine, the test plan and the design review.

## Measured results

| item | requirement | measured | measured by |
|---|---|---|---|
| TIC record set in memory | 37 records within 500 cycles of the TIC strobe | 318 cycles | `make test`, `dv/top` test_tic_all_channels |
| PLL phase jitter, 35 to 50 dB-Hz (PLL 15 Hz, 1 ms) | within 15% of theory | within 8.5% for C/A and L5, no cycle slip | `make test`, `dv/unit/loop` test_jitter_ca, test_jitter_l5 |
| DLL code jitter, 35 to 50 dB-Hz (DLL 1 Hz, 1 chip) | within 15% of theory | within 8.5% for C/A and L5 | same tests |
| 36 simultaneous dumps through the loops | updates posted within 20,000 cycles | 3,492 cycles | `make test`, `dv/unit/loop` test_jitter_ca |
| search of one PRN, 21 Doppler × 4,000 code bins | at most 5.5 M cycles | 5,376,380 cycles (capture of 1.44 M cycles apart) | `make test`, `dv/unit/acq` test_full_search |
| detection at 42 dB-Hz | at least 95% | 200 of 200 seeds on the bit-exact model, the RTL bit-exact with it on two of them and on the full search | `make test`, `dv/unit/acq` test_detection_rate |
| synthesis, default build | 360 MHz at the slow corner | 784,390 cells, 122,169 µm², worst setup slack +599 ps at the slow corner and +1,301 ps at the fast corner, before placement | `make synth` |
| coverage | 90% of lines and branches | 98.8% of lines, 97.1% of branches, 31 of 31 cover points hit | `make coverage` |
| planted faults | 30, at most two waived | 27 killed by tests or assertions, 2 proved equivalent by eqy, 1 waived | `make mutants` |

The jitter figures per point, against the thermal-noise expressions cited in `doc/loops.rst`:

| C/N0 (dB-Hz) | C/A PLL (deg) | C/A DLL (chip) | L5 PLL (deg) | L5 DLL (chip) |
|---|---|---|---|---|
| 35 | 4.095 / 4.247 | 0.01641 / 0.01607 | 3.888 / 3.946 | 0.01586 / 0.01607 |
| 38 | 2.737 / 2.902 | 0.01108 / 0.01022 | 2.725 / 2.794 | 0.01010 / 0.01022 |
| 41 | 2.021 / 2.017 | 0.00715 / 0.00678 | 2.031 / 1.978 | 0.00637 / 0.00678 |
| 44 | 1.357 / 1.414 | 0.00496 / 0.00464 | 1.415 / 1.400 | 0.00454 / 0.00464 |
| 47 | 0.990 / 0.996 | 0.00347 / 0.00322 | 1.006 / 0.991 | 0.00314 / 0.00322 |
| 50 | 0.706 / 0.703 | 0.00222 / 0.00226 | 0.708 / 0.702 | 0.00237 / 0.00226 |

Each cell is measured / theory, over 36 channels with independent noise and 2,000 dumps per channel.

## Known issues

| issue | reason |
|---|---|
| Layout (`make pnr`) and the gate-level run of the routed netlist from X in Icarus have not been run | they are release checks outside CI and need hours of flow time; `syn/config_pnr.mk` takes one engine and 32 acquisition correlators |
| The synthesis slack is a figure before placement | it has no wire load and no clock tree; wide enable nets have no buffer tree until placement, so `make synth` prints the slack both raw and after `repair_design` (the two agree in this build) |
| The DLL keeps the rounding error of the posted code FCW as a steady code lag of up to about 1.2e-3 chip | error-feedback rounding of the code FCW is not built |
| Loop coherent lengths above 1 ms are implemented but not exercised by the loop testbench | the jitter targets are specified at 1 ms |
| The pilot polarity found at NH20 sync is not reported in `LOOP_STATUS` | the register has no field for it yet, so firmware cannot see the half-cycle ambiguity of the L5 pilot |
| The 95% detection figure is computed on the bit-exact acquisition model | one RTL search costs 5.4 M cycles, so the RTL is checked bit-exact against the model on two seeds and on the full 21 × 4,000 search |
| The proofs are bounded | chip continuity to depth 20 and update hold-off to depth 40 (`make formal`) |
| One planted fault is waived and two are proved equivalent | m10 pads bits that only an illegal secondary index reaches (reason in `dv/mutants/waived.tsv`); m22 and m25 change a bit that the truncation of a sum drops, proved by eqy |
| `rtl/loop/cph_loop_core.sv` is 673 lines | a little over the split rule of about 600 lines of logic; the rest is the sequencer and the shared arithmetic operands |
