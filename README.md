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
| `make lint` | Verilator `-Wall` and slang on the default and the L1-only build, waivers in `rtl/lint` |
| `make elab` | Yosys (slang front end) elaboration of both builds, failing on a latch, a combinational loop or an undriven or multiply driven net |
| `make test` | unit tests (`dv/unit/*`), top-level tests (`dv/top`, default and L1-only builds) and closed-loop tracking tests (`dv/track`), cocotb on Verilator with assertions on |
| `make formal` | SymbiYosys proofs of chip continuity (`formal/code`), update hold-off (`formal/corr`) and the record path (`formal/ring`) |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv`, each on a copy of `rtl/` |
| `make coverage` | line, branch and cover-point coverage of every test folder |
| `make synth` | full-size synthesis and timing on ASAP7 at 360 MHz, with cells and area per unit (not in CI) |
| `make pnr` | layout of `cph_code`, `cph_fe`, `cph_acq` (eight correlators) and `cph_corr` (one engine), one unit at a time, through the OpenROAD flow (not in CI) |
| `make gate` | the flow's netlist of the whole block at one engine and 32 correlators (`make synth-reduced`) in Icarus: a C/A channel to dump records, and the control outputs known after reset from X (not in CI) |

The test command, which `.ci/run` calls after installing the Python packages, is
`make -k -j$(nproc) lint elab test formal` followed by `make coverage` and `make mutants`.
The RTL file lists are `rtl/cph.f` (default build) and `rtl/cph_l1.f` (L2C and L5 left out). The C register
header is `sw/cph_regs.h`. The documents are in `doc/`: the interface specification, the tracking loops,
the acquisition engine, the test plan and the design review.

## Release

This is release 1.0. It has every feature of the specification. The sign-off runs outside CI
(`make synth`, `make pnr`, `make gate`) were run on it, and what they did not cover or did not pass
is listed under known issues, including a gate-level test with no recorded pass.

## Measured results

| item | requirement | measured | measured by |
|---|---|---|---|
| TIC record set in memory | 37 records within 500 cycles of the TIC strobe | 319 cycles | `make test`, `dv/top` test_tic_all_channels |
| PLL phase jitter, 35 to 50 dB-Hz (PLL 15 Hz, 1 ms) | within 15% of theory | within 6.8% for C/A and L5, no cycle slip | `make test`, `dv/unit/loop` test_jitter_ca, test_jitter_l5 |
| DLL code jitter, 35 to 50 dB-Hz (DLL 1 Hz, 1 chip) | within 15% of theory | within 14.7% (C/A at 44 dB-Hz), all other points within 9.2% | same tests |
| 36 simultaneous dumps through the loops | updates posted within 20,000 cycles | 3,672 cycles | `make test`, `dv/unit/loop` test_jitter_ca |
| coherent lengths of 5 and 20 ms (C/A) and 10 and 20 ms (L5) at 40 dB-Hz | lock held without a slip over 200 long dumps | no slip, jitter from the first long dump within 8.2% of theory at the programmed bandwidth, C/A at 1 ms before the change within 5.5%; 20 ms C/A also closed-loop at the top level | `make test`, `dv/unit/loop` test_coherent_*, `dv/track` test_long_coherent_ca |
| noise-free code error of the loops against a floating-point loop on the same integer sums | within 5e-6 chip | 1.2e-7 chip at both handover points | `make test`, `dv/unit/loop` test_code_bias_float |
| C/N0 estimate, 35 to 50 dB-Hz at 1, 10 and 20 ms | within 0.1 dB of the estimator on the same sums, within 1 dB of the truth | within 0.027 dB of the estimator, block means within 0.54 dB of the truth | `make test`, `dv/unit/loop` test_cn0_estimator |
| search of one PRN, 21 Doppler × 4,000 code bins | at most 5.5 M cycles | 5,376,380 cycles (capture of 1.44 M cycles apart) | `make test`, `dv/unit/acq` test_full_search |
| detection at 42 dB-Hz | at least 95% | 200 of 200 seeds on the bit-exact model; the RTL bit-exact with it and detected on the eight smallest-margin seeds (0.55 to 0.96 dB) and on the full search | `make test`, `dv/unit/acq` test_detection_rate |
| proofs | chip continuity, update hold-off, record path | all unbounded by k-induction (depths 4, 12 and 4), the record-path progress bound at depth 31 | `make formal` |
| synthesis, default build | 360 MHz at the slow corner | 818,578 cells, 126,467 µm², worst setup slack +398.6 ps at the slow corner (+927.2 ps after `repair_design`) and +1,457.1 ps at the fast corner, before placement | `make synth` |
| layout, `cph_code` | every net routed, no DRC violation, no negative slack at WC and BC | 9,437 cells, 0 unrouted nets, 0 DRC violations, setup slack +938.6 ps (WC) and +1,462.0 ps (BC), hold slack +15.1 ps (WC) and +17.5 ps (BC) | `make pnr` |
| layout, `cph_fe` | same | 44,865 cells, 0 unrouted nets, 0 DRC violations, setup slack +1,059.2 ps (WC) and +1,497.7 ps (BC), hold slack +50.3 ps (WC) and +16.1 ps (BC) | `make pnr` |
| layout, `cph_acq` with eight correlators and its two snapshot macros | same | 27,775 cells, 0 unrouted nets, 0 DRC violations, setup slack +829.3 ps (WC) and +1,461.6 ps (BC), hold slack +45.4 ps (WC) and +6.3 ps (BC) | `make pnr` |
| gate-level netlist | one top-level test passes, control outputs known after reset from X | control outputs known on every cycle after reset from X with traffic (673 s in Icarus); the C/A dump test has no recorded full pass (see known issues) | `make gate` |
| coverage | 90% of lines and branches | 98.9% of lines, 97.2% of branches, 31 of 31 cover points hit | `make coverage` |
| planted faults | 30, at most two waived | 27 killed by tests or assertions, 2 proved equivalent by eqy, 1 waived | `make mutants` |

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

Cells and area per unit of the full-size default build (`make synth`, the units kept as hierarchy,
`cph_code` counted apart from the rest of `cph_corr`):

| unit | cells | area (µm²) |
|---|---|---|
| `cph_corr` (four engines, without their code generators) | 394,623 | 58,102 |
| `cph_acq` (256 correlators) | 202,224 | 34,816 |
| `cph_loop` | 77,368 | 13,193 |
| `cph_meas` | 52,269 | 7,260 |
| `cph_fe` | 37,853 | 5,388 |
| `cph_code` (four generators) | 31,136 | 4,486 |
| `cph_host` | 23,032 | 3,216 |
| top-level glue | 73 | 6 |
| total | 818,578 | 126,467 |

The layout takes units one at a time because the whole block does not fit one layout run: even at
one engine and 32 correlators it is 248,881 cells (`make synth-reduced`). `make pnr` lays out `cph_code`, `cph_fe`,
`cph_acq` and `cph_corr` from `syn/config_pnr.mk` and the block's SDC at 360 MHz (2,777 ps), with input and output
delays of 30% of the period (maximum) and 2% (minimum) on every port.

## Known issues

| issue | reason |
|---|---|
| `cph_loop`, `cph_meas` and `cph_host` have not been laid out, nor the whole block | `cph_loop` is about 72,800 cells and `cph_meas` 52,700, past what routes in a session (about 30,000 cells an hour and 18 GB for 60,000 cells); `cph_host` (22,700 cells) has 3,431 port bits, more pins than the perimeter of its core takes at the flow's pitch, of which 1,152 are the loop status of every channel and 907 the staging outputs of the commands, loops, TIC and acquisition |
| `make gate`: the C/A dump test (`dv/gate` test_ca_dumps) has no recorded pass on the flow's netlist | its first run failed with unknown bits in the first dump's sums; a waveform showed the netlist clearing a sum as `~a & a` of accumulator flops that have no reset and were never written, which Icarus keeps unknown; the test now gives flops without reset random values before reset, as the RTL tests do, and a run shortened to the first dump then matched the model bit for bit (31 minutes), but no full run (about an hour) finished with a recorded result before this release |
| `cph_code` and `cph_fe` were laid out before the 30 ps hold margin was added to `syn/config.mk` | both passed hold without it; `cph_acq` needed it and was laid out again with it |
| `cph_corr` at one engine is in `make pnr` but has no recorded layout, and the per-unit table above predates its register files | with the slot state, sums, update words and mailbox in `fakeregfile_32x46` macros, one engine with its code generator synthesizes to 24,494 cells and 8,564 µm² with 49 macros, worst setup slack +552.8 ps at the slow corner (flow synthesis of `syn/config_pnr.mk`, `CPH_PNR_UNIT=cph_corr`); neither its layout nor the full-size `make synth` was run after the change |
| The synthesis slack is a figure before placement | it has no wire load and no clock tree; wide enable nets have no buffer tree until placement, so `make synth` prints the slack both raw and after `repair_design` |
| `dv/unit/loop` test_rounding_bias fails (expected failure) | with the handover FCWs of a STEER the noise-free code error settles at 3.15e-5 chip (1/32 LSB point) and 3.50e-5 chip (1/2 LSB point) against 1e-5; the loops add at most 1.2e-7 chip to a floating-point loop on the same integer sums (test_code_bias_float), which itself rests there because the early and late sums round to equal values over about ±3.9e-5 chip at 50 dB-Hz, so the limit needs finer sums from the correlator |
| L5 at 20 ms: the 1 ms loop before the long length can still ring from an FLL step at start-up | in `dv/unit/loop` test_coherent_l5_20ms one channel in eight shows 6.3 degrees over the last second before the change and the 1 ms PLL jitter of that window is 58% above theory (reported, not limited); the long length waits 1.5 s after lock and its jitter from the first long dump is within 8.2% |
| The `cph_loop` synthesis figures predate the pre-long factors, the finer code sum and the C/N0 changes | not synthesized again; the loop state grew from 499 to 503 bits, which still fits the same RAM macros |
| The chip-continuity proof holds with the secondary codes at zero, the hold-off proof with a coherent length of one epoch and a stand-in code generator, and the record-path proof with one engine and TIC sets of up to three records | the reference models of the harnesses model no more |
| One planted fault is waived and two are proved equivalent | m10 pads bits that only an illegal secondary index reaches (reason in `dv/mutants/waived.tsv`); m22 and m25 change a bit that the truncation of a sum drops, proved by eqy |
