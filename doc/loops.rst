Hardware tracking loops
=======================

``cph_loop`` closes the carrier and code loops of every channel in loop mode. It takes one dump at
a time from the correlator mailboxes, runs the discriminators, the loop filters, the C/N0 and lock
estimators and the bit and secondary-code synchronization on one sequential datapath, and posts one
update per dump. The update lands at the channel's next dump epoch, so the loops see exactly one
epoch of transport delay, which the coefficient mapping below includes.

The datapath contains one 16 x 16 multiplier (two pipeline stages, rounded right shift of the
product), one serial restoring divider (one quotient bit per cycle), and one 16-iteration CORDIC in
vectoring mode. Per-channel loop state (499 bits) and the 210 bits of the configuration that the
datapath reads share one single-port RAM through the RAM wrapper, the state in the lower half of the
addresses and the configuration in the upper half. The loop mode, the seed request and the status of
each channel are flops.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - port
     - dir
     - description
   * - ``dump_valid_i[NumEngines]``, ``dump_slot_i[NumEngines]``
     - in
     - a dump of that engine's slot set its loop-pending flag in this cycle
   * - ``take_ready_i``
     - in
     - the mailbox read port is free in this cycle
   * - ``take_sel_o``, ``take_o``
     - out
     - channel to read, and a one-cycle read of its mailbox entry that clears its loop-pending flag
   * - ``entry_i``
     - in
     - ``mbox_loop_t`` of the read, one cycle after ``take_o``
   * - ``gen_i[NumChannels]``
     - in
     - current generation of every channel
   * - ``cfg_valid_i``, ``cfg_chan_i``, ``cfg_i``
     - in
     - LOOPS command with its ``loop_cfg_t``, ``ctrl[0]`` is the enable
   * - ``post_o``
     - out
     - ``loop_post_t``, valid for one cycle per processed dump
   * - ``status_sel_i[2]``
     - in
     - channel whose status each of the two read ports returns. ``cph_top`` gives port 0 to the
       status window of ``cph_host`` and port 1 to the measurement records of ``cph_meas``
   * - ``status_o[2]``
     - out
     - ``loop_status_t`` of the channel selected in the previous cycle (``LoopStatusLatency`` is 1),
       zero for a channel past the build's channel count

Dump processing
---------------

Dump events enter a FIFO of channel numbers in arrival order. Events of several engines in one cycle
are queued in engine order. The FIFO holds one more entry than there are channels and cannot
overflow, because a slot dumps at most once per code period.

For each queued channel the control reads the configuration from the RAM and the mailbox entry in
one cycle in which the mailbox port is free, and in the following cycle captures the three tracked
sums, the epoch count, the ``*_next`` FCWs, the generation and the ``applied`` and ``loop`` flags.
The configuration is held in a register for the whole dump, and the state is read in the cycle that
starts the datapath. A LOOPS command with the enable set writes its configuration in its own cycle,
and the configuration read, the state read and the state write-back wait for the next cycle in
which no LOOPS command arrives. A channel that is no longer in loop mode is taken and dropped. C/A
tracks the data sums. L2C and L5 track the pilot sums. The L5 pilot prompt of a locked channel lies
on the Q axis, so the L5 sums are turned by -90 degrees (I' = Q, Q' = -I) before use. All sums are shifted right by the configured sum shift and saturated
to +/-32767.

A dump takes 100 cycles from the take to the post. A
burst of 36 dumps in one sample is therefore posted 3,600 cycles after the first dump event, against
a budget of 20,000 cycles.

At the end of processing the result is committed only if the channel is still in loop mode, no
LOOPS command for the channel arrived since its take, and the generation of the dump equals
``gen_i`` of the channel. Otherwise the post and the state write-back are both dropped. The post
carries the generation of the dump, so the correlator also drops it if a command lands later.

Discriminators
--------------

In the following, I and Q are the scaled, turned prompt components, E2 and L2 the early and late
powers I^2 + Q^2, and A the smoothed amplitude.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - quantity
     - definition
     - format
   * - amplitude A
     - A += (\|I\| - A) >> s, s = ``ctrl[19:16]``
     - 16.8 unsigned
   * - quadrature B
     - B += (\|Q\| - B) >> s
     - 16.8 unsigned
   * - prompt power P
     - P += (I^2 + Q^2 - P) >> s
     - 32-bit unsigned
   * - PLL error
     - Q sign(I) / A (Costas) or Q p / A (pure, p the pilot polarity)
     - radians, 14 fractional bits
   * - FLL error
     - angle(P_k) - angle(P_k-1), wrapped to +/-1/4 cycle for Costas and +/-1/2 cycle for pure
     - cycles per update, 16 fractional bits
   * - DLL error
     - (E2 - L2) / max(P - N, P / 16), N the noise power of the C/N0 estimator
     - 15 fractional bits, rounded to nearest

Both phase discriminators are linear in the phase error for small errors and are normalized by the
smoothed amplitude, so their gain does not move with C/N0. The FLL error is the four-quadrant angle
of the cross and dot products of successive prompts, formed as the difference of the CORDIC angles
of the two prompts. The DLL discriminator is early-minus-late power normalized by the noise-corrected
prompt power. Its slope is 4(1 - d/2) per chip for an early-late spacing of d chips. The divider
saturates every ratio to +/-32767.

C/A always uses the Costas forms. L2C uses the pure forms. An L5 channel with ``ctrl[4]`` set starts
with the Costas forms, because the pilot prompt still flips with the unknown NH20 phase, and changes
to the pure forms from the first dump whose interval starts at the epoch where the found secondary
phase was applied. An L5 channel with ``ctrl[4]`` clear uses the pure forms from the start, which
assumes that OPEN loaded the NH phase correctly.

Loop filters
------------

The carrier filter is a third-order PLL with a second-order FLL that feeds the same two integrators.
The code loop is a DLL aided by the carrier, second order when its integrator shift s
(``ctrl[23:20]``) is set and first order when s is zero. With e the PLL error, f the FLL error
(zero once the FLL is released) and g the DLL error, each update computes, in this order:

.. code-block:: text

   acc  += c0 e + c3 f                    2^-16 FCW per update
   freq += (acc >> 8) + c1 e + c4 f       2^-8 FCW
   carr_fcw = round((freq + c2 e + rc) / 2^8)
   aid      = round((carr_fcw + ra) / 64)
   off     += round(c5 g / 2^s)           2^-8 FCW, only when s is not zero
   code_fcw = base + round((off + c6 aid + c5 g + rk) / 2^8)

``off`` starts at the code-rate offset taken at the seed. Every product is rounded to nearest before
the sum.

The three roundings use error feedback. Each of ``rc``, ``ra`` and ``rk`` holds the remainder that
the same rounding left at the previous update of the channel (the rounded argument less the
rounded value times its step, 2^8 or 64), and starts at zero at the seed. The mean of each rounded
value over many updates is then exactly the mean of its argument.

A first-order DLL turns any steady rate error into a steady delay error of the rate error divided
by its gain. Half an LSB of code FCW, which is what the integer ``base`` or a seed from an integer
FCW can leave, holds the code about 1.2e-3 chip behind at 1 Hz and 1 ms. The integrator is meant
to remove such an error. Note that its increment is rounded without error feedback, so it stays
zero while the magnitude of c5 g is below 2^(s-1), which at 1 Hz, 1 ms and s = 10 is a delay error of about
4.6e-3 chip. A rate error of half an LSB is therefore not integrated, and the lag remains.

Configuration
-------------

.. list-table:: ``ctrl``
   :header-rows: 1
   :widths: 14 86

   * - bits
     - meaning
   * - [0]
     - enable (from the LOOPS command)
   * - [2:1]
     - signal, as ``sig_e``
   * - [3]
     - keep the FLL after phase lock
   * - [4]
     - synchronize: C/A bit sync, L5 NH20 sync
   * - [7:5]
     - coherent length after synchronization, as ``coh_e``
   * - [11:8]
     - sum shift
   * - [15:12]
     - C/N0 block, 2^n dumps, n at most 7
   * - [19:16]
     - smoothing shift s of A, B and P
   * - [23:20]
     - DLL integrator shift s, zero for a first-order DLL
   * - [31:24]
     - code lock threshold in dB-Hz

Coefficients 0 to 6 hold a signed 16-bit mantissa in bits [15:0] and a right shift in bits [20:16],
with bits [31:21] zero. The value is mantissa / 2^shift in the units of the table. Coefficient 7 is
a plain 32-bit word.

.. list-table:: coefficients
   :header-rows: 1
   :widths: 10 30 60

   * - index
     - term
     - value
   * - 0
     - c0, PLL into ``acc``
     - k0 2^48 / (N 2 pi 2^14)
   * - 1
     - c1, PLL into ``freq``
     - k1 2^40 / (N 2 pi 2^14)
   * - 2
     - c2, PLL proportional
     - k2 2^40 / (N 2 pi 2^14)
   * - 3
     - c3, FLL into ``acc``
     - j0 2^32 / N
   * - 4
     - c4, FLL into ``freq``
     - j1 2^24 / N
   * - 5
     - c5, DLL
     - k5 2^40 / (N 4 (1 - d/2) 2^15)
   * - 6
     - c6, carrier aiding
     - 2^14 f_chip / f_carrier
   * - 7
     - base code FCW
     - round(2^32 f_chip / 40 MHz)

N is the number of samples in an update interval (40,000 per millisecond of coherent length), and
k0 to k5, j0 and j1 are the gains of the z-domain design in cycles (carrier) or chips (code) per
update for an error of one cycle or chip.

Coefficient mapping
-------------------

The gains start from the analog prototypes for a bandwidth Bn and update interval T: the third-order
PLL with w0 = Bn / 0.7845, k0 = (w0 T)^3, k1 = 1.1 (w0 T)^2 and k2 = 2.4 w0 T; the second-order FLL
with w0 = Bn / 0.53, j0 = (w0 T)^2 and j1 = 1.414 w0 T; the DLL with k5 = 4 Bn T and, when s is set,
an integrator gain of k5 2^-s. ``cph_loopcoef`` takes s = round(log2(1 / (Bn T))), which puts the
integrator's zero near a quarter of the loop gain.

Each loop is then modeled in the z-domain as it runs. The output computed from the dump of interval
k is in effect during interval k + 2, and the discriminator sees the NCO phase averaged over the
interval. With F(z) the filter above, the open loop is

.. code-block:: text

   G(z) = F(z) z^-2 (1 + z^-1) / (2 (1 - z^-1))

and the closed loop from discriminator noise to the tracking error is H = G / (1 + G). The realized
one-sided noise bandwidth is Bn = sum(h_k^2) / (2T), with h the impulse response of H. The frequency
scale of the prototype (the factor on w0) is solved by bisection so that this sum gives the
programmed bandwidth. The FLL is mapped the same way with its own loop alone, from frequency
discriminator noise to the NCO frequency. For the default 15 Hz PLL at 1 ms the solved scale is
0.93, and the realized bandwidths of the quantized words are 15.000 Hz (PLL), 5.000 Hz (FLL) and
1.000 Hz (DLL).

``dv/lib/cph_loopcoef.py`` implements the mapping. ``loops(pll_bn, fll_bn, dll_bn, coh_ms, sig,
spacing)`` returns the ``ctrl`` word and the eight coefficient words, and ``realized()`` recomputes
the bandwidths from quantized words.

Coherent lengths
----------------

The coefficients are computed for the coherent length L after synchronization (``ctrl[7:5]``),
with T = L ms and N = 40,000 L. Until that length is in effect the channel dumps every 1 ms, and the
loop must then keep the same bandwidth in hertz at an update interval L times shorter. In terms of
the FCW-scaled coefficients this leaves c2, c4 and c5 as they are and divides c1 and c3 by L and c0
by L^2. While the long length has not been posted, the products are therefore scaled before the
sums:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - product
     - factor before the long length
     - factor after
   * - c0 e
     - 1 / L^2
     - 1
   * - c1 e, c3 f
     - 1 / L
     - 1
   * - c2 e, c4 f, c5 g
     - 1
     - 1
   * - c5 g into ``off``
     - 1 / L
     - 1

The loops switch with the post that carries the long coherent length, because that post is the
first to govern an interval of L ms. Before that post is formed, ``acc`` is multiplied by L, since
it holds the frequency step per update and the update interval grows by L. The factors are
constants for each L (2, 4, 5, 10 or 20). Their power of two is added to the right shift of the
product, and the remaining 0.8 or 0.64 of L = 5, 10 and 20 scales the coefficient mantissa through
the shared multiplier while the PLL error is divided, as 26,214 or 20,972 times 2^-15 rounded to 16
bits. For a mantissa of at least 2^14 in magnitude, as ``cph_loopcoef`` encodes them, the gain is
then within 7e-5 of the factor. The scaled loop at 1 ms is the same analog prototype as the
programmed one, but the z-domain correction for the longer interval is not redone, so its realized
bandwidth is lower (5.24 Hz for a PLL programmed at 10 Hz for 20 ms) and its frequency estimate is
no noisier than that of the long loop it hands over to.

The sums of the first dump at the long length are about L times those of a 1 ms dump, while the
smoothed amplitude, quadrature and prompt power and the noise power of the C/N0 estimator still
hold 1 ms values. Before that dump is used, A is therefore multiplied by L, B is set to A / 2 (which
leaves the phase lock detector as it was), P is multiplied by L^2 and N by L, and the C/N0 block
restarts. Without this the discriminator gains would stay L times (PLL) and L^2 times (DLL) too
high until the smoothing caught up, which slips the carrier at 20 ms.

The z-domain design keeps its gain margins as long as BnT stays small. Firmware may program the
following bandwidths, which are the limits that the loop testbench checks for gain margin and, at
the lengths it runs, for lock.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - loop
     - limit
     - at 10 ms
     - at 20 ms
   * - PLL
     - Bn T at most 0.2
     - 20 Hz
     - 10 Hz
   * - FLL
     - Bn T at most 0.1
     - 10 Hz
     - 5 Hz
   * - DLL
     - Bn T at most 0.05
     - 5 Hz
     - 2.5 Hz

At Bn T = 0.2 the PLL design tolerates a loop gain between 0.38 and 2.4 times the nominal one, and
at 0.3 (15 Hz at 20 ms) only up to 1.97, which leaves too little room for the amplitude estimate at
low C/N0. The FLL is meant for pull-in at 1 ms and is normally released at phase lock, before the
long length takes over. Its error over intervals of different lengths is not rescaled.

Seeding and mode changes
------------------------

LOOPS with ``ctrl[0]`` set stores the configuration, puts the channel in loop mode, clears its status
and requests a seed. The first committed dump then seeds the state instead of running the filters:
``freq`` and ``off`` come from the ``*_next`` FCWs of the entry, which are the FCWs in effect from
its epoch sample on, after any STEER applied there. ``off`` is the code FCW less the base in 2^-8
units, less c6 times the carrier FCW / 64 without rounding the quotient (two products to 2^-14 code
FCW, rounded once), because the error-fed ``aid`` of the following updates averages to that value.
``acc`` starts at zero. The amplitude starts at
the CORDIC magnitude of the prompt and the quadrature at half of it, so a channel handed over in lock
is declared locked within a few dumps. The seed post repeats the ``*_next`` FCWs exactly and sets the
coherent length to one epoch while synchronization is pending. For an L5 channel with ``ctrl[4]``
set it also sets the secondary index to 0.

LOOPS with ``ctrl[0]`` clear leaves loop mode in the same cycle and clears the status. A dump of that
channel that is in process or queued is discarded, and so is a dump whose processing meets a new
LOOPS with the enable set. In that case the seed request stays set for the next dump.

C/N0 and lock
-------------

C/N0 uses the moment (signal-to-noise variance) estimator over blocks of 2^n dumps: the signal power
is the square of the mean of \|I\| and the noise power N is the mean of I^2 + Q^2 less the signal
power. The status reports 10 log10(signal / (N T)) in dB-Hz with 8 fractional bits, computed from
base-2 logarithms with a 16-entry mantissa correction (error below 0.04 dB). N also corrects the DLL
normalization.

Phase lock is set when A > 2B and cleared when A < B. The FLL is released while phase lock is set,
unless ``ctrl[3]`` keeps it. Code lock is set while the integer part of C/N0 is at or above
``ctrl[31:24]``.

Bit and secondary-code synchronization
--------------------------------------

The loops keep the epoch count modulo 20 of each dump (found once by the divider at the seed) and,
when known, the secondary index of each dump epoch. The index becomes known when a dump reports that
a loop update with a secondary phase was applied at its epoch, and advances with the epoch count
after that.

C/A bit sync counts sign changes of the prompt I between successive 1 ms dumps in 20 bins, one per
epoch count modulo 20. When a bin reaches 16 and no other bin exceeds 8, that bin is the bit phase,
reported in ``bit_phase`` as the epoch count modulo 20 of the bit edges. When a bin reaches 16 with
another bin above 8, the histogram is cleared. After sync the loops post a secondary phase that puts
index 0 on the bit edges, together with the coherent length from ``ctrl[7:5]``.

L5 secondary sync writes, for each 1 ms dump with a known index j, the prompt sign XOR NH20 chip j
into bit j of a 20-bit window. After 20 such dumps the window equals the NH20 code turned by the
unknown offset, possibly inverted by the carrier ambiguity, and is compared with all 20 rotations and
their inverses. A full match gives the offset and the pilot polarity. The loops post the secondary
phase that aligns the wipe-off at the next dump epoch and the coherent length from ``ctrl[7:5]``. The
NH20 autocorrelation sidelobes are at most 4 of 20, so a false match needs eight sign errors in one
window. The NH20 code is held as a constant because it is the same for every L5 satellite. NH10 on
I5 follows from the same index, as OPEN loads it repeated twice.

Status
------

The status of a channel is written when a dump of the channel is committed and cleared by every
LOOPS command for it. A read port returns the status as it stood in the select cycle, so a commit in
that cycle is seen by the next select only.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - meaning
   * - ``cn0``
     - C/N0 of the last complete block, dB-Hz, 8 fractional bits
   * - ``phase_lock``
     - phase lock detector
   * - ``code_lock``
     - C/N0 at or above the code lock threshold
   * - ``bit_sync``
     - C/A bit phase found
   * - ``sec_sync``
     - L5 NH20 phase found and posted
   * - ``fll_on``
     - FLL terms are applied
   * - ``bit_phase``
     - epoch count modulo 20 of the C/A bit edges
   * - ``pilot_inv``
     - L5 NH20 sync matched the inverted code, so the loop holds the turned pilot prompt on the
       negative I axis and the accumulated carrier phase is half a cycle from the pilot's own phase.
       Valid while ``sec_sync`` is set

Verification
------------

The unit testbench (``dv/unit/loop``) closes the loops at dump rate around a correlator model in
SystemVerilog. The model keeps the true carrier phase, Doppler and code phase of every channel and
forms the prompt, early and late contributions of every epoch from the FCWs in effect
(interval-averaged phase, sinc loss of the frequency error, triangle correlation). It adds them over
the coherent length in effect, dumps at the epochs whose secondary index is a multiple of that
length, wipes the secondary codes with the channel's own index and applies posts at the next dump
epoch with the generation and drop rules of the correlator. C/A carries 50 bps random data. L5
carries NH20 on the pilot and NH10 with 100 sps random symbols on the data component. The errors of
every epoch are written to a file that the Python test reads at the end. Noise comes from a file
written by NumPy with the correct E-P-L correlation for the spacing, and the data bits come from a
generator that every run seeds, so no result depends on the order of the tests.

The model scaling follows the real correlator for 4-bit samples with an AGC noise level of 2 LSB.
Each product of the 3-bit sin/cos has |(2, 1)|^2 = 5, so the noise of a 1 ms sum is
sqrt(5 x 40,000 x 4.05) = 900 LSB per component, and the prompt amplitude for a C/N0 is
900 sqrt(2 C/N0 T), which is 2,271 at 35 dB-Hz and 12,770 at 50 dB-Hz. C/N0 here is that of the
tracked component after correlation.

Theory is taken from Kaplan and Hegarty, Understanding GPS: Principles and Applications, second
edition, chapter 5, the section on tracking loop measurement errors: PLL thermal noise jitter
sqrt(Bn / (C/N0) (1 + 1 / (2 T C/N0))) for the Costas loop and sqrt(Bn / (C/N0)) for the pure PLL, and
for the noncoherent early-minus-late power DLL sqrt(Bn d / (2 C/N0) (1 + 2 / ((2 - d) T C/N0))) chips.
Each point runs 36 channels for 2,000 dumps with independent noise (PLL 15 Hz, FLL 5 Hz, DLL 1 Hz
with the default integrator shift of 10, 1 ms, d = 1 chip) and measures after the first 500 dumps.
The PLL jitter is taken about each channel's mean, and the DLL jitter about the true delay, because a
1 Hz loop wanders over a few hundred dumps. The limit is 15% of theory, with no cycle slip above
35 dB-Hz.

.. list-table:: C/A, Costas on the data prompt
   :header-rows: 1

   * - C/N0
     - PLL (deg)
     - theory
     - DLL (chip)
     - theory
     - slips
     - C/N0 estimate
   * - 35
     - 4.123
     - 4.247
     - 0.01488
     - 0.01607
     - 0
     - 34.97
   * - 38
     - 2.705
     - 2.902
     - 0.00975
     - 0.01022
     - 0
     - 37.84
   * - 41
     - 2.042
     - 2.017
     - 0.00632
     - 0.00678
     - 0
     - 40.86
   * - 44
     - 1.354
     - 1.414
     - 0.00533
     - 0.00464
     - 0
     - 43.88
   * - 47
     - 0.973
     - 0.996
     - 0.00303
     - 0.00322
     - 0
     - 46.85
   * - 50
     - 0.693
     - 0.703
     - 0.00233
     - 0.00226
     - 0
     - 49.94

.. list-table:: L5, pure PLL on the pilot prompt
   :header-rows: 1

   * - C/N0
     - PLL (deg)
     - theory
     - DLL (chip)
     - theory
     - slips
     - C/N0 estimate
   * - 35
     - 3.885
     - 3.946
     - 0.01460
     - 0.01607
     - 0
     - 34.97
   * - 38
     - 2.724
     - 2.794
     - 0.00962
     - 0.01022
     - 0
     - 37.89
   * - 41
     - 2.031
     - 1.978
     - 0.00623
     - 0.00678
     - 0
     - 40.87
   * - 44
     - 1.415
     - 1.400
     - 0.00449
     - 0.00464
     - 0
     - 43.96
   * - 47
     - 1.006
     - 0.991
     - 0.00309
     - 0.00322
     - 0
     - 46.87
   * - 50
     - 0.708
     - 0.702
     - 0.00225
     - 0.00226
     - 0
     - 49.86

Coherent lengths are tested at 40 dB-Hz with the bandwidth limits of the length (Bn T of 0.2, 0.1
and 0.05, DLL integrator shift 4). Every channel must dump every epoch up to the post that carries
the long length, then every L epochs on the bit edges (C/A) or on the NH20 period (L5), with at least
200 full-length dumps, no half-cycle slip, phase and code lock, a code error below half a chip and
the configured length posted. The jitter at the long length is compared with theory at the
programmed bandwidth. L5 reaches NH20 sync about 20 dumps after the seed, while the frequency
integrator still holds the start-up noise of the 1 ms loop, so its jitter is taken after the first
100 full-length dumps. The jitter at 1 ms before the change is compared with theory at the bandwidth
that the z-domain model gives for the scaled words (``presync_gains()`` and ``realized()``). The
PLL jitter is taken about each channel's mean, and the theory is reduced by the share of the
variance that such a mean removes over the window. The limit is 15% of theory throughout.

.. list-table:: coherent lengths at 40 dB-Hz
   :header-rows: 1

   * - test
     - channels
     - PLL (deg)
     - theory
     - DLL (chip)
     - theory
   * - C/A 20 ms (PLL 10 Hz, DLL 2.5 Hz)
     - 36
     - 1.947
     - 1.804
     - 0.01221
     - 0.01124
   * - C/A 5 ms (PLL 40 Hz, DLL 10 Hz)
     - 36
     - 3.695
     - 3.628
     - 0.02237
     - 0.02280
   * - L5 10 ms (PLL 20 Hz, DLL 5 Hz)
     - 8
     - 2.500
     - 2.531
     - 0.01655
     - 0.01597
   * - L5 20 ms (PLL 10 Hz, DLL 2.5 Hz)
     - 8
     - 1.770
     - 1.788
     - 0.01082
     - 0.01124

.. list-table:: 1 ms before the change, C/A
   :header-rows: 1

   * - test
     - realized PLL, DLL (Hz)
     - PLL (deg)
     - theory
     - DLL (chip)
     - theory
   * - C/A 20 ms
     - 5.24, 1.98
     - 1.165
     - 1.166
     - 0.01134
     - 0.01091
   * - C/A 5 ms
     - 22.75, 8.21
     - 2.786
     - 2.739
     - 0.02157
     - 0.02219

L5 leaves the 1 ms dumps within about 25 epochs, too few to measure the jitter of the 1 ms loop.

The rounding test runs one noise-free C/A channel at 50 dB-Hz with the 1 ms loops and the default
integrator shift for 9,000 dumps, at two Doppler values whose code FCW lies 1/32 and 1/2 LSB above
an integer. The handover FCWs are those of a STEER, rounded to nearest from the Doppler. Over dumps
4,000 to 9,000 the mean code error must stay below 1e-5 chip and the carrier phase must drift by
less than one LSB of ``freq`` (3.6e-5 cycle/s).

.. list-table:: rounding test
   :header-rows: 1

   * - code FCW fraction
     - Doppler (Hz)
     - handover error, carrier / code (LSB)
     - mean code error (chip)
     - phase drift (cycle/s)
   * - 1/32
     - 1153.643
     - +0.483 / -0.031
     - +1.158e-4
     - +6.5e-7
   * - 1/2
     - 873.519
     - -0.392 / -0.500
     - +1.535e-3
     - -1.24e-6

The rounding test fails and is marked as an expected failure. The integrator's increment
round(c5 g / 2^s) is zero while the delay error is below about 6e-3 chip, so the noise-free DLL keeps
its first-order lag. Error feedback on that rounding brings the means to 2.1e-5 and 2.6e-5 chip in a
bit-level model with the integer sums of the testbench, where one LSB of E - L is 7.8e-5 chip, so
the 1e-5 chip figure also needs finer sums.

The stability test computes the gain margins of G(z) from the quantized words at the limits (PLL
Bn T 0.2, FLL 0.1, DLL 0.05 with shift 4) for every coherent length, and for the scaled 1 ms loop that
precedes each long length, after checking that the noise bandwidth of G(z) is the programmed one
within 0.5%. The FLL and DLL have no stated margin and are checked for stability only.

.. list-table:: stable range of the loop gain, times nominal
   :header-rows: 1

   * - loop
     - every length
     - 1 ms loop before 2 ms
     - 1 ms loop before 20 ms
   * - PLL
     - 0.3718 to 2.439
     - 0.3743 to 5.09
     - 0.3782 to 52.8
   * - FLL
     - 0 to 4.22
     - 0 to 9.02
     - 0 to 95.2
   * - DLL
     - 0 to 8.01
     - 0 to 16.8
     - 0 to 174

At Bn T 0.3 (15 Hz at 20 ms) the PLL is stable from 0.3714 to 1.9726 times its nominal gain.

A burst of 36 dumps is posted within 3,600 cycles. The other tests cover FLL pull-in from a 60 Hz
Doppler error, C/A bit sync against the true bit edges of all 36 channels, L5 NH20 sync from each of
the 20 starting phases, the pilot polarity (``sec_sync`` and ``pilot_inv`` of 8 channels synchronized
from both carrier polarities, 16 of 16 correct), seeding from ``*_next`` after a STEER and LOOPS before
the epoch, a generation change during processing, LOOPS off during processing, and LOOPS off, STEER
and LOOPS on inside one processing window.
