Hardware tracking loops
=======================

``cph_loop`` closes the carrier and code loops of every channel in loop mode. It takes one dump at
a time from the correlator mailboxes, runs the discriminators, the loop filters, the C/N0 and lock
estimators and the bit and secondary-code synchronization on one sequential datapath, and posts one
update per dump. The update lands at the channel's next dump epoch, so the loops see exactly one
epoch of transport delay, which the coefficient mapping below includes.

The datapath contains one 16 x 16 multiplier (two pipeline stages, rounded right shift of the
product), one serial restoring divider (one quotient bit per cycle), and one 16-iteration CORDIC in
vectoring mode. Per-channel loop state (475 bits) sits in a single-port RAM and the
configuration (288 bits) in a two-port RAM, both through the RAM wrappers. Only the loop mode, the
seed request and ``status_o`` of each channel are flops.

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
   * - ``take_sel_o``, ``take_o``
     - out
     - channel to read, and a one-cycle take that clears its loop-pending flag
   * - ``entry_i``
     - in
     - mailbox entry of ``take_sel_o``, combinational
   * - ``gen_i[NumChannels]``
     - in
     - current generation of every channel
   * - ``cfg_valid_i``, ``cfg_chan_i``, ``cfg_i``
     - in
     - LOOPS command with its ``loop_cfg_t``, ``ctrl[0]`` is the enable
   * - ``post_o``
     - out
     - ``loop_post_t``, valid for one cycle per processed dump
   * - ``status_o[NumChannels]``
     - out
     - ``loop_status_t`` of every channel, updated when a dump is committed

Dump processing
---------------

Dump events enter a FIFO of channel numbers in arrival order. Events of several engines in one cycle
are queued in engine order. The FIFO holds one more entry than there are channels and cannot
overflow, because a slot dumps at most once per code period.

For each queued channel the control reads the configuration and state RAMs, takes the mailbox
entry in the following cycle and captures the three tracked sums, the epoch count, the ``*_next``
FCWs, the generation and the ``applied`` and ``loop`` flags. A channel that is no longer in loop
mode is taken and dropped. C/A tracks the data sums. L2C and L5 track the pilot sums. The L5 pilot
prompt of a locked channel lies on the Q axis, so the L5 sums are turned by -90 degrees
(I' = Q, Q' = -I) before use. All sums are shifted right by the configured sum shift and saturated
to +/-32767.

A dump takes 97 cycles from the take to the post. A
burst of 36 dumps in one sample is therefore posted 3,492 cycles after the first dump event, against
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
     - 13 fractional bits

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
The code loop is a first-order DLL aided by the carrier. With e the PLL error, f the FLL error
(zero once the FLL is released) and g the DLL error, each update computes, in this order:

.. code-block:: text

   acc  += c0 e + c3 f                    2^-16 FCW per update
   freq += (acc >> 8) + c1 e + c4 f       2^-8 FCW
   carr_fcw = round((freq + c2 e) / 2^8)
   code_fcw = base + round((off + c6 carr_fcw' + c5 g) / 2^8)

``carr_fcw'`` is ``carr_fcw`` rounded to a multiple of 64 and divided by 64, and ``off`` is the
code-rate offset in 2^-8 code FCW taken at the seed. Every product is rounded to nearest before the
sum.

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
     - reserved, write zero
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
     - k5 2^40 / (N 4 (1 - d/2) 2^13)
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
with w0 = Bn / 0.53, j0 = (w0 T)^2 and j1 = 1.414 w0 T; the first-order DLL with k5 = 4 Bn T.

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
the bandwidths from quantized words. The coefficients are per update. Until the coherent length
after synchronization is in effect, the filter runs at the 1 ms rate with the same coefficients, so
its bandwidth in hertz is higher by the ratio of the lengths while the per-update dynamics stay the
same.

Seeding and mode changes
------------------------

LOOPS with ``ctrl[0]`` set stores the configuration, puts the channel in loop mode, clears its status
and requests a seed. The first committed dump then seeds the state instead of running the filters:
``freq`` and ``off`` come from the ``*_next`` FCWs of the entry, which are the FCWs in effect from
its epoch sample on, after any STEER applied there. ``acc`` starts at zero. The amplitude starts at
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

Verification
------------

The unit testbench (``dv/unit/loop``) closes the loops at dump rate around a correlator model in
SystemVerilog. The model keeps the true carrier phase, Doppler and code phase of every channel, forms
the prompt, early and late sums of each 1 ms interval from the FCWs in effect (interval-averaged
phase, sinc loss of the frequency error, triangle correlation), applies posts at the next epoch with
the generation and drop rules of the correlator, and writes the errors of every dump to a file that
the Python test reads at the end. Noise comes from a file written by NumPy with the correct E-P-L
correlation for the spacing.

The model scaling follows the real correlator for 4-bit samples with an AGC noise level of 2 LSB.
Each product of the 3-bit sin/cos has |(2, 1)|^2 = 5, so the noise of a 1 ms sum is
sqrt(5 x 40,000 x 4.05) = 900 LSB per component, and the prompt amplitude for a C/N0 is
900 sqrt(2 C/N0 T), which is 2,271 at 35 dB-Hz and 12,770 at 50 dB-Hz. C/N0 here is that of the
tracked component after correlation.

Theory is taken from Kaplan and Hegarty, Understanding GPS: Principles and Applications, second
edition, chapter 5, the section on tracking loop measurement errors: PLL thermal noise jitter
sqrt(Bn / (C/N0) (1 + 1 / (2 T C/N0))) for the Costas loop and sqrt(Bn / (C/N0)) for the pure PLL, and
for the noncoherent early-minus-late power DLL sqrt(Bn d / (2 C/N0) (1 + 2 / ((2 - d) T C/N0))) chips.
Each point runs 36 channels for 2,000 dumps with independent noise (PLL 15 Hz, FLL 5 Hz, DLL 1 Hz,
1 ms, d = 1 chip) and measures after the first 500 dumps. The PLL jitter is taken about each
channel's mean, and the DLL jitter about the true delay, because a 1 Hz loop wanders over a few
hundred dumps. The limit is 15% of theory, with no cycle slip above 35 dB-Hz.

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
     - 4.095
     - 4.247
     - 0.01641
     - 0.01607
     - 0
     - 34.89
   * - 38
     - 2.737
     - 2.902
     - 0.01108
     - 0.01022
     - 0
     - 37.83
   * - 41
     - 2.021
     - 2.017
     - 0.00715
     - 0.00678
     - 0
     - 40.87
   * - 44
     - 1.357
     - 1.414
     - 0.00496
     - 0.00464
     - 0
     - 43.88
   * - 47
     - 0.990
     - 0.996
     - 0.00347
     - 0.00322
     - 0
     - 46.84
   * - 50
     - 0.706
     - 0.703
     - 0.00222
     - 0.00226
     - 0
     - 49.93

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
     - 3.888
     - 3.946
     - 0.01586
     - 0.01607
     - 0
     - 34.96
   * - 38
     - 2.725
     - 2.794
     - 0.01010
     - 0.01022
     - 0
     - 37.90
   * - 41
     - 2.031
     - 1.978
     - 0.00637
     - 0.00678
     - 0
     - 40.86
   * - 44
     - 1.415
     - 1.400
     - 0.00454
     - 0.00464
     - 0
     - 43.96
   * - 47
     - 1.006
     - 0.991
     - 0.00314
     - 0.00322
     - 0
     - 46.86
   * - 50
     - 0.708
     - 0.702
     - 0.00237
     - 0.00226
     - 0
     - 49.86

A burst of 36 dumps is posted within 3,492 cycles. The other tests cover FLL pull-in from a 60 Hz
Doppler error, C/A bit sync against the true bit edges of all 36 channels, L5 NH20 sync from each of
the 20 starting phases, seeding from ``*_next`` after a STEER and LOOPS before the epoch, a
generation change during processing, LOOPS off during processing, and LOOPS off, STEER and LOOPS on
inside one processing window.
