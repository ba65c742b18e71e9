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
| `make lint` | Verilator `-Wall` and slang on the default and the L1-only build |
| `make elab` | Yosys (slang front end) elaboration of both builds, checking for latches, loops and undriven or multiply driven nets |
| `make test` | unit and top-level cocotb tests |
| `make formal` | SymbiYosys proofs |
| `make mutants` | planted-fault runs for the units listed in `dv/mutants/units.txt` |
| `make synth` | full-size synthesis and timing on ASAP7 (not in CI) |

The test command used by CI is `make lint elab test`.

## Measured results

## Known issues
