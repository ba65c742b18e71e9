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

## Anti-jam front end

`cph_aj_top` is a companion block of its own, in `rtl/aj/` with the file list `rtl/cph_aj.f`, the
specification [doc/anti_jam.rst](doc/anti_jam.rst), the register header `sw/cph_aj_regs.h` and its
tests in `dv/aj/`. It sits between three 12-bit ADCs and the engine's sample ports, which it drives
with no glue, and it reuses only the engine's common wrappers.

```
 adc_l1/l2/l5 ──► cph_aj_in ──► cph_aj_blank ──────► cph_aj_notch ─────────► cph_aj_quant ──► sample_l1/l2/l5
 adc_strobe       strobe check  envelope, floor,    3 sections per band,    gain loop,       sample_strobe
                  DC removal    look-ahead, pre     one datapath for all    4-bit I and Q
                  input stats   and post extension  nine, engage/release
                                        cph_aj_regs: APB4, staged commits, statistics, irq_o
```

- One fixed latency of 15 samples in every mode and through every commit. The output strobe is the
  accepted input strobe delayed by six cycles.
- Pulse blanking with an adaptive or fixed threshold, up to 8 samples of pre-extension and 255 of
  post-extension, clip blanking, a bound on continuous blanking and a pulse count with hold-off.
- Three cascaded adaptive complex notch sections per band on one time-multiplexed datapath, with
  engage and release events that carry the zero and the output index they take effect at, so that
  firmware can correct the notch's code and carrier shift.
- Per-band gain loop and 4-bit requantization, statistics latched as one set per window.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the L1-only build and on the anti-jam block, waivers in `rtl/lint` |
| `make elab` | Yosys (slang front end) elaboration of the three builds, failing on a latch, a combinational loop or an undriven or multiply driven net |
| `make test` | unit tests (`dv/unit/*`), top-level tests (`dv/top`, default and L1-only builds) closed-loop tracking tests (`dv/track`), and the anti-jam block's model, top-level, target and system tests (`dv/aj/*`), cocotb on Verilator with assertions and coverage collection on |
| `make formal` | SymbiYosys proofs of chip continuity (`formal/code`), update hold-off (`formal/corr`) and the record path (`formal/ring`) |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` of the units listed in `dv/mutants/units.txt`, each on a copy of `rtl/` |
| `make coverage` | the test runs of `make test`, then line, branch and cover-point coverage merged from their databases |
| `make synth` | full-size synthesis and timing of the engine on ASAP7 at 360 MHz, with cells and area per unit, then `make synth-aj` (not in CI) |
| `make synth-aj` | synthesis and timing of the anti-jam block from `syn/config_aj.mk` (not in CI) |
| `make pnr` | layout of the engine's `cph_code`, `cph_fe`, `cph_acq` (eight correlators), `cph_corr`, `cph_loop`, `cph_meas` and `cph_host` (one engine) and of the anti-jam block's `cph_aj_in`, `cph_aj_blank`, `cph_aj_notch`, `cph_aj_quant` and `cph_aj_regs`, one unit at a time, through the OpenROAD flow, then `make sta-top` (not in CI) |
| `make sta-top` | the routed netlists and parasitics of each block's unit layouts joined under its top's own logic and timed at both corners (not in CI) |
| `make gate` | the flow's netlist of the whole block at one engine and 32 correlators (`make synth-reduced`) in Icarus: a C/A channel to dump records, and the control outputs known after reset from X (not in CI) |
| `make gate-rtl` | the same C/A dump test on the RTL of the reduced build in Icarus, with flops without reset and every unwritten RAM word unknown (not in CI) |

The test command, which `.ci/run` calls after installing the Python packages, is
`make -k -j$(nproc) lint elab test formal coverage` followed by `make mutants`. Every test folder
runs once with coverage collection on, and `make coverage` merges the databases of that run. It
fails when a figure is below its target or a folder left no coverage data. `COVERAGE=0` builds the
tests without coverage.

The longest folders (`dv/unit/loop`, `dv/unit/acq` and `dv/track`) run in shards on one Verilator
build of the folder. Each shard runs the tests listed for it in `SHARDS_<folder>` of the
Makefile, and a last shard runs every test that no list names. A listed test that leaves no result
fails its shard. `make run-test-loop` runs one folder with all its shards. A folder whose tests read
the results of an earlier test cannot be sharded, which is why `dv/aj/system` runs whole.

Each planted fault runs the one test that its row of `dv/mutants/mutants.tsv` names (or its whole
folder where the row says `all`), and the rows share the compiled Verilator runtime. A survivor with
a file in `dv/mutants/equiv` is proved equivalent by yosys-abc `dsec` on both sides of the unit from
any common power-up state.

One `.ci/run` of f33f6e5, whose code is this revision's (the later commits change only documents),
from a fresh clone with an empty HOME took 103 minutes on four cores at low priority beside the
layout runs: 382 tests passed with 19 expected failures, every proof passed, and the 67 planted
fault rows took 553 s.

The RTL file lists are `rtl/cph.f` (default build), `rtl/cph_l1.f` (L2C and L5 left out) and `rtl/cph_aj.f`
(anti-jam block). The C register headers are `sw/cph_regs.h` and `sw/cph_aj_regs.h`. The documents are in `doc/`: the interface specification, the tracking loops,
the acquisition engine, the anti-jam front end and its test plan, the test plan and the design review.

## Release

Release 1.0 is not claimed yet, because the two loop faults in the known issues are open. The block
has every feature of the specification. A release needs a passing layout of every unit from one
config and SDC, a pass of `make sta-top` on those layouts, which times the paths between the units,
and a gate-level pass of the reduced netlist. On this revision every unit of the engine and of the
anti-jam block has a passing layout, `make sta-top` passes on both blocks, the gate-level run passes
and the full-size synthesis of both blocks ran.

## Measured results

| item | requirement | measured | measured by |
|---|---|---|---|
| TIC record set in memory | 37 records within 500 cycles of the TIC strobe | 319 cycles | `make test`, `dv/top` test_tic_all_channels |
| PLL phase jitter, 35 to 50 dB-Hz (PLL 15 Hz, 1 ms) | within 15% of theory | within 6.8% for C/A and L5, no cycle slip | `make test`, `dv/unit/loop` test_jitter_ca, test_jitter_l5 |
| DLL code jitter, 35 to 50 dB-Hz (DLL 1 Hz, 1 chip) | within 15% of theory | within 14.7% (C/A at 44 dB-Hz), all other points within 9.2% | same tests |
| 36 simultaneous dumps through the loops | updates posted within 20,000 cycles | 3,708 cycles from the first dump event to the last post | `make test`, `dv/unit/loop` test_jitter_ca |
| coherent lengths of 5 and 20 ms (C/A) and 10 and 20 ms (L5) at 40 dB-Hz | lock held without a slip over 200 long dumps | no slip, jitter from the first long dump within 8.2% of theory at the programmed bandwidth, C/A at 1 ms before the change within 5.5%; 20 ms C/A also closed-loop at the top level | `make test`, `dv/unit/loop` test_coherent_*, `dv/track` test_long_coherent_ca |
| noise-free code error of the loops against a floating-point loop on the same integer sums | within 5e-6 chip | 1.2e-7 chip at both handover points | `make test`, `dv/unit/loop` test_code_bias_float |
| C/N0 estimate, 35 to 50 dB-Hz at 1, 10 and 20 ms | within 0.1 dB of the estimator on the same sums, within 1 dB of the truth | within 0.027 dB of the estimator, block means within 0.54 dB of the truth | `make test`, `dv/unit/loop` test_cn0_estimator |
| search of one PRN, 21 Doppler × 4,000 code bins | at most 5.5 M cycles | 5,376,380 cycles (capture of 1.44 M cycles apart) | `make test`, `dv/unit/acq` test_full_search |
| detection at 42 dB-Hz | at least 95% | 200 of 200 seeds on the bit-exact model; the RTL bit-exact with it and detected on the eight smallest-margin seeds (0.55 to 0.96 dB) and on the full search | `make test`, `dv/unit/acq` test_detection_rate |
| proofs | chip continuity, update hold-off, record path | all unbounded by k-induction (depths 4, 12 and 4), the record-path progress bound at depth 31 | `make formal` |
| synthesis, default build | 360 MHz at the slow corner | 413,080 cells, 90,163 µm², 81,785 timing endpoints of which 24,118 are input pins of the 233 macros; worst setup slack -337.1 ps at WC on the unbuffered fanout of a command flop of the host into the write data of a mailbox macro of engine 3, +797.9 ps after `repair_design` (+1,124.7 ps at macro pins), and +817.5 ps at BC, before placement | `make synth` |
| layout, `cph_code` | every net routed, no DRC violation, no negative slack at WC and BC | 9,339 cells, 0 unrouted nets, 0 DRC violations, setup slack +819.8 ps (WC) and +1,396.8 ps (BC), hold slack +47.4 ps (WC) and +22.8 ps (BC) | `make pnr` (`pnr-cph_code`) |
| layout, `cph_fe` | same | 44,569 cells, 0 unrouted nets, 0 DRC violations, setup slack +585.3 ps (WC) and +716.0 ps (BC), hold slack +58.7 ps (WC) and +19.2 ps (BC), port inputs against the tighter bound; detailed routing took 43 minutes at eight threads and peaked at 16.0 GB | `make pnr` (`pnr-cph_fe`) |
| layout, `cph_acq` with eight correlators and its two snapshot macros | same | 26,534 cells, 0 unrouted nets, 0 DRC violations, setup slack +1,120.0 ps (WC) and +1,521.8 ps (BC), hold slack +20.8 ps (WC) and +0.4 ps (BC), with hold repaired at a margin of 50 ps (`CPH_PNR_HOLD_MARGIN_cph_acq`); detailed routing took 26 minutes at eight threads beside the CI run and peaked at 12.5 GB | `make pnr` (`pnr-cph_acq`) |
| layout, `cph_meas` at one engine | same | 14,963 cells, 0 unrouted nets, 0 DRC violations, setup slack +821.2 ps (WC) and +1,390.2 ps (BC), hold slack +53.9 ps (WC) and +23.7 ps (BC) | `make pnr` (`pnr-cph_meas`) |
| layout, `cph_host` at one engine | same | 13,718 cells, 0 unrouted nets, 0 DRC violations, setup slack +223.3 ps (WC) and +691.4 ps (BC), hold slack +60.8 ps (WC) and +25.9 ps (BC), port inputs against the tighter bound; detailed routing took 31 minutes at three threads beside other runs and peaked at 4.9 GB | `make pnr` (`pnr-cph_host`) |
| layout, `cph_loop` at one engine | same | 34,159 cells, 0 unrouted nets, 0 DRC violations, setup slack +543.3 ps (WC) and +858.3 ps (BC), hold slack +46.6 ps (WC) and +30.5 ps (BC), with the RAM macros at a halo of 4 um (`CPH_PNR_HALO_cph_loop`); detailed routing took 44 minutes at eight threads beside the CI run and peaked at 13.9 GB | `make pnr` (`pnr-cph_loop`) |
| layout, `cph_corr` at one engine | same | 38,332 cells, 0 unrouted nets, 0 DRC violations, setup slack +451.4 ps (WC) and +1,249.2 ps (BC), hold slack +56.9 ps (WC) and +9.2 ps (BC), at 30% utilization with a macro halo of 4.5 um (`CPH_PNR_UTIL_cph_corr`, `CPH_PNR_HALO_cph_corr`); detailed routing took 35 minutes at eight threads and peaked at 18.0 GB | `make pnr` (`pnr-cph_corr`) |
| joined timing of the engine's seven layouts | no negative setup or hold slack at WC and BC | passed: setup slack +559.9 ps (WC) and +715.2 ps (BC), +566.4 ps and +1,223.7 ps across units; hold slack +20.8 ps (WC) and +8.3 ps (BC), +158.6 ps and +41.1 ps across units | `make sta-top` |
| gate-level netlist | one top-level test passes, control outputs known after reset from X | the C/A dump test passed (5,131 s in Icarus beside the layout runs) and the control outputs were known on every cycle after reset from X with traffic (874 s), on the reduced netlist (164,747 cells) synthesized from 1bc104b, whose RTL is this revision's; the RTL form of 1bc104b with unwritten words unknown passes (191 s) | `make gate`, `make gate-rtl` |
| coverage | 90% of lines and branches, every cover point of the test plans | 99.4% of lines and 98.8% of branches over the engine and the anti-jam block, 65 of 65 cover points, from the `make test` runs | `make coverage` |
| planted faults, engine | 30 drawn, 6 placed in the correlator's alignment logic and 1 in the acquisition's search-time count, at most two waived | 34 killed by tests or assertions, 2 proved equivalent (m22, m25), 1 waived (m10), with m30 retired because its line is gone and m61 drawn in its place; the six placed rows (m62 to m67) took 142 s with two jobs, and m62 is stopped by the `epoch_mod_count` assertion; the placed row m68 is killed by `dv/unit/acq` test_abort_and_reset in 74 s inside the CI run; each row runs the one test that its row names, m19 its whole folder | `make mutants` |
| planted faults, anti-jam | 30, at most two waived | 24 killed by tests or assertions, 4 proved equivalent (m38, m42, m55, m56), 2 waived (m40, m57) | `make mutants` |

The twelve layouts and both joins of `make sta-top` ran in one build tree. The eight units that take
none of a block's input ports were laid out from 66cb5c4 and the four that do from e2718e0. The
later commits only make the SDC fail on a listed port input that a unit lacks and change documents,
so every unit has this revision's constraints. The RTL is that of 1bc104b, from which the gate-level
run in the table above was made. The layouts of `cph_code`, `cph_meas`, `cph_corr`, `cph_loop` and
`cph_acq` reproduced the figures of 1bc104b exactly.

The jitter figures per point at 1 ms, against the thermal-noise expressions cited in `doc/loops.rst`
(which also gives the figures for the long coherent lengths):

| C/N0 (dB-Hz) | C/A PLL (deg) | C/A DLL (chip) | L5 PLL (deg) | L5 DLL (chip) |
|---|---|---|---|---|
| 35 | 4.123 / 4.247 | 0.01488 / 0.01607 | 3.885 / 3.946 | 0.01458 / 0.01607 |
| 38 | 2.705 / 2.902 | 0.00975 / 0.01022 | 2.724 / 2.794 | 0.00962 / 0.01022 |
| 41 | 2.042 / 2.017 | 0.00631 / 0.00678 | 2.031 / 1.978 | 0.00622 / 0.00678 |
| 44 | 1.354 / 1.414 | 0.00532 / 0.00464 | 1.415 / 1.400 | 0.00448 / 0.00464 |
| 47 | 0.973 / 0.996 | 0.00302 / 0.00322 | 1.006 / 0.991 | 0.00308 / 0.00322 |
| 50 | 0.693 / 0.703 | 0.00232 / 0.00226 | 0.708 / 0.702 | 0.00225 / 0.00226 |

Each cell is measured / theory, over 36 channels with independent noise and 2,000 dumps per channel,
with the DLL integrator at its default shift of 10.

Cells and area per unit of the full-size default build (`make synth` from f33f6e5, whose RTL is this
revision's, the units kept as hierarchy, `cph_code` counted apart from the rest of `cph_corr`).
Before the slot state, sums, mailbox, snapshot banks and loop configuration moved into register files
the same build was 818,578 cells and 126,467 µm².

| unit | cells | area (µm²) |
|---|---|---|
| `cph_corr` (four engines, without their code generators) | 74,616 | 30,818 |
| `cph_acq` (256 correlators) | 205,834 | 35,275 |
| `cph_loop` | 34,563 | 8,032 |
| `cph_meas` | 15,745 | 4,363 |
| `cph_fe` | 38,282 | 5,430 |
| `cph_code` (four generators) | 31,233 | 4,489 |
| `cph_host` | 12,734 | 1,750 |
| top-level glue | 73 | 6 |
| total | 413,080 | 90,163 |

The layout takes units one at a time because neither block fits one layout run: even at one engine
and 32 correlators the engine is 164,747 cells (`make synth-reduced`), and the anti-jam block is
136,733 cells (`make synth-aj`). `make pnr` lays out every unit of both blocks from
`syn/config_pnr.mk` and the SDC at 360 MHz (2,777 ps), the engine's units each at the parameters of
its instance in a top of one engine and eight acquisition correlators, the anti-jam units at full
size. Every port but `time_mark_i` has input and output delays of 30% of the period (maximum) and 2%
(minimum), counted from the clock at one of the unit's own registers. `time_mark_i` has a maximum
delay of 30% and a minimum of 2% of the period to the first flop of its synchronizer. The 30% budgets
of two units overlap on a path between them, so the unit layouts alone do not show that a block
closes. `make sta-top` therefore joins the routed netlists and parasitics of each block's units under
its top's own logic (synthesized with the units as black boxes) and times the joined netlist at both
corners. It assumes a top-level clock tree that balances the units, modelled as a delay on each
unit's clock input equal to the largest unit insertion delay less its own, and the wires between the
units carry no parasitics. At the top `rst_ni` has a false path, because it only reaches the flops of
the reset synchronizer, which resolve its release, and the top's own logic is synthesized but never
placed or hold-repaired.

At the top the block's input ports are timed from the top's reference register, which the balanced
tree can place about 100 ps ahead of the registers of the unit that takes the port. The units that
take the block's input ports (`cph_fe`, `cph_host`, `cph_aj_in` and `cph_aj_regs`) therefore repair
the hold of those inputs against a minimum input delay 120 ps earlier than 2% of the period
(`CPH_PORT_HOLD_MARGIN`), so the hold figures of their layouts are against that tighter bound. The
top keeps the 2% bound.

## Anti-jam front end: measured results

The C/N0 losses come from the reference model (`dv/aj/model`) in a compiled copy of one band that is
bit-exact with it on the first 20,000 samples of every case. Each case runs 210 ms: 10 ms to settle
and 200 dumps of 1 ms, with C/A PRNs 1 to 4 or L5 PRNs 1 and 2 at 45 dB-Hz in noise of 4 LSB per
component at the ADC. The loss is the mean over the satellites of the ratio of prompt SNRs against
the same signal and noise through the block with the blanker and the notches off, because a single CW
falls on one 1 kHz line of the code, whose power differs from the sinc^2 envelope by several dB. The
RTL ran the first 20,000 samples of every case and matched the model on every output sample. The CW
cases use `m` = 6, `mu_shift` = 14, `engage_ratio` = 0x13 and `release_ratio` = 0x11 (`mu_shift` = 12
where the CW switches on), with the blanker off where only CW is present. The pulse and
no-interference cases use the reset values.

| target | requirement | measured | from | make target and test |
|---|---|---|---|---|
| latency | exactly 15 samples in every mode and through commits, strobe spacing kept | exactly 15 samples in every mode and across commits, every strobe 6 cycles after its input | RTL | `make test`, `dv/aj/top` test_latency_every_mode, test_mode_changes_mid_stream, test_commit_at_strobe_edge, test_strobe_spacing |
| no interference, reset values | at most 0.2 dB, no section engaged, at most 1e-4 blanked | 0.00 dB on C/A and L5, no section engaged, no sample blanked | model | `make test`, `dv/aj/targets` test_no_interference |
| one CW once engaged, J/N 20 to 50 dB, 0.5 to 18 MHz | at most 1.5 dB | 0.00 to 0.03 dB from 2 to 18 MHz, 0.87 to 1.11 dB at 0.5 MHz up to J/N 35 dB, 1.99 dB at 0.5 MHz and J/N 50 dB (missed) | model | `make test`, `dv/aj/targets` test_one_cw |
| one CW, mitigation off | within 1 dB of the formula, at least 10 dB where it exceeds 11 dB | 14.0 to 32.9 dB at the four points above 11 dB; 6.26 dB against 4.85 dB at 2 MHz and 6.79 dB against 3.36 dB at 18 MHz, J/N 20 dB (missed) | model | `make test`, `dv/aj/targets` test_one_cw_mitigation_off |
| three CW at J/N 40 dB (-2.5, 1 and 4 MHz) | at most 2.5 dB | 0.90 dB, all three sections engaged | model | `make test`, `dv/aj/targets` test_three_cw |
| CW switched on at J/N 50 dB (2 MHz), blanker on | engaged, power before the gain within 1 dB within 10,000 samples | engaged 4,127 samples after switch-on (4,835 at J/N 20 dB), +0.14 dB (+0.16 dB at J/N 20 dB), the blanking episode tripped at its bound | model | `make test`, `dv/aj/targets` test_cw_switch_on, test_long_run_bound |
| CW swept from -5 to +5 MHz at 1 MHz per ms, J/N 40 dB | at most 3 dB | 3.25 dB (missed) | model | `make test`, `dv/aj/targets` test_swept_cw |
| pulse pairs on L5, peak J/N 30 to 60 dB, reset values | at most 0.5 dB above 10 log10(1 / (1 - duty)) and 1.5 dB, blanked count within the envelope bound, every pulse counted once | 0.92, 0.95, 0.98 and 1.01 dB at 30, 40, 50 and 60 dB against allowances of 0.50, 0.60, 0.69 and 0.76 dB; blanked counts within their bounds; each of the 2,866 pulses counted once at every level | model | `make test`, `dv/aj/targets` test_pulse_pairs |
| blanking ends, every pattern of hits | each episode blanks only samples `a - pre` to `a + max_run - 2 + post`, blanking back at its no-interference level within `max_run + pre + post` samples of a pulse's first raw sample, the window bound | pulse pairs on a CW at J/N 25 dB (32 a band): blanking ended at most 1,063 samples after a pulse's first raw sample against 1,072; single pulses of 300 to 2,000 samples on an engaged zero start a second episode (missed, see known issues); the window bound met on every model run of the top-level tests and, exactly, on random hit patterns at the limits of `pre`, `post` and `max_run` | RTL, model | `make test`, `dv/aj/top` test_blank_ends_after_pulse_on_cw, test_long_pulses_engaged_zero, `dv/aj/model` test_blanked_window_bound, the window assertion of `cph_aj_blank` |
| CW at J/N 40 dB and pulse pairs at 60 dB on L5 | at most 2.5 dB, notch engaged through every blank | 1.63 dB, section 0 engaged through every measured dump, no event after settling | model | `make test`, `dv/aj/targets` test_cw_and_pulses |
| notch shift, 1-chip spacing | within 10% or 1 ns of the prediction | engine: 88.5 ns against 64.5 ns (C/A, 0.5 MHz) and -2.22 ns against 0.40 ns (C/A, 2 MHz) (missed, cause in known issues); model: 91.0 ns against 64.5 ns (C/A, 0.5 MHz, missed), -0.52 ns against 0.40 ns (C/A, 2 MHz) and -2.76 ns against -2.20 ns (L5, 1 MHz) | RTL with the engine, model | `make test`, `dv/aj/system` test_notch_shift_500khz, test_notch_shift_2000khz, `dv/aj/targets` test_notch_shift_model |
| tracking through a CW at J/N 40 dB on L1 | lock held, reported C/N0 against the interference-free channel | lock held on every TIC outside the switch-on, 0.36 dB (0.5 MHz) and -0.13 dB (2 MHz) | RTL with the engine | `make test`, `dv/aj/system` test_track_through_cw |
| synthesis of the anti-jam block | 360 MHz at the slow corner | 136,733 cells, 18,331 µm² (notch 61,146, blank 34,149, regs 15,483, quant 14,979, in 10,971), worst setup slack +42.0 ps at WC before `repair_design` (an APB input through an unbuffered fanout into the read data register) and +927.7 ps after, +1,424.5 ps at BC, before placement | RTL | `make synth-aj` |
| layout, `cph_aj_in` | every net routed, no DRC violation, no negative slack at WC and BC | 13,191 cells, 0 unrouted nets, 0 DRC violations, setup slack +411.3 ps (WC) and +1,246.1 ps (BC), hold slack +56.8 ps (WC) and +27.6 ps (BC), port inputs against the tighter bound | RTL | `make pnr` (`pnr-cph_aj_in`) |
| layout, `cph_aj_blank` | same | 35,931 cells, 0 unrouted nets, 0 DRC violations, setup slack +150.6 ps (WC) and +1,117.3 ps (BC), hold slack +49.0 ps (WC) and +20.4 ps (BC); detailed routing took 25 minutes at eight threads and peaked at 12.2 GB | RTL | `make pnr` (`pnr-cph_aj_blank`) |
| layout, `cph_aj_notch` | same | 65,616 cells, 0 unrouted nets, 0 DRC violations, setup slack +732.4 ps (WC) and +1,571.6 ps (BC), hold slack +52.3 ps (WC) and +21.5 ps (BC); detailed routing took 43 minutes at eight threads and peaked at 20.2 GB | RTL | `make pnr` (`pnr-cph_aj_notch`) |
| layout, `cph_aj_quant` | same | 15,923 cells, 0 unrouted nets, 0 DRC violations, setup slack +272.1 ps (WC) and +1,182.1 ps (BC), hold slack +50.7 ps (WC) and +26.0 ps (BC) | RTL | `make pnr` (`pnr-cph_aj_quant`) |
| layout, `cph_aj_regs` | same | 21,663 cells, 0 unrouted nets, 0 DRC violations, setup slack +747.5 ps (WC) and +1,014.4 ps (BC), hold slack +65.8 ps (WC) and +23.5 ps (BC), port inputs against the tighter bound | RTL | `make pnr` (`pnr-cph_aj_regs`) |
| joined timing of the five layouts | no negative setup or hold slack at WC and BC | passed: setup slack +429.9 ps (WC) and +1,357.6 ps (BC), +781.5 ps and +1,826.3 ps across units; hold slack +61.7 ps (WC) and +27.1 ps (BC), +157.6 ps and +74.9 ps across units | RTL | `make sta-top` |
| RTL against the model | every output sample of every case | 32 cases of 20,000 samples, all bit-exact | RTL | `make test`, `dv/aj/targets` test_rtl_matches_model |

The system test runs `cph_aj_top` into `cph_top` for 200,000 samples (about 200 s of simulation after a
build of about five minutes). It tracks C/A at its real chip rate on a 40-chip code, so that the
loops settle in that time, on three bands with the same satellite and noise: a CW at 0.5 MHz on L1, none
on L2 and a CW at 2 MHz on L5. The shift is the change of each channel's code and carrier phase
against the interference-free channel, from the TICs before the CW against the TICs after the loops
settled. In CI the `dv/aj/targets` folder takes about five minutes at `-j2` (the model runs and the
RTL runs in parallel).

## Known issues

| issue | reason |
|---|---|
| The synthesis slack is a figure before placement | it has no wire load and no clock tree; wide enable nets have no buffer tree until placement, so `make synth` prints the slack both raw and after `repair_design` |
| `dv/unit/loop` test_rounding_bias fails (expected failure) | with the handover FCWs of a STEER the noise-free code error settles at 3.15e-5 chip (1/32 LSB point) and 3.50e-5 chip (1/2 LSB point) against 1e-5; the loops add at most 1.2e-7 chip to a floating-point loop on the same integer sums (test_code_bias_float), which itself rests there because the early and late sums round to equal values over about ±3.9e-5 chip at 50 dB-Hz, so the limit needs finer sums from the correlator |
| Loops: a dump that is held out after a seed whose post sets 1 or 5 ms can declare phase lock and release the FLL on a channel that is not locked | found by reading the RTL and measured on a probe bench that is not part of the suite. A held dump skips the smoothing but still runs the lock test on the seeded amplitude A and quadrature B, and B is seeded as A / 2, so A > 2B holds exactly when A is odd. A is always even for seeds at 2, 4, 10 and 20 ms. A held dump follows a seed where `ctrl[7:5]` is 5 ms without `ctrl[4]` (the 1 ms dump where the seed post lands) and where the seed post sets 1 ms while a STEER holds the channel at a longer length. On the probe, 17 of 36 C/A channels seeded for 5 ms at 45 dB-Hz locked on the held dump, and with a 15 Hz frequency error the lock held for 117 to 153 dumps with the FLL off. The lock clears only when A falls below B. A held dump never enters a C/N0 block |
| Loops: the first one-epoch dump after a held long dump takes an FLL error over (L + 1) / 2 epochs as one epoch | found by reading the RTL and measured on the same probe bench. The held dump still becomes the angle and sign history, and the next dump is not marked as skipped because its interval is one epoch. At 20 ms and a 10 Hz error the frequency steps of that dump were 0.29 to 0.61 Hz, about ten times a one-epoch step, and the angle step aliases above about 24 Hz. A seed from a long dump that is followed by a 1 ms dump loads the same history. Bit sync takes at most one extra count from it, which its thresholds absorb |
| L5 at 20 ms: the 1 ms loop before the long length can still ring from an FLL step at start-up | in `dv/unit/loop` test_coherent_l5_20ms one channel in eight shows 6.3 degrees over the last second before the change and the 1 ms PLL jitter of that window is 58% above theory (reported, not limited); the long length waits 1.5 s after lock and its jitter from the first long dump is within 8.2% |
| The chip-continuity proof holds with the secondary codes at zero, the hold-off proof with a coherent length of one epoch and a stand-in code generator, and the record-path proof with one engine and TIC sets of up to three records | the reference models of the harnesses model no more |
| Three planted faults are waived, one of the engine's 37 and two of the anti-jam block's 30, and six are proved equivalent | m10 pads bits that only an illegal secondary index reaches, m40 changes the reset value of a flag that every frame reloads before it can matter, and m57 narrows a cast that only drops copies of the sign bit, which the equivalence proof cannot show because it starts from any register state, where the shift register can hold other values (reasons in `dv/mutants/waived.tsv`); m22 and m25 change a bit that the truncation of a sum drops, m38 writes a reset zero as `1'b0`, m42 and m56 move a clamp bound onto the value the clamp returns, and m55 weakens an assertion that the clamped window shift meets either way, all proved by sequential equivalence of the unit with yosys-abc `dsec`, from any common power-up state |
| L5 NH20 sync needs a run of 20 dumps one epoch apart | a dump that the loops skip restarts the NH20 window, so an L5 channel with `ctrl[4]` whose dumps the loops skip more often than about once in 21 epochs does not reach NH20 sync (a review bench skipping one dump in 7 saw no sync in 3,700 epochs, one in 23 synced every channel). C/A bit sync likewise gains nothing from a dump whose predecessor was skipped: in `dv/top` test_sync_under_overload, fourteen channels tracking a 31-chip code left 837 of 4,606 dumps without an update and 8 of the 14 reached bit sync in the run, with no wrong bit phase. Skips at that rate need a sustained overload of the loops, which comes only from many loop channels with codes far shorter than 1 ms |
| Anti-jam model: at J/N 20 dB the zero of one CW at reset does not converge within 1e-3 (`dv/aj/model` test_cw_zero_converges_at_reset, 2 cases at 0.5 and -18 MHz, expected failures) | the gradient noise of `mu_shift` 10 moves the zero up to 5.1e-3 from the tone, though the output stays within 0.5 dB of the noise |
| Anti-jam model: every section's zero passes the bound of the reset values while it acquires a CW (`dv/aj/model` test_zero_stays_inside_bound_at_reset, 6 cases of J/N 20, 35 and 50 dB at 0.5 and -18 MHz, expected failures) | each section overshoots to \|z0\| = 1.04 to 1.06 while it acquires the tone, and sections 1 and 2 rest at 1.02 to 1.03 on the output of section 0, past the pole's limit that the specification says the bound keeps |
| Anti-jam model: at J/N 50 dB one CW also engages section 1 for a while (`dv/aj/model` test_one_cw_engages_section_0_only_at_reset, 2 cases at 0.5 and -18 MHz, expected failures) | the input power estimate of section 1 still holds the removed tone when its dwell ends (input over output power 5.7 after 4,096 samples at `pow_shift` 10), so it engages 4,098 samples after section 0 and releases 4,097 samples later |
| Anti-jam: one CW at 0.5 MHz and J/N 50 dB leaves 1.99 dB of C/N0 loss on C/A against 1.5 dB | the zero, which keeps adapting, leaves a residual that lands on the C/A spectrum peak; the best firmware setting found (`mu_shift` 14) gives 1.99 dB, and about 2.5 dB at 13 (`dv/aj/targets` test_one_cw, expected failure) |
| Anti-jam: with the mitigation off, a CW at J/N 20 dB costs 6.26 dB at 2 MHz and 6.79 dB at 18 MHz against 4.85 and 3.36 dB from the formula | the gain loop scales the CW into the 4-bit range and the noise falls to about 0.3 LSB, so the requantization adds 1.4 to 3.4 dB that the formula leaves out (test_one_cw_mitigation_off, expected failure) |
| Anti-jam: a CW swept at 1 MHz per ms costs 3.25 dB against 3 dB | the zero lags the sweep; about 3.6 dB at `mu_shift` 13 (test_swept_cw, expected failure) |
| Anti-jam: a single pulse of 300 samples or more on an engaged zero can start a second blanking episode (`dv/aj/top` test_long_pulses_engaged_zero, expected failure) | during a blank the predictors keep the interferer's amplitude, but the zero's angle error builds up in their phase: on L5 a 300-sample pulse (555 blanked samples) with a zero 4.7e-4 rad off the CW leaves the prediction 0.26 rad out, the zero then steps 9.1e-3 rad off the CW, and a new episode starts 14 samples after the first ends and blanks up to its trip (598 samples beyond the bound of 1,279); on L1 a 1,000-sample pulse gives 969 beyond 1,032. Blanking still ends at the trip, which re-seeds the predictor. Pulses of the target cases (3.5 us) are not affected |
| Anti-jam: the notch shift differs from the specification's prediction (`dv/aj/system` test_notch_shift_500khz and test_notch_shift_2000khz, `dv/aj/targets` test_notch_shift_model, expected failures) | measured on the model, the cause is the zero's adaptation, a loop that widens the notch by a gain that depends on the interferer's power (specification, Notch shift). With the zero frozen at its settled value the model measures 63.9 to 65.9 ns against 64.5 ns predicted at 0.5 MHz; adapting it measures 91.0 ns, and the response with the loop gain predicts 90.2 ns. The same zero gives 104.6 ns at J/N 20 dB and 77.6 ns at 45 dB. Requantization (0.04 ns) and the sinc^2 envelope (0.66 ns rms over PRN 1 to 32) are small. The engine's figure adds the slow tail of its second-order DLL (about +7 ns against an open-loop correlation of the same output) and the lines of the 40-chip code (+4 ns). A fix that reports each section's loop gain in the statistics set, so that firmware can form this prediction, is planned and not built |
