Hardware tracking loops
=======================

``cph_loop`` closes the carrier and code loops of every channel in loop mode. It takes one dump at
a time from the correlator mailboxes, runs the discriminators, the loop filters, the C/N0 and lock
estimators and the bit and secondary-code synchronization on one sequential datapath, and posts one
update for every dump that it takes. While the loops keep up, the update lands at the channel's next
dump epoch, so the loops see one epoch of transport delay, which the coefficient mapping below
includes. An update that comes later lands at the first dump epoch after its post, unless a later
post replaces it first.

The datapath contains one 16 x 16 multiplier (two pipeline stages, rounded right shift of the
product), one serial restoring divider (one quotient bit per cycle), and one 16-iteration CORDIC in
vectoring mode. Per-channel loop state (509 bits) and the 287 bits of the configuration that the
datapath reads share one single-port RAM through the RAM wrapper, the state in the lower half of the
addresses and the configuration in the upper half. The status words are held in two register files
(``cph_ram_1r1w``), one for each status read port, and written together. The loop mode, the seed
request and the status valid flag of each channel are flops.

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
   * - ``cfg_valid_i``, ``cfg_chan_i``, ``cfg_enable_i``
     - in
     - LOOPS command, its channel and its enable, which becomes ``ctrl[0]`` of the ``loop_cfg_t``
       taken from the ``LOOP_*`` registers in that cycle
   * - ``reg_i``, ``reg_rdata_o``
     - in, out
     - unit register bus (``reg_req_t``), which writes and reads back ``LOOP_CTRL`` and
       ``LOOP_COEF0`` to ``LOOP_COEF7``. A read returns its word one cycle later
       (``RegReadLatency``)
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
are queued in engine order. A loop channel that dumps again before the loops took its previous dump
is not queued again, also when LOOPS turned it off and on in between, and gets one update, from the
newer dump. The FLL error of a dump after such a skipped dump is zero, and the dump still enters the C/N0
block. The dump interval is the difference of the low 16 bits of the epoch counts of the dump and of
the last processed dump of the channel, saturated at 255. It cannot wrap while the loops commit a
dump of the channel at least every 65,535 epochs, and the loops take a queued channel within a few
thousand cycles. The FIFO is built from register files interleaved by position, as many as there are engines
rounded up to a power of two, so the events of one cycle always land in different files. The entry
that will be at the head in the next cycle is read one cycle ahead, and a write of that entry in the
same cycle is forwarded.

For each queued channel the control reads the configuration from the RAM and the mailbox entry in
one cycle in which the mailbox port is free, and in the following cycle captures the three tracked
sums, the low 16 bits of the epoch count, the ``*_next`` FCWs, the generation and the alignment
(``dump_align_t``).
The configuration is held in a register for the whole dump, and the state is read in the cycle that
starts the datapath. A LOOPS command with the enable set writes its configuration in its own cycle,
and the configuration read, the state read and the state write-back wait for the next cycle in
which no LOOPS command arrives. A channel that is no longer in loop mode is taken and dropped. C/A
tracks the data sums. L2C and L5 track the pilot sums. The L5 pilot prompt of a locked channel lies
on the Q axis, so the L5 sums are turned by -90 degrees (I' = Q, Q' = -I) before use. All sums are shifted right by the configured sum shift and saturated
to +/-32767.

The processing time of a dump depends on its kind. The C/N0 arithmetic of a block runs only in the
dump that ends the block, and its dB step is left out in a block whose sums are all zero. A
dump whose result is discarded at the end takes the time of its kind without the post. A channel
that is no longer in loop mode is dropped right after its take. While the FIFO holds further
channels, the next take follows the post or the discarded commit by one cycle and a dropped
channel's take by two cycles, as long as the mailbox port is free.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - dump
     - take to post (cycles)
     - take to next take (cycles)
   * - seed
     - 33
     - 34
   * - ordinary dump
     - 89
     - 90
   * - end of a C/N0 block
     - 101
     - 102
   * - end of a C/N0 block whose sums are all zero
     - 96
     - 97
   * - channel no longer in loop mode
     - no post
     - 2

Whether the FLL is applied makes no difference. Apart from seeds and dropped channels the loops
therefore take at most one dump per 90 cycles, and each block of 2^n dumps of a channel adds 12
cycles at its last dump. The longest burst, 36 dumps in one sample that all end a C/N0 block, has its last post 3,672 cycles after
the first dump event while the port is free (the first take one cycle after the event, then 35 x
102 + 101 cycles). The waits for the mailbox port add to this (``test_jitter_ca`` under
Verification), against a budget of 20,000 cycles.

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
saturates every ratio to +/-32767. On a dump whose sums are all zero every discriminator error is zero,
and C/N0 reads 0.

C/A always uses the Costas forms. L2C uses the pure forms. An L5 channel with ``ctrl[4]`` set starts
with the Costas forms, because the pilot prompt still flips with the unknown NH20 phase, and changes
to the pure forms from the first dump whose alignment shows the found secondary phase in effect. An L5 channel with ``ctrl[4]`` clear uses the pure forms from the start, which
assumes that OPEN loaded the NH phase correctly.

Loop filters
------------

The carrier filter is a third-order PLL with a second-order FLL that feeds the same two integrators.
The code loop is a DLL aided by the carrier, second order when its integrator shift s
(``ctrl[23:20]``) is set and first order when s is zero. With e the PLL error, f the FLL error
(zero once the FLL is released) and g the DLL error, each update computes, in this order:

.. code-block:: text

   acc  += c0 e + c3 f                                2^-16 FCW per update
   freq += (acc >> 8) + c1 e + c4 f                   2^-8 FCW
   off  += round((c5 g + ri) / 2^s)                   2^-8 FCW, only when s is not zero
   carr_fcw = round((freq + c2 e + rc) / 2^8)
   code_fcw = base + round((off + c6 carr_fcw / 64 + c5 g + rk) / 2^8)

``off`` starts at the code-rate offset taken at the seed. The carrier terms are rounded to nearest
at their own units before the sums. The code terms are held more finely. The integrator increment c5
g carries up to 8 bits below ``off`` into its rounding, and the code sum is formed in 2^-14 FCW from
``off`` together with its integrator remainder, the aid c6 carr_fcw / 64 formed exactly as two
products, and c5 g.

The three roundings use error feedback. Each of ``ri``, ``rc`` and ``rk`` holds the remainder that
the same rounding left at the previous update of the channel (the rounded argument less the
rounded value times its step), and starts at zero at the seed. The mean of each rounded value over
many updates is then exactly the mean of its argument, so the increments of ``off`` have no dead
zone and the code rate adds no bias of its own. Note that the integrator remainder also enters the
code sum. Left out, it would be a rate error of up to half an LSB of ``off`` that no DLL error
corrects while the early and late sums round to equal values.

A first-order DLL turns any steady rate error into a steady delay error of the rate error divided
by its gain. Half an LSB of code FCW, which is what the integer ``base`` or a seed from a rounded
STEER FCW leaves, holds the code about 1.2e-3 chip behind at 1 Hz and 1 ms. The coefficient mapping
therefore turns the integrator on by default, and a DLL with s = 0 keeps that lag.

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

Coefficients 0 to 6 hold a signed 16-bit mantissa in bits [15:0], a right shift in bits [20:16]
and a pre-long factor in bits [31:21]. The value is mantissa / 2^shift in the units of the table.
The pre-long factor is described under coherent lengths. Coefficient 7 is a plain 32-bit word.

.. list-table:: coefficients
   :header-rows: 1
   :widths: 10 26 40 24

   * - index
     - term
     - value
     - pre-long factor of
   * - 0
     - c0, PLL into ``acc``
     - k0 2^48 / (N 2 pi 2^14)
     - c0 e
   * - 1
     - c1, PLL into ``freq``
     - k1 2^40 / (N 2 pi 2^14)
     - c1 e
   * - 2
     - c2, PLL proportional
     - k2 2^40 / (N 2 pi 2^14)
     - c2 e
   * - 3
     - c3, FLL into ``acc``
     - j0 2^32 / N
     - c3 f
   * - 4
     - c4, FLL into ``freq``
     - j1 2^24 / N
     - c4 f
   * - 5
     - c5, DLL
     - k5 2^40 / (N 4 (1 - d/2) 2^15)
     - c5 g
   * - 6
     - c6, carrier aiding
     - 2^14 f_chip / f_carrier
     - c5 g into ``off``
   * - 7
     - base code FCW
     - round(2^32 f_chip / 40 MHz)
     -

N is the number of samples in an update interval (40,000 per millisecond of coherent length), and
k0 to k5, j0 and j1 are the gains of the z-domain design in cycles (carrier) or chips (code) per
update for an error of one cycle or chip.

The finer code terms are taken from the products by smaller shifts. The shift of c6 must be at
least 6, which holds for every signal, since c6 is at most 143. A DLL term whose shift falls short
of its 6 extra bits is raised in the code sum instead, and the integrator keeps at most as many
guard bits as the shift of c5 (8 at most). Short epochs, as in the top-level tests, give c5 such a
small shift. The shift of every other product must cover the headroom of its pre-long factor,
which the mapping's mantissas of at least 2^14 in magnitude leave with room to spare. Assertions
check both.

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
loop must then keep the same bandwidth in hertz at an update interval L times shorter. With the
same analog prototype this leaves c2, c4 and c5 as they are and divides c1 and c3 by L and c0 by
L^2. The z-domain correction of the prototype frequency is smaller at 1 ms than at L ms, though,
and the prototype alone realizes about half the programmed bandwidth before the long length (5.24
Hz for a PLL programmed at 10 Hz for 20 ms). Each loop's prototype frequency at 1 ms is therefore
raised by a ratio r (PLL), rf (FLL) and rd (DLL) that ``cph_loopcoef`` solves so that the z-domain
loop of the quantized words realizes the programmed bandwidth. While the long length has not been
posted, the products take these factors before the sums:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - product
     - factor before the long length
     - n
     - factor after
   * - c0 e
     - r^3 / L^2
     - 2
     - 1
   * - c1 e
     - r^2 / L
     - 1
     - 1
   * - c2 e
     - r
     - 0
     - 1
   * - c3 f
     - rf^2 / L
     - 1
     - 1
   * - c4 f
     - rf
     - 0
     - 1
   * - c5 g
     - rd
     - 0
     - 1
   * - c5 g into ``off``
     - rd / L
     - 1
     - 1

A factor is held in bits [31:21] of its coefficient word (table above) as p, an unsigned number in
2^-8 units, and applied as p 2^-8 / 2^(n k), where 2^k is the power of two in L (k = 1, 2, 2, 3
and 4 for L = 2, 4, 5, 10 and 20). The power of two is added to the right shift of the product.
The coefficient mantissa is multiplied by p through the shared multiplier while the PLL error is
divided, and is first shifted down by the headroom of p (0 to 3 bits for p up to 256, 512, 1,024
and 2,047), which the product shift gives back. A zero field stands for the bare 1 / L^n, applied
as 26,214 or 20,972 times 2^-15 for the 0.8 or 0.64 of L = 5, 10 and 20. At the bandwidth limits
below, p lies between 275 and 1,063, and the scaled 1 ms loops realize the programmed bandwidths
within 0.2% (the PLL at 9.996 Hz for 10 Hz at 20 ms).

The loops switch with the post that carries the long coherent length, because that post is the
first to govern an interval of L ms. Before that post is formed, ``acc`` is multiplied by L, since
it holds the frequency step per update and the update interval grows by L. The 1 ms dumps that
are processed from that post up to the first dump at the long length leave the filters as they
are (their errors enter as zero). Their errors are about the square root of L times noisier than
the long gains assume, and a post formed from one of them would hold for L epochs, so the loop
hands over the state of the 1 ms loop instead.

The long length is first posted only while phase lock is set. An L5 channel posts it after the
secondary phase, once the lock has held without a break for 75 periods of 20 epochs (at least
1.48 s), counted whenever the epoch count passes a multiple of 20. NH20 sync can come 20 dumps after
the seed, and the lock detector declares a channel that was handed over in lock within a few dumps,
while a single noisy dump before that can let the FLL step the frequency by more than 1 Hz. Such a
step rings in the slow pole pair of the third-order loop (damping 0.22) for about a second, and an
L5 channel that switched to 20 ms within that time swung by up to 0.26 cycle in its first long
dumps. C/A bit sync needs 16 bit transitions, and its long length goes with the secondary phase
that aligns the bit edges.

The change lands at the dump epoch where the post is applied, which need not be an L-epoch
boundary, so the first dump at the long length spans between 1 and L epochs. Its sums are up to L
times those of a 1 ms dump, while the smoothed amplitude, quadrature and prompt power and the noise
power of the C/N0 estimator still hold 1 ms values. Before the first dump whose alignment reports the
long length and an interval of more than one epoch is used, A is therefore multiplied by L, B is set to A / 2 (which leaves the phase lock
detector as it was), P is multiplied by L^2 and N by L, and the C/N0 block restarts. Without this
the discriminator gains would stay L times (PLL) and L^2 times (DLL) too high until the smoothing
caught up, which slips the carrier at 20 ms. A first dump shorter than L epochs only sees its error
scaled down for that one update.

A seed from a dump of k epochs is scaled to the length that the seed post sets, A and B by that
length over k and P by its square, through the shared multiplier and a constant table for each k.
A channel without synchronization pending therefore holds values of the long length from the seed
on and is never rescaled. Until the seed post lands, the channel can still dump at another length
(one epoch, or the length that an earlier STEER set). Such a dump, and any other dump whose span
differs from the length that the smoothed values hold, is left out of the smoothing and out of the
filters. A dump at the long length that spans more than one epoch is used even when it is shorter
than L epochs.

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

LOOPS with ``ctrl[0]`` set stores the configuration, puts the channel in loop mode, clears its
status and requests a seed. The first committed dump then seeds the state instead of running the
filters: ``freq`` and ``off`` come from the ``*_next`` FCWs of the entry, which are the FCWs in
effect from its epoch sample on, after any STEER applied there. ``off`` is the code FCW less the
base in 2^-8 units, less c6 times the carrier FCW / 64 without rounding the quotient (two products
to 2^-14 code FCW, rounded once), which is the aid that the following updates add to the code sum.
``acc`` starts at zero. The amplitude starts at the CORDIC magnitude of the prompt and the
prompt power at the power of the dump, both scaled to the length that the seed post sets (see
Coherent lengths), and the quadrature at half the amplitude, so a channel handed over in lock is
declared locked within a few dumps.
The seed post repeats the ``*_next`` FCWs exactly and sets the coherent length to one epoch while
synchronization is pending, or else to the length from ``ctrl[7:5]``. Every later post carries the
loops' own length again while a processed dump reports another, so a seed post that a later post
replaced or that a host STEER dropped still takes effect. The loops' own length is one epoch until
the long length is first posted, and the length from ``ctrl[7:5]`` after that.

LOOPS with ``ctrl[0]`` clear leaves loop mode in the same cycle and clears the status. A loop post
of that channel that is still pending in the engine is dropped. A dump of that channel that is in
process or queued is discarded, and so is a dump whose processing meets a new
LOOPS with the enable set. In that case the seed request stays set for the next dump.

C/N0 and lock
-------------

C/N0 uses the moment (signal-to-noise variance) estimator over blocks of 2^n dumps: the signal power
is the square of the mean of \|I\| and the noise power N is the mean of I^2 + Q^2 less the signal
power. The status reports 10 log10(signal / (N T)) in dB-Hz with 8 fractional bits, where T is the
dump's coherent length in epochs times 1 ms. The block sum of
I^2 + Q^2 is kept exactly and its mean rounded. The mean of \|I\| keeps 8 fractional bits, and
its square is formed as the integer part squared plus twice the cross term, through the shared
multiplier. The logarithms are base 2 with 10 fractional bits and a 64-entry mantissa correction
(error below 0.004 octave), and their difference is rounded once to 8 fractional bits. The reported
value is then within 0.03 dB of the estimator evaluated in floating point on the same scaled sums.
Note that at high C/N0 and long lengths the noise is a small difference of two large powers (at 50
dB-Hz and 20 ms, N is 1/2,000 of the mean of I^2 + Q^2), so the mean of \|I\| rounded to a whole
LSB would read 0.3 to 0.6 dB low. A dump enters a block only if it spans the length in effect, one
epoch before the long length and L epochs after it. N also corrects the DLL normalization.

Phase lock is set when A > 2B and cleared when A < B. The FLL is released while phase lock is set,
unless ``ctrl[3]`` keeps it. Code lock is set while the integer part of C/N0 is at or above
``ctrl[31:24]``.

Bit and secondary-code synchronization
--------------------------------------

The loops take the epoch count modulo 20 and the secondary index of each dump epoch from the
alignment of its entry. That count runs on across the wrap of the 32-bit epoch count, and so does
``bit_phase``. Their difference, the offset, changes only at an epoch where an update loads
a new index. The loops post a secondary phase as an offset, which the engine turns into the index of
whatever dump epoch the post lands at. A later post can replace one that has not landed yet, so
every post carries the phase, and with it the long length, until a processed dump reports both in
effect.

C/A bit sync counts sign changes of the prompt I between 1 ms dumps one epoch apart in 20 bins, one
per epoch count modulo 20. A skipped dump leaves the bins as they are. When a bin reaches 16 and no other bin exceeds 8, that bin is the bit phase,
reported in ``bit_phase`` as the epoch count modulo 20 of the bit edges. When a bin reaches 16 with
another bin above 8, the histogram is cleared. After sync the loops post the offset that puts index 0
on the bit edges, together with the coherent length from ``ctrl[7:5]``. The first such post waits
for phase lock, and the later ones are made with or without it.

L5 secondary sync writes, for each 1 ms dump one epoch after the last with the offset of the last,
the prompt sign XOR NH20 chip j into bit j of a 20-bit window, where j is the index of the dumped
epoch. After 20 such dumps the window equals the NH20 code turned by the
unknown offset, possibly inverted by the carrier ambiguity, and is compared with all 20 rotations and
their inverses. A full match gives the offset and the pilot polarity. Unless that offset is in
effect already, the loops post it, and the coherent length from ``ctrl[7:5]`` follows once it is in
effect (see coherent lengths). The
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
     - L5 NH20 phase found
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
length, wipes the secondary codes with the channel's own index and applies posts with the generation
and drop rules of the correlator at the next dump epoch, unless a test holds them. C/A carries 50
bps random data. L5 carries NH20 on the pilot and NH10 with 100 sps random symbols on the data
component. The errors of every epoch are written to a file that the Python test reads at the end.
Noise comes from a file written by NumPy with the correct E-P-L correlation for the spacing, and the
data bits come from a generator that every run seeds, so no result depends on the order of the
tests.

The model scaling follows the real correlator for 4-bit samples with an AGC noise level of 2 LSB.
Each product of the 3-bit sin/cos has |(2, 1)|^2 = 5, so the noise of a 1 ms sum is
sqrt(5 x 40,000 x 4.05) = 900 LSB per component, and the prompt amplitude for a C/N0 is
900 sqrt(2 C/N0 T), which is 2,263 at 35 dB-Hz and 12,728 at 50 dB-Hz. C/N0 here is that of the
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

Two tests make the loops skip dumps. Twelve C/A channels at 40 dB-Hz reach bit sync and change to
20 ms, with every 23rd dump skipped (``test_skipped_dumps``) or every third 20 ms dump skipped
(``test_skipped_long_dumps``). Every channel must hold lock without a slip, reach the long length and
report a C/N0 block, and the mean C/N0 must lie within 1.5 dB of the truth.

The correlator model fills the alignment of every mailbox entry and loads a loop post's secondary
offset at the epoch where the post is applied. It can hold the posts of chosen channels for a fixed
or random number of epochs before they become pending, so that a post lands late or is replaced
before it lands. It can also hide a channel's dumps from the loops for a window of epochs, counted
from the start of the run or from the epoch at which the channel's first post of the long length or
of a secondary phase becomes pending. Finally it can lose the seed post, the first post of the
long length or any post at a set rate, which is then dropped or replaced by the channel's next
post, and it can hide any dump after the seed at a set rate. A run can also start with a STEER on
every channel that sets a coherent length, so that a channel dumps at the long length before its
first LOOPS, with a secondary index of its own for each channel, and the testbench can post a STEER
of a carrier step and coherent length between LOOPS off and on. Thirteen tests use these settings.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - case and pass criteria
   * - ``test_late_posts_keep_bit_edges``
     - twelve C/A channels reach bit sync and 20 ms with their posts held 1 to 4 epochs (at
       random, so that posts are replaced), 2 or 5 epochs. Every 20 ms dump must end on a true bit
       edge, with the true ``bit_phase``, lock and no slip
   * - ``test_long_gap_alias``
     - 256 or 260 dumps hidden at 1 ms before bit sync, and 13 or 14 dumps hidden at 20 ms after
       it. The dump after the gap must add nothing to the bit-sync histogram and must not move
       ``freq`` of a channel whose carrier only the FLL drives (with a carrier phase step of 0.15
       cycle at the start of the gap), the state must hold its epoch count modulo 20, and the
       channels must still find the true bit phase and keep the long dumps on the bit edges
   * - ``test_skip_before_first_long``
     - one or two 1 ms dumps hidden between the post of the long length and its landing, which
       comes 1 to 3 epochs late. The amplitude must be rescaled at the first 20 ms dump that spans
       more than one epoch and at no dump before it, with lock, no slip and a C/N0 within 2 dB
   * - ``test_skipped_nh_phase_dump``
     - eight L5 channels at 10 ms whose NH20 phase post lands 2 epochs late, or whose dump at the
       landing, the dump after it, or those and the dump before it are hidden. Every landing must
       give the true index, and the channels must keep the wipe-off aligned, hold the pilot on the
       side that ``pilot_inv`` reports without a slip and reach the long length
   * - ``test_first_long_one_epoch``
     - twelve C/A channels at 2 ms whose first post of the long length is dropped or replaced.
       The repost lands at an odd index, and the 1 ms dump at the landing is hidden, so the next
       dump spans one epoch. That dump must leave the amplitude as it is, the amplitude must be
       rescaled at the first dump of two epochs, and every C/N0 block at 2 ms must read within
       0.1 dB of the estimator's model on the same sums. The true ``bit_phase``, lock, no slip
       and dumps on the bit edges are required as well
   * - ``test_partial_first_long_block``
     - 36 C/A channels at 4 ms whose posts are held 1 to 4 epochs and whose 1 ms dump at the
       landing, or that dump and the one before it, is hidden. The first long dump then spans 2
       or 3 epochs and comes exactly 4 epochs after the last dump the loops took, or spans 4
       epochs and comes later, each on at least four channels. On every channel the C/N0 status
       must change only after every 32nd dump of 4 epochs from the first long dump, and each block
       must read within 0.1 dB of the estimator's model on the sums of its dumps. The true
       ``bit_phase``, lock, no slip and dumps on the bit edges are required as well
   * - ``test_length_post_lost``
     - eight C/A channels at 20 ms and eight L5 channels at 10 ms, all with ``ctrl[4]`` clear, at
       45 dB-Hz and 3 Hz from the handover, whose seed post is dropped or replaced. The long
       length must land within 3 epochs of the lost post, and the loops must hold phase lock
       without a slip. Eight C/A channels with ``ctrl[4]`` are handed over again at 20 ms (LOOPS
       off and on at epoch 1,415) and lose their seed post in the same ways. Their length must go
       back to 1 ms, and they must reach the true ``bit_phase`` and 20 ms again with the dumps on
       the bit edges
   * - ``test_seed_after_long_steer``
     - eight C/A channels with ``ctrl[4]`` clear at 45 dB-Hz, which a STEER at the start puts at
       20 ms and LOOPS hands to the loops at epoch 1,415, so that the seed dump spans 20 epochs.
       The seeded amplitude must lie within 1% of the magnitude of the seed dump's scaled prompt
       and within a factor of 1.5 of the amplitude of a control run on the same noise, whose
       channels are in loop mode from the start. Over the dumps that follow up to epoch 3,000 the
       amplitude must stay within a factor of 1.5 of its seeded value, the mean C/N0 within 1.5 dB
       of the control and of the truth, and the phase rms between the control's smallest divided
       by 1.5 and its largest times 1.5, with lock and no slip
   * - ``test_seed_from_short_long_dump``
     - eight C/A channels with ``ctrl[4]`` clear at 45 dB-Hz and PLL, FLL and DLL at Bn T of 0.1,
       0.04 and 0.02 at 20 ms, which a STEER at the start puts at 20 ms with secondary index 0
       (channels 0 to 3) or 1 (4 to 7) and LOOPS hands to the loops at epoch 5, so that the seed
       dump spans 20 or 19 epochs. The seeded A must lie within 1% and P within 2% of the values
       of the seed prompt scaled to 20 epochs. Over 2,000 epochs the amplitude of channels 4 to 7
       must stay within a factor of 1.5 of the mean of 0 to 3, their mean C/N0 within 1.5 dB of
       that of 0 to 3, and their phase rms between the smallest of 0 to 3 divided by 1.5 and the
       largest times 1.5, with lock and no slip
   * - ``test_seed_at_other_length``
     - the same channels at 20 ms, put at 10 ms by the STEER, seed from a 10 ms dump. The seeded A
       and P must be those of the seed prompt scaled to 20 epochs, the 10 ms dump before the seed
       post lands must leave A and P exactly as they are, and the FCWs in effect must stay the
       seed's until the post of the first dump used lands. A after the first five 20 ms dumps must
       lie within a factor of 1.5 of their mean prompt magnitude, with lock and no slip
   * - ``test_seed_before_one_epoch``
     - the STEER puts the channels at 20 ms on their bit edges and the seed dump spans 20 epochs,
       while the seed post sets 1 ms, with ``ctrl[4]`` clear at 1 ms or with ``ctrl[4]`` at 20 ms.
       The seeded A and P must be scaled to one epoch, the 20 ms dump before the seed post lands
       must be held out as above, and the 1 ms amplitude must lie within a factor of 1.5 of the
       prompt magnitude, with lock and no slip. With ``ctrl[4]`` the channels must also reach the
       true ``bit_phase`` and 20 ms with the dumps on the bit edges
   * - ``test_one_epoch_after_long_seed``
     - the channels track at 20 ms and are handed over again at epoch 810 by LOOPS off, a STEER of
       0.2 Hz that sets 1 ms, and LOOPS on, so that the seed dump spans 20 epochs and one 1 ms dump
       (two on channels 4 to 7, whose posts are held an epoch) comes before the seed post lands.
       The seed must keep the scaled prompt, those dumps must be held out as above, and A must
       stay within a factor of 1.5 of its value before the handover, with lock and no slip
   * - ``test_random_skips_keep_alignment``
     - two runs of 24 C/A channels (six each at 20, 10, 5 and 2 ms, 2,000 epochs) and two of 12
       L5 channels (six each at 10 and 20 ms, 2,600 epochs) at 40 dB-Hz. Each channel draws from
       the run's seed a post hold of up to 4 epochs, up to 10% of its dumps hidden, up to 10% of
       its posts lost and one gap window: 1 to 4 dumps around the landing of the long length, 30
       to 300 epochs at 1 ms (C/A), 1 to 3 dumps around the landing of the NH20 phase (L5), or a
       stretch at the long length of at most 40, 80, 160 or 300 epochs at 2, 5, 10 or 20 ms.
       Every phase landing must give the true index, which must hold from the first landing on.
       After every later dump, C/A must report bit sync with the true ``bit_phase``, equal to the
       dump's epoch count modulo 20 less its index, and L5 ``sec_sync``. The long length must
       land once, with every later dump at that length on the bit edges or the NH20 period, lock
       and no slip. The amplitude must be rescaled at the first dump taken at the long length
       that spans more than one epoch and at no other dump, and every C/N0 block of the dumps
       taken from there that span the long length must read within 0.1 dB of the estimator's
       model on the same sums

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
     - 34.98
   * - 38
     - 2.705
     - 2.902
     - 0.00975
     - 0.01022
     - 0
     - 37.86
   * - 41
     - 2.042
     - 2.017
     - 0.00631
     - 0.00678
     - 0
     - 40.89
   * - 44
     - 1.354
     - 1.414
     - 0.00532
     - 0.00464
     - 0
     - 43.91
   * - 47
     - 0.973
     - 0.996
     - 0.00302
     - 0.00322
     - 0
     - 46.90
   * - 50
     - 0.693
     - 0.703
     - 0.00232
     - 0.00226
     - 0
     - 50.01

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
     - 0.01458
     - 0.01607
     - 0
     - 34.98
   * - 38
     - 2.724
     - 2.794
     - 0.00962
     - 0.01022
     - 0
     - 37.91
   * - 41
     - 2.031
     - 1.978
     - 0.00622
     - 0.00678
     - 0
     - 40.88
   * - 44
     - 1.415
     - 1.400
     - 0.00448
     - 0.00464
     - 0
     - 44.00
   * - 47
     - 1.006
     - 0.991
     - 0.00308
     - 0.00322
     - 0
     - 46.92
   * - 50
     - 0.708
     - 0.702
     - 0.00225
     - 0.00226
     - 0
     - 49.92

Coherent lengths are tested at 40 dB-Hz with the bandwidth limits of the length (Bn T of 0.2, 0.1
and 0.05, DLL integrator shift 4). Every channel must dump every epoch up to the post that carries
the long length, then every L epochs on the bit edges (C/A) or on the NH20 period (L5), with at least
200 full-length dumps, no half-cycle slip, phase and code lock, a code error below half a chip and
the configured length posted. The jitter at the long length is taken over every dump at that
length from the first, and is compared with theory at the programmed bandwidth. The C/A jitter at
1 ms before the change (from dump 100 on) is compared with theory at the programmed bandwidth too.
The L5 tests run 3,700 and 5,700 epochs, so that 200 long dumps follow the lock wait, and report
the 1 ms jitter over the last 1,000 dumps before the change without a limit. The PLL jitter is
taken about each channel's mean, and the theory is reduced by the share of the variance that such
a mean removes over the window. The limit is 15% of theory throughout.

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
     - 1.844
     - 1.804
     - 0.01160
     - 0.01124
   * - C/A 5 ms (PLL 40 Hz, DLL 10 Hz)
     - 36
     - 3.696
     - 3.628
     - 0.02228
     - 0.02280
   * - L5 10 ms (PLL 20 Hz, DLL 5 Hz)
     - 8
     - 2.513
     - 2.547
     - 0.01728
     - 0.01597
   * - L5 20 ms (PLL 10 Hz, DLL 2.5 Hz)
     - 8
     - 1.949
     - 1.801
     - 0.01118
     - 0.01124

.. list-table:: 1 ms before the change
   :header-rows: 1

   * - test
     - z-domain PLL, DLL (Hz)
     - PLL (deg)
     - theory
     - DLL (chip)
     - theory
   * - C/A 20 ms
     - 10.00, 2.50
     - 1.741
     - 1.749
     - 0.01292
     - 0.01225
   * - C/A 5 ms
     - 39.99, 10.00
     - 3.718
     - 3.668
     - 0.02366
     - 0.02449
   * - L5 10 ms (no limit)
     - 20.01, 5.00
     - 2.467
     - 2.529
     - 0.01816
     - 0.01732
   * - L5 20 ms (no limit)
     - 10.00, 2.50
     - 2.784
     - 1.763
     - 0.01219
     - 0.01225

In the L5 20 ms test one channel in eight still rings from an FLL step at its start in the last
second before the change (6.3 degrees against about 1.6 for the others), and the 1 ms PLL jitter
over that window is 58% above theory. The jitter at the long length stays within the limit.

The rounding test runs one noise-free C/A channel at 50 dB-Hz with the 1 ms loops and the default
integrator shift for 9,000 dumps, at two Doppler values whose code FCW lies 1/32 and 1/2 LSB above
an integer. The handover FCWs are those of a STEER, rounded to nearest from the Doppler. Over dumps
4,000 to 9,000 the mean code error must stay below 1e-5 chip and the carrier phase must drift by
less than one LSB of ``freq`` (3.6e-5 cycle/s). The floating-point test runs the same two points
and closes a floating-point model of the loops, written from this document, around a model of the
testbench correlator with the same integer sums. The model rounds no product, quotient or estimate
and posts whole FCWs with error feedback, as the correlator takes them. The mean code error of the
loops must lie within 5e-6 chip of that of the model.

.. list-table:: rounding and floating-point tests
   :header-rows: 1

   * - code FCW fraction
     - Doppler (Hz)
     - handover error, carrier / code (LSB)
     - mean code error (chip)
     - floating-point loop (chip)
     - phase drift (cycle/s)
   * - 1/32
     - 1153.643
     - +0.483 / -0.031
     - +3.153e-5
     - +3.165e-5
     - +5.1e-7
   * - 1/2
     - 873.519
     - -0.392 / -0.500
     - +3.504e-5
     - +3.497e-5
     - -1.06e-6

The loops add at most 1.2e-7 chip to the floating-point loop, but the rounding test still fails
and is marked as an expected failure. The remaining error comes from the integer sums. Near zero
delay the early and late sums (about 6,364 LSB each) round to the same integers over a band of up
to 1 / (2 A) chip on either side, 3.9e-5 chip for the prompt amplitude A of 12,728 LSB at 50 dB-Hz.
The DLL error is zero in that band, and the noise-free loop comes to rest at the edge it approached
from. The 1e-5 chip figure therefore needs finer sums from the correlator. Noise of 900 LSB per
sum dithers the rounding, so the band concerns the noise-free case.

The C/N0 test runs 36 C/A channels in four groups at 50, 45, 40 and 35 dB-Hz, at 1 ms (2,000 dumps,
blocks of 128) and with bit sync at 10 and 20 ms (PLL, FLL and DLL at Bn T 0.1, 0.05 and 0.025,
blocks of 32). For every complete block the reported C/N0 must lie within 0.1 dB of the estimator
evaluated in floating point on the same scaled prompt sums. The mean over the blocks at the length
(from dump 500 on at 1 ms) must lie within 1 dB of the true C/N0 of each group.

.. list-table:: C/N0 test
   :header-rows: 1

   * - length
     - largest difference from the model (dB)
     - 50 dB-Hz
     - 45 dB-Hz
     - 40 dB-Hz
     - 35 dB-Hz
   * - 1 ms
     - 0.021
     - 49.97
     - 44.96
     - 39.82
     - 34.92
   * - 10 ms
     - 0.026
     - 49.55
     - 44.61
     - 39.51
     - 34.46
   * - 20 ms
     - 0.027
     - 49.68
     - 44.65
     - 39.63
     - 34.59

The stability test computes the gain margins of G(z) from the quantized words at the limits (PLL
Bn T 0.2, FLL 0.1, DLL 0.05 with shift 4) for every coherent length, and for the scaled 1 ms loop that
precedes each long length, after checking that the noise bandwidth of G(z) is the programmed one
within 0.5% and that of the scaled 1 ms loop within 10%. The FLL and DLL have no stated margin and
are checked for stability only.

.. list-table:: stable range of the loop gain, times nominal
   :header-rows: 1

   * - loop
     - every length
     - 1 ms loop before 2 ms
     - 1 ms loop before 20 ms
   * - PLL
     - 0.3718 to 2.439
     - 0.3737 to 3.82
     - 0.3784 to 28.3
   * - FLL
     - 0 to 4.22
     - 0 to 7.35
     - 0 to 63.3
   * - DLL
     - 0 to 8.01
     - 0 to 14.0
     - 0 to 122

At Bn T 0.3 (15 Hz at 20 ms) the PLL is stable from 0.3714 to 1.9726 times its nominal gain.

In ``test_jitter_ca``, whose correlator model holds the mailbox port in random bursts, a burst of 36
dumps is posted within 3,708 cycles of its first dump event. ``test_dump_cycles`` keeps the port free
and requires the cycles of the table under dump processing for every take, with the FLL kept on half
of the channels, a LOOPS off while a channel is queued and while it is in process, and a generation
change at a block end, which leaves the block open for the next dump. The other tests cover FLL pull-in from a 60 Hz
Doppler error, C/A bit sync against the true bit edges of all 36 channels, L5 NH20 sync from each of
the 20 starting phases, the pilot polarity (``sec_sync`` and ``pilot_inv`` of 8 channels synchronized
from both carrier polarities, 16 of 16 correct), seeding from ``*_next`` after a STEER and LOOPS before
the epoch, a generation change during processing, LOOPS off during processing, LOOPS off, STEER
and LOOPS on inside one processing window, LOOPS writes of channels without dumps that meet the
reads and write-backs of the channels in process, and C/A channels handed over again while they
dump at 20 ms, whose amplitude, C/N0 and phase jitter must match a run without the handover.
