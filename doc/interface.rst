Camphor-GNSS interface specification
====================================

Camphor-GNSS tracks 36 channels of GPS L1 C/A, L2C (CM and CL) and L5 (I5 and Q5) from three
complex sample streams at 40 Msps, takes all-channel measurement snapshots on one common sample and
writes its results as 64-byte records into a ring in system memory. It runs on one clock at 360 MHz,
which gives nine clock cycles per sample.

Channel ``ch`` (0 to 35) belongs to engine ``ch / 9`` and slot ``ch % 9``. Each engine has one
datapath and one universal code generator that visit the nine slots in turn, one slot per cycle.
This document specifies everything that can be seen at the ports and in the registers. The tracking
loops are described in :doc:`loops` and the acquisition engine in :doc:`acquisition`. Where those
documents and this one overlap, this one rules for port timing and record layouts.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - description
   * - ``clk_i``
     - in
     - core clock, 360 MHz
   * - ``rst_ni``
     - in
     - asynchronous reset, active low, released internally through a two-stage synchronizer
   * - ``sample_strobe_i``
     - in
     - one-cycle strobe per sample, shared by the three sample ports, synchronous to ``clk_i``
   * - ``sample_l1_i[7:0]``, ``sample_l2_i[7:0]``, ``sample_l5_i[7:0]``
     - in
     - complex samples, I in bits 7:4 and Q in bits 3:0, each 4-bit two's complement
   * - ``time_mark_i``
     - in
     - asynchronous time-mark input, rising edge active. Pulses and gaps shorter than two ``clk_i``
       periods can be missed
   * - ``pps_o``
     - out
     - pulse-per-second output, placed on a core cycle
   * - ``paddr_i[15:0]`` .. ``pslverr_o``
     - 
     - APB4 slave, 32-bit data, byte addresses, word accesses only (``pstrb_i`` and ``pprot_i`` are ignored)
   * - ``aw*``, ``w*``, ``b*``
     - 
     - AXI4 write master, 64-bit data, ``AxiAddrWidth`` address bits, one ID (0)
   * - ``ar*``, ``r*``
     - 
     - AXI4 read channels, outputs tied to zero, inputs ignored
   * - ``irq_o``
     - out
     - level interrupt, active high

Build parameters
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``EnableL2c``, ``EnableL5``
     - 1
     - include the L2C and L5 code modes
   * - ``EnableAcq``
     - 1
     - include the acquisition engine
   * - ``EnableLoops``
     - 1
     - include the hardware tracking loops
   * - ``NumEngines``
     - 4
     - engines of nine channels (reduced only for layout runs)
   * - ``AcqCorrelators``
     - 256
     - parallel acquisition correlators (reduced only for layout runs)
   * - ``AxiAddrWidth``
     - 40
     - AXI address width

A left-out feature is removed from the logic. Its registers read as zero, writes to them are ignored
and a command that needs it is rejected. The channel staging registers (``CH_CODE2`` and
``CH_SHORT_LEN`` among them) are present in every build. The ID register reports the build.

Clock and reset
---------------

The block has one clock domain. While ``rst_ni`` is low and for two cycles after it rises, the block
is in reset: ``pready_o`` is low, so no APB transfer completes, ``awvalid_o`` and ``wvalid_o`` are low,
``bready_o`` is low, sample strobes and time marks are ignored, and ``irq_o`` and ``pps_o`` are low.
A burst in flight when reset is asserted is abandoned, so the interconnect and the memory must be
reset together with the block. When reset ends every register holds its reset value and the block
behaves as after power-up. An APB access that starts in the first cycle after ``rst_ni`` rises is held
with ``pready_o`` low until the internal reset ends and then completes normally.

Sample frame and cycle numbering
--------------------------------

The strobe is sampled at every rising edge of ``clk_i``. In this document cycle *T* is the cycle in
which an accepted strobe is high. Strobes must be at least nine cycles apart. A strobe that comes
fewer than nine cycles after the last accepted strobe is dropped whole. It is not counted as a sample
and is not processed, and it sets the sticky overrun status bit and increments ``OVERRUNS``.

The sample of strobe *T* is registered at the end of cycle *T* and is visible to every unit from
cycle *T*\ +1 to the next accepted strobe. Receiver time is the number of samples accepted since
reset, so the first sample has receiver time 0. Receiver time is the time base of every record.

Slot *s* of every engine processes the sample of strobe *T* in its visit, whose first pipeline stage
is cycle *T*\ +1+\ *s*. A host command whose APB access phase completes in cycle *W* (``psel_i``,
``penable_i`` and ``pready_o`` high) reaches the slot state at the end of cycle *W*\ +1. It is therefore
seen by the visit of slot *s* for the sample of strobe *T* if and only if

.. math:: W \le T + s - 1

and by every later visit. This rule fixes the start sample of OPEN, the stop of CLOSE and whether a
STEER makes a given epoch.

Register files
~~~~~~~~~~~~~~

State that a pipeline reads one word per cycle is held in two-port RAMs behind the wrapper
``cph_ram_1r1w``. The wrapper has one read port and one write port, both on ``clk_i``. A read
returns its word in the next cycle, and the read data holds that word while no further read is
issued. A read and a write of the same address in the same cycle are allowed, and the read then
returns the word held before the write. An instance built with ``WriteFirst`` returns the written
word instead, through a forwarding register of the word's width. The contents are not reset. In
synthesis the wrapper is tiled from the platform's ``fakeregfile`` macros (32 words of 46 bits, 64
of 64 and 128 of 64), the shallowest that holds the depth, with the write mask held at all ones.

The per-slot state of an engine (carrier phase and cycle count, code fraction, slew, FCWs in effect,
epoch count) and its six accumulators per slot are held this way. The visit of slot *s* for the
sample of strobe *T* reads the slot state in cycle *T*\ +\ *s*, one cycle ahead of its first stage,
and writes it back at the end of cycle *T*\ +7+\ *s*. The accumulators, the epoch count and a
second copy of the state are read in cycle *T*\ +6+\ *s* for the dump and the snapshot, and are
written back with the state. The next read of the slot is in cycle *T*\ +9+\ *s* at the earliest, so
a visit never meets its own write-back. Between frames the engine keeps reading
slot 0, because the next strobe is not known a cycle ahead. The status window reads its own copies of
the state, which are written together with it.

The command path holds the posted update words, the initial FCWs and half spacing of OPEN, and the
code settings of every slot in the same way. The first three are read together with the slot state
and are built with ``WriteFirst``, because a command can write them in the cycle of that read. The
code settings are read in cycle *T*\ +4+\ *s* for the code generator request. An OPEN written in
that cycle restarts the slot and discards the visit, so they need no forwarding. The flags of a
pending update (valid, from the loops, new coherent length, new secondary index), the open, band,
record enable, restart and loop-mode bits, the generation and the replacement count stay in flops.

Code generation
---------------

Each engine has one universal code generator in the structure of the reference paper (Area-Efficient
Universal Code Generator for GPS Signals, section III). A 14-bit register SR1 and a 13-bit register SR2
are joined by the connect control into the 27-bit L2C register or used apart for C/A and L5, and a third
13-bit register SR3 holds XBQ so that one channel carries I5 and Q5. The generator steps at most one
chip per slot visit. The block holds no satellite table. Initial states, lengths and secondary codes
are loaded by OPEN.

State bit *k*-1 of every register is stage *k*. C/A and L5 registers are in Fibonacci form: the
output is the last stage, stage 1 takes the XOR of the tap stages, and stage *k*\ +1 takes stage *k*.
The L2C register is in modular form: the output is stage 27, the next stage 1 is stage 27, and the
next stage *k*\ +1 is stage *k* XOR stage 27 for *k* in {3, 6, 8, 11, 14, 16, 18, 21, 22, 23, 24} and stage
*k* otherwise. These are the exponents of the polynomial below taken as 27 - *e*, which is the tap
order that reproduces the published CM and CL end states. The first chip of a code is the output of
the initial state. The published octal L2C states list stage 1 in the leftmost digit, so firmware
reverses their 27 bits before writing them.

.. list-table::
   :header-rows: 1

   * - register
     - taps
     - initial value
   * - C/A G1, G2
     - G1 stages 3, 10. G2 stages 2, 3, 6, 8, 9, 10
     - ``CODE0`` (G1), ``CODE1`` (G2, the satellite's delayed state)
   * - L2C CM, CL
     - polynomial 1+x\ :sup:`3`\ +x\ :sup:`4`\ +x\ :sup:`5`\ +x\ :sup:`6`\ +x\ :sup:`9`\ +x\ :sup:`11`\ +x\ :sup:`13`\ +x\ :sup:`16`\ +x\ :sup:`19`\ +x\ :sup:`21`\ +x\ :sup:`24`\ +x\ :sup:`27`
     - ``CODE0`` (CM), ``CODE1`` (CL)
   * - L5 XA, XBI, XBQ
     - XA stages 9, 10, 12, 13. XB stages 1, 3, 4, 6, 7, 8, 12, 13
     - ``CODE0`` (XA), ``CODE1`` (XBI), ``CODE2`` (XBQ)

.. list-table::
   :header-rows: 1

   * - signal
     - data replica
     - pilot replica
     - reloads
     - epoch
   * - C/A
     - G1 XOR G2
     - zero
     - both registers after ``CODE_LEN`` chips
     - ``CODE_LEN`` chips
   * - L2C
     - CM chip on CM positions, zero on CL positions
     - CL chip on CL positions, zero on CM positions
     - CM after ``SHORT_LEN`` CM chips, CL after ``CODE_LEN`` CL chips
     - 1023 composite chips
   * - L5
     - I5 = XA XOR XBI
     - Q5 = XA XOR XBQ
     - XA after ``SHORT_LEN`` chips of the period, all three after ``CODE_LEN`` chips
     - ``CODE_LEN`` chips

L2C is generated as one composite chip sequence at 1.023 Mcps. Counting composite chips from the start
of the CM period, even positions carry CM chip *m*/2 and odd positions carry the next CL chip. Only the
register whose chip is next is stepped and the other holds its state. The 1023-chip epoch divides the
20 ms CM period exactly, and because 1023 is odd the CM and CL alternation runs on across epochs.
Firmware loads ``SHORT_LEN`` = 10230 and ``CODE_LEN`` = 767250 for L2C, and ``SHORT_LEN`` = 8190 and
``CODE_LEN`` = 10230 for L5. XA reloads once per code period, at chip ``SHORT_LEN`` of the period.
Shorter lengths are legal and are used by the tests to reach the reloads. Lengths must be at least 1.
The chip index of a channel (status, snapshots) is the prompt chip within the epoch, for L2C the
composite chip from 0 to 1022.

A code bit *b* gives the replica value +1 for *b* = 0 and -1 for *b* = 1. The secondary code is applied
by XOR with bit *j* of ``NH_DATA`` or ``NH_PILOT``, where *j* (0 to 19) is the channel's secondary index.
Firmware loads NH10 repeated twice into ``NH_DATA`` and NH20 into ``NH_PILOT`` for L5, and zero where a
signal has no secondary code. Bit *j* is the *j*-th secondary chip in transmission order. An early
chip that falls in the next code period takes bit *j*\ +1, and a late chip in the previous period
bit *j*\ -1, both modulo 20.

Carrier and code NCOs
---------------------

The carrier NCO keeps the accumulated phase Φ as a 64-bit two's complement number in units of 2\
:sup:`-32` cycle. Its upper word is the cycle count and its lower word the phase. For every sample,
Φ(*n*\ +1) = Φ(*n*) + ``CARR_FCW``, with the FCW sign-extended. Sample *n* is wiped off with Φ(*n*).
The sin and cos values come from the sector *k* = Φ[31:29]:

.. list-table::
   :header-rows: 1

   * - *k*
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - cos
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1
     - 1
     - 2
   * - sin
     - 1
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1

The wiped sample is *I*\ :sub:`m` = *I* cos + *Q* sin and *Q*\ :sub:`m` = *Q* cos - *I* sin. A positive
FCW therefore follows a signal whose phase advances, s = exp(+jφ).

The code NCO keeps the prompt code phase as a chip index and a 32-bit fraction *f*. For every sample,
*f*\ (*n*\ +1) = *f*\ (*n*) + ``CODE_FCW``, and a carry is a natural step of the generator. The replicas of
sample *n* use the code phase of sample *n*. With the half spacing *h* from ``HALF_SPACING``, the early
replica is the next chip if *f* + *h* ≥ 2\ :sup:`32` and the prompt chip otherwise, and the late replica
is the previous chip if *f* < *h* and the prompt chip otherwise. ``HALF_SPACING`` from 0x0CCCCCCD to
0x80000000 gives an early-late spacing of 0.1 to 1 chip.

Correlators
~~~~~~~~~~~

Every channel has six complex 32-bit accumulators, in this order: data early, prompt and late, then
pilot early, prompt and late. For each sample and each replica value *r* in {-1, 0, +1},
the I sum gains *r*\ ·\ *I*\ :sub:`m` and the Q sum gains *r*\ ·\ *Q*\ :sub:`m`, with two's complement
wrap at 32 bits.

Channels
--------

OPEN
~~~~

OPEN loads the channel from the staging registers: signal, band, record enable, initial code states,
lengths, secondary codes, half spacing and the initial carrier and code FCWs. It clears any pending
update and increments the generation. The first visit that sees the command (see the cycle rule) is
the start sample *S*. Sample *S* is correlated with Φ = 0, chip 0 with fraction 0 (for L2C the first
CM chip), epoch count 0, secondary index 0, a coherent length of one epoch and no slew. The start
sample is not an epoch sample, so the first epoch sample has epoch count 1. Until the first step the
previous chip is the zero replica. The visit of slot *s* for the sample of strobe *T* that is in flight
when the command arrives, which is the case for *T* + *s* ≤ *W* ≤ *T* + *s* + 6, is discarded and causes
no accumulation, dump or snapshot. The start sample is shown in the channel's ``START`` registers.
OPEN on an open channel restarts it the same way, which is how a channel is moved to another band or
signal. OPEN and CLOSE take the channel out of loop mode.

CLOSE
~~~~~

CLOSE clears the pending update, increments the generation and stops the channel at the first visit
that sees it. The visit in flight is discarded in the same way as for OPEN. A closed channel produces no
dump, snapshot or record.

Epochs and dumps
~~~~~~~~~~~~~~~~

The epoch sample is the first sample whose prompt chip is chip 0 of a code period (for L2C, a
composite index that is a multiple of 1023). The step into chip 0 is made in the visit of sample *n*,
so sample *n*\ +1 is the epoch sample. The epoch count and the secondary index of a sample already
include the epoch that the sample starts. The secondary index increments by one, modulo 20, at every
epoch.

An epoch sample is a dump epoch when its secondary index *j* is a multiple of the coherent length
*L* (1, 2, 4, 5, 10 or 20 epochs). At a dump epoch the six sums of the interval go to the channel's
mailbox entry and the epoch sample becomes the first sample of the next interval. A dump therefore
holds every sample from the previous dump epoch sample (or *S*) up to but not including the epoch
sample. A dump record is written for each dump of a channel whose record enable is set.

Updates
~~~~~~~

STEER posts an update into the channel's pending register: carrier FCW, code FCW, a signed slew in
whole chips with a 32-bit fraction, and optionally a new coherent length and a new secondary index.
The loops post updates the same way, except that they give the secondary index less the epoch count,
modulo 20. Applied at an epoch sample whose epoch count modulo 20 is *m*, such a post loads the index
(*m* + offset) mod 20, so it puts the index where it was meant at whichever dump epoch it lands. The
count modulo 20 runs on across the wrap of the 32-bit epoch count (see The mailbox). An update is
applied only at a dump epoch sample.

The first stage of every visit samples the pending register. If the visit's sample is a dump epoch
sample and an update is pending, the update is applied at that sample and the pending register is
cleared in the same cycle, unless a new post is written in that same cycle, in which case the new post
stays pending for the next dump epoch. Such a post does not count as a replacement.

At the epoch sample *n*\ +1 the sample itself is still correlated with Φ(*n*\ +1) and *f*\ (*n*\ +1).
From there, Φ(*n*\ +2) = Φ(*n*\ +1) + new ``CARR_FCW``. For the code, the slew fraction is added first,
*f*' = *f*\ (*n*\ +1) + ``SLEW_FRAC`` with carry *c*\ :sub:`1`, and then *f*\ (*n*\ +2) = *f*' + new
``CODE_FCW`` with carry *c*\ :sub:`2`. The whole-chip slew is added to the count still outstanding,
*W* := *W* + ``SLEW_CHIPS`` + *c*\ :sub:`1`, so a STEER with no slew leaves a slew in progress
untouched. In every visit, including the epoch visit, the natural carry *c* and *W* decide the step.
A visit counts as slewing (dump flag and snapshot) when *W* is nonzero after the update's addition and
before the adjustment of that visit:

.. list-table::
   :header-rows: 1

   * - condition
     - step
     - *W* afterwards
   * - *W* > 0 and *c* = 0
     - yes
     - *W* - 1
   * - *W* < 0 and *c* = 1
     - no
     - *W* + 1
   * - otherwise
     - *c*
     - *W*

A positive slew advances the code and a negative slew delays it, one chip per sample at most, and a
chip is never lost or repeated. Epochs crossed during a slew still dump, and those dumps carry the
slew flag. Firmware keeps the outstanding slew within ±2\ :sup:`30` chips.

A new coherent length takes effect for the intervals after the epoch at which it is applied. A new
secondary index replaces the index of the epoch sample itself, which also moves the later dump epochs.
The epoch count of the epoch sample at which an update is applied is shown in ``APPLIED_EPOCH`` and the
dump record written at that epoch carries the ``applied`` flag, so firmware learns which epoch the
update used.

A host post replaces a pending host or loop post, and a replaced host post is counted in
``REPLACED``. A loop post is dropped when a host post is pending, when its generation is not the
channel's current generation or when the channel is not in loop mode.

Generation
~~~~~~~~~~

Each channel has an 8-bit generation that OPEN, CLOSE, STEER and LOOPS increment. It is stored with
every mailbox entry, and the loops discard their update and their state write-back for a dump whose
generation is no longer current. Work in flight therefore never lands on a channel that firmware has
changed since.

Loops
~~~~~

LOOPS with the enable bit set hands the channel to the hardware loops with the coefficients in the
``LOOP_*`` staging registers (formats in :doc:`loops`). The first dump after LOOPS seeds the loop
filters from the FCWs that are in effect from that dump's epoch sample on, after any update applied
there, so a steered Doppler is kept at handover. LOOPS with the enable bit clear takes the channel out
of loop mode at once, and a loop post that is still pending is dropped. STEER is rejected while the
channel is in loop mode.

Measurements
------------

TIC
~~~

The TIC command with the enable bit set arms the TIC schedule from the TIC staging registers. A TIC
command completing in cycle *W* governs the samples whose strobe comes in cycle *W*\ +4 or later. The
first TIC is the first such sample with receiver time at least ``TIC_START``, and then every
``TIC_PERIOD`` samples (a period of 0 gives a single TIC). The TIC command with the enable bit clear
stops the schedule. The TIC index counts the TICs of the schedule, skipped ones included, from 0 for
the first TIC after arming, and appears in the time-mark and measurement records. ``TIC_COUNT``
counts TIC samples since reset, so it keeps counting across a new arm.

On a TIC sample every open channel captures, in its own visit of that sample, the chip index and
fraction, the epoch count and Φ used for that sample, the FCWs in effect from that sample on (after an
update applied there), its slew and loop-mode state.
All values of one TIC therefore belong to one sample. A TIC on an epoch sample captures chip 0 and the
incremented epoch count. The start sample of an OPEN captures chip 0, fraction 0, epoch count 0 and
Φ = 0. Only a visit that an OPEN or CLOSE discards does not capture. The capture
mask records which channels captured, and the record set is built from the mask after the last slot
has passed, so an OPEN or CLOSE during the set does not change it.

The set is one time-mark record followed by one measurement record per captured channel in channel
order. A TIC that falls while the previous set is still being written is skipped. It captures nothing
and is counted in ``TIC_SKIPPED``, while the schedule and the PPS continue.

PPS
~~~

When ``PPS_TICS`` is not zero, every TIC whose index is a multiple of ``PPS_TICS`` begins a PPS period,
so the first TIC after arming always does.
With the offset *o* = ``PPS_OFFSET`` + ``PPS_OFFSET_FRAC`` / 2\ :sup:`16` samples, the exact edge lies
*E* = 9\ *o* cycles after the TIC sample's strobe cycle *T*. ``pps_o`` rises in cycle
*T* + 4 + round(*E*), rounding halves up, and stays high for ``PPS_WIDTH`` cycles (at least one).
The residual *E* - round(*E*), in cycles as a signed number with 16 fractional bits, is reported in the
time-mark record of that TIC, whose ``pps`` flag is set. The PPS and the TIC schedule never depend on
the record path. A PPS period that begins while the previous edge is still pending restarts the
countdown, so the offset must be shorter than the PPS period. An edge of the old period that would
rise in cycle *T*\ +4 or later of the new period's TIC strobe *T* is dropped, and one that rises
earlier is kept. The residual of a TIC that places no PPS
edge is zero.

Time marks
~~~~~~~~~~

A rising edge on ``time_mark_i`` is captured by a two-flop synchronizer. The edge cycle is the cycle in
which the first synchronizer flop first samples the input high. The mark is reported as the receiver
time of the last sample whose strobe cycle *T* is at or before the edge cycle, together with the number
of cycles from *T* to the edge cycle (saturating at 255). An edge before the first sample reports
receiver time 0 and 255 cycles. Each edge gives one time-mark record. The mark index counts every edge
since reset, so a lost mark leaves a gap. A mark that finds the mark queue (four entries) full is lost
and counted in ``MARK_OVERRUN``. The ``TICs skipped`` and ``marks lost`` fields of a record hold the
counts before that record's own event. The first edge after reset has index 0. An input that is
already high when reset ends gives no mark until it has been low. A missed short pulse changes
neither ``MARK_COUNT`` nor ``MARK_OVERRUN``.

Registers
---------

All registers are 32 bits wide at word addresses. Access types are RW (read and write), RO (read
only, writes ignored), W1C (write one to clear), WO (write only, reads as zero). An access to an
address not listed here completes with ``pslverr_o`` set. Reserved bits read as zero.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 10 50

   * - address
     - name
     - access
     - reset
     - content
   * - 0x000
     - ``ID``
     - RO
     - build
     - [31:16] 0xC9A5, [15:12] engines, [11] loops, [10] acquisition, [9] L5, [8] L2C, [7:0] version 1
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ring enable. Writing 1 while it is 0 or while the ring is stopped restarts the ring (see `The ring`_)
   * - 0x008
     - ``STATUS``
     - W1C
     - 0
     - sticky status bits, see below
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per status bit
   * - 0x010
     - ``CMD``
     - WO
     - 
     - [3:0] opcode, [13:8] channel, [16] enable (TIC and LOOPS). Writing executes the command
   * - 0x014
     - ``CMD_ERR``
     - RO
     - 0
     - [3:0] error code, [7:4] opcode, [13:8] channel of the last rejected command. Any write clears it
   * - 0x018
     - ``RX_TIME_LO``
     - RO
     - 0
     - receiver time of the last accepted sample, low word. Reading it latches the high word
   * - 0x01C
     - ``RX_TIME_HI``
     - RO
     - 0
     - high word latched by the last ``RX_TIME_LO`` read
   * - 0x020
     - ``RING_BASE_LO``
     - RW
     - 0
     - ring base byte address, bits 31:6 (bits 5:0 read as zero)
   * - 0x024
     - ``RING_BASE_HI``
     - RW
     - 0
     - [31:0] ring base byte address, bits 63:32. The bits from ``AxiAddrWidth`` up are kept and not used
   * - 0x028
     - ``RING_SIZE``
     - RW
     - 0
     - [23:0] ring size in records, at least 2. The ring holds at most ``RING_SIZE`` - 1 records
   * - 0x02C
     - ``RING_WR``
     - RO
     - 0
     - write index, the next record slot to be made visible
   * - 0x030
     - ``RING_RD``
     - RW
     - 0
     - read index, written by firmware after it has consumed records. Set to 0 when the ring restarts
   * - 0x034
     - ``COAL_THRESHOLD``
     - RW
     - 0
     - unread records that set the record status bit (0 disables)
   * - 0x038
     - ``COAL_TIMEOUT``
     - RW
     - 0
     - cycles that unread records may wait before the record status bit sets (0 disables)
   * - 0x040 .. 0x04C
     - ``DROP_DUMP``, ``DROP_MEAS``, ``DROP_ACQ``, ``DROP_MARK``
     - RO
     - 0
     - records dropped per type (ring full, disabled, stopped or failed). Cleared when the ring is enabled
   * - 0x050
     - ``OVERRUNS``
     - RO
     - 0
     - sample strobes dropped by the spacing check

Status bits (``STATUS``, ``IRQ_ENABLE``):

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - record
     - unread records reach ``COAL_THRESHOLD`` or have waited ``COAL_TIMEOUT`` cycles
   * - 1
     - ring error
     - an AXI write response was SLVERR or DECERR
   * - 2
     - ring drop
     - a record was dropped by the ring
   * - 3
     - command error
     - a command was rejected
   * - 4
     - overrun
     - a sample strobe was dropped
   * - 5
     - TIC
     - a TIC sample occurred
   * - 6
     - mark
     - a time-mark edge was captured
   * - 7
     - acquisition done
     - a search finished or was aborted
   * - 8
     - AGC
     - a histogram window completed
   * - 9
     - TIC skipped
     - a TIC was skipped because the previous set was still being written
   * - 10
     - dump lost
     - a dump record was overwritten before it was written to the ring

``irq_o`` is the OR of the status bits whose enable is set. It is registered, so it follows a status
change by one cycle. A status event and a write-one-to-clear of the same bit in the same cycle leave
the bit set.

The coalescing timer counts cycles while there are unread records. It restarts when ``RING_RD`` is
written and when the unread count becomes zero. The unread count follows a ``RING_RD`` write two
cycles later, so neither condition sets the record bit in the cycle of that write and the two cycles
after it. The record bit sets when the unread count
(``RING_WR`` - ``RING_RD`` modulo ``RING_SIZE``) reaches a nonzero ``COAL_THRESHOLD``, or when the
timer reaches a nonzero ``COAL_TIMEOUT``, whichever comes first. While either condition holds, the bit
sets again after it is cleared.

Channel staging registers
~~~~~~~~~~~~~~~~~~~~~~~~~

These registers are RW with reset value 0. They are read by the channel commands when the command is
executed and may be rewritten at any time afterwards.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - address
     - name
     - content
   * - 0x100
     - ``CH_SIG``
     - [1:0] signal (0 C/A, 1 L2C, 2 L5), [3:2] band (0 L1, 1 L2, 2 L5), [4] dump records enable
   * - 0x104
     - ``CH_CODE0``
     - [26:0] G1, CM or XA initial state
   * - 0x108
     - ``CH_CODE1``
     - [26:0] G2, CL or XBI initial state
   * - 0x10C
     - ``CH_CODE2``
     - [12:0] XBQ initial state
   * - 0x110
     - ``CH_CODE_LEN``
     - [19:0] code length in chips (C/A 1023, L2C CL 767250, L5 10230)
   * - 0x114
     - ``CH_SHORT_LEN``
     - [19:0] L2C CM length (10230), L5 XA short-cycle point (8190)
   * - 0x118
     - ``CH_NH_DATA``
     - [19:0] data secondary code
   * - 0x11C
     - ``CH_NH_PILOT``
     - [19:0] pilot secondary code
   * - 0x120
     - ``CH_HALF_SPACING``
     - half the early-late spacing as a fraction of a chip, 2\ :sup:`-32` units
   * - 0x124
     - ``CH_CARR_FCW``
     - carrier FCW, signed, 2\ :sup:`-32` cycle per sample (OPEN and STEER)
   * - 0x128
     - ``CH_CODE_FCW``
     - code FCW, 2\ :sup:`-32` chip per sample (OPEN and STEER)
   * - 0x12C
     - ``CH_SLEW_CHIPS``
     - signed whole chips of slew (STEER)
   * - 0x130
     - ``CH_SLEW_FRAC``
     - slew fraction, 2\ :sup:`-32` chip (STEER)
   * - 0x134
     - ``CH_COH``
     - [2:0] coherent length code (0 to 5 for 1, 2, 4, 5, 10, 20 epochs), [3] coherent length valid, [8:4] secondary index, [9] secondary index valid (STEER)
   * - 0x140
     - ``LOOP_CTRL``
     - loop control (LOOPS), see :doc:`loops`
   * - 0x144 .. 0x160
     - ``LOOP_COEF0`` .. ``LOOP_COEF7``
     - loop coefficients (LOOPS), see :doc:`loops`

A slew of -0.25 chip is written as ``SLEW_CHIPS`` = -1 and ``SLEW_FRAC`` = 0xC0000000.

TIC and PPS registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - address
     - name
     - access
     - content
   * - 0x080
     - ``TIC_PERIOD``
     - RW
     - samples between TICs (0 = single TIC)
   * - 0x084, 0x088
     - ``TIC_START_LO``, ``TIC_START_HI``
     - RW
     - receiver time of the first TIC
   * - 0x08C
     - ``PPS_OFFSET``
     - RW
     - PPS offset from the TIC, whole samples
   * - 0x090
     - ``PPS_OFFSET_FRAC``
     - RW
     - [15:0] PPS offset fraction, 2\ :sup:`-16` sample
   * - 0x094
     - ``PPS_WIDTH``
     - RW
     - PPS high time in cycles (0 is taken as 1)
   * - 0x098
     - ``PPS_TICS``
     - RW
     - [15:0] TICs per PPS period (0 = no PPS)
   * - 0x09C
     - ``TIC_COUNT``
     - RO
     - TIC samples since reset, skipped ones included
   * - 0x0A0
     - ``TIC_SKIPPED``
     - RO
     - TICs skipped since reset
   * - 0x0A4
     - ``MARK_COUNT``
     - RO
     - time-mark edges since reset
   * - 0x0A8
     - ``MARK_OVERRUN``
     - RO
     - time marks lost since reset

The TIC staging registers are read when the TIC command executes.

Acquisition registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - address
     - name
     - access
     - content
   * - 0x0C0
     - ``ACQ_CFG``
     - RW
     - [1:0] band, [5:2] requantization shift, [7:6] coherent length (0 1 ms, 1 2 ms, 2 4 ms), [10:8] non-coherent count, [11] capture a new snapshot
   * - 0x0C4
     - ``ACQ_G2``
     - RW
     - [9:0] G2 initial state
   * - 0x0C8
     - ``ACQ_DOPP_START``
     - RW
     - first bin carrier FCW, signed, 2\ :sup:`-32` cycle per 4 Msps sample
   * - 0x0CC
     - ``ACQ_DOPP_STEP``
     - RW
     - bin step FCW, signed
   * - 0x0D0
     - ``ACQ_DOPP_COUNT``
     - RW
     - [6:0] Doppler bins (1 to 127)
   * - 0x0D4
     - ``ACQ_STATUS``
     - RO
     - [0] busy, [1] capturing, [2] snapshot valid. Busy reads as set from the second cycle after the
       cycle in which the ACQ command completes
   * - 0x0D8, 0x0DC
     - ``ACQ_CAP_LO``, ``ACQ_CAP_HI``
     - RO
     - receiver time of the first captured sample (reading LO latches HI)
   * - 0x0E0
     - ``ACQ_CYCLES``
     - RO
     - cycles of the last search, from its first pass to its last record accepted

The search is described in :doc:`acquisition`.

AGC registers
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 56

   * - address
     - name
     - access
     - content
   * - 0x200
     - ``AGC_WINDOW``
     - RW
     - samples per histogram window (0 stops the histograms)
   * - 0x204
     - ``AGC_STATUS``
     - RO
     - windows completed since reset
   * - 0x300 + 0x80·band + 0x40·q + 4·bin
     - ``AGC_HIST``
     - RO
     - count of the last completed window for band 0 to 2, component I (q = 0) or Q (q = 1), bin 0 to 15

A histogram bin is the 4-bit sample value taken as unsigned, so -8 counts in bin 8. At the end of every
window the counts are copied to the readout bank in one cycle, so a read always returns one whole
window. Reading a bin in the cycle of the copy returns the old window. A new window length applies
from the next window. Writing 0 abandons the current window and the readout keeps the last whole one.
After a nonzero length is written while the histograms are stopped, the first window starts with the
first sample whose strobe comes in the cycle in which the write completes or later.

Channel status window
~~~~~~~~~~~~~~~~~~~~~

Channel *ch* has 64 bytes of read-only registers at 0x1000 + 0x40·\ *ch*. A read returns the state
that the channel held in the cycle of the access's setup phase.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - offset
     - name
     - content
   * - 0x00
     - ``STATE``
     - [0] open, [1] loop mode, [2] update pending, [3] slewing, [4] restart in progress (an OPEN or CLOSE that no visit has seen yet), [15:8] generation
   * - 0x04
     - ``EPOCH``
     - epoch count of the last visit
   * - 0x08
     - ``APPLIED_EPOCH``
     - epoch count at which the last update was applied
   * - 0x0C
     - ``REPLACED``
     - [15:0] host posts replaced before they were applied, modulo 2\ :sup:`16`
   * - 0x10, 0x14
     - ``START_LO``, ``START_HI``
     - receiver time of the start sample
   * - 0x18
     - ``SLEW_LEFT``
     - outstanding whole-chip slew *W*, signed
   * - 0x1C
     - ``LOOP_STATUS``
     - [15:0] C/N0 in dB-Hz with 8 fractional bits, [16] phase lock, [17] code lock, [18] bit sync, [19] secondary sync, [20] FLL on, [25:21] bit phase, [26] pilot inverted
   * - 0x20
     - ``CARR_FCW``
     - carrier FCW in effect
   * - 0x24
     - ``CODE_FCW``
     - code FCW in effect
   * - 0x28
     - ``LOST``
     - [15:0] dump records of this channel overwritten before they reached the ring, modulo 2\ :sup:`16`

A read of a window beyond channel 35, or of offsets 0x2C to 0x3C of any window, completes with
``pslverr_o`` set and reads as zero. In a build at reduced size (``NumEngines`` below 4) the windows
of the channels that the build leaves out read as zero without an error.

The engines and the loops answer a status read one cycle after the channel and word are selected
(``ChanStatusLatency`` and ``LoopStatusLatency`` in ``cph_pkg``), so every word of the window
returns the state as it stood in the setup cycle of the read, with no wait state.

Commands
--------

A write to ``CMD`` executes a command. Every command except a rejected one completes with
``pslverr_o`` low. A rejected command has no effect, completes with ``pslverr_o`` high, records its
error in ``CMD_ERR`` and sets the command-error status bit. The command is checked against the state in
its setup cycle, including the effect of a command written just before it. When a command breaks
several rules, the lowest error code is reported.

.. list-table::
   :header-rows: 1
   :widths: 8 12 80

   * - opcode
     - command
     - effect
   * - 1
     - OPEN
     - loads and restarts the channel from the channel staging registers
   * - 2
     - CLOSE
     - stops the channel
   * - 3
     - STEER
     - posts an update from ``CH_CARR_FCW``, ``CH_CODE_FCW``, ``CH_SLEW_*`` and ``CH_COH``
   * - 4
     - LOOPS
     - with [16] set, loads the loop registers and enters loop mode. With [16] clear, leaves loop mode
   * - 5
     - TIC
     - with [16] set, arms the TIC schedule and the PPS from their registers. With [16] clear, stops the schedule
   * - 6
     - ACQ
     - starts a search from the acquisition registers
   * - 7
     - ACQ_ABORT
     - stops a running search

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - code
     - error
     - cause
   * - 1
     - opcode
     - opcode 0 or above 7
   * - 2
     - channel
     - channel beyond the build's channel count (channel commands only)
   * - 3
     - closed
     - STEER or LOOPS on a closed channel
   * - 4
     - loop mode
     - STEER on a channel in loop mode
   * - 5
     - build
     - a signal, the loops or the acquisition left out of the build
   * - 6
     - busy
     - ACQ while a search or capture runs
   * - 7
     - argument
     - signal or band above 2, coherent length code above 5 or secondary index above 19 (each checked only when its valid bit is set), half spacing outside 0x0CCCCCCD to 0x80000000, ACQ without a snapshot and without capture, ACQ with no Doppler bins or with a coherent and non-coherent length over 4 ms

Records
-------

Records are 64 bytes, written as one aligned INCR8 burst of eight 64-bit beats with beat 0 at the
lowest address. Beat 0 is the header.

.. list-table::
   :header-rows: 1

   * - bits of beat 0
     - field
   * - 3:0
     - type: 1 dump, 2 measurement, 3 acquisition, 4 time mark
   * - 9:4
     - channel (0 for acquisition and time-mark records)
   * - 15:10
     - flags, by type
   * - 31:16
     - sequence: records written with OKAY since the ring was enabled, modulo 2\ :sup:`16`
   * - 63:32
     - type-specific word

.. list-table::
   :header-rows: 1
   :widths: 12 16 12 12 12 12 12 12

   * - type
     - beat 0 word
     - beat 1
     - beat 2
     - beat 3
     - beat 4
     - beat 5
     - beat 6, 7
   * - dump
     - epoch count of the epoch sample
     - receiver time of the epoch sample
     - data E
     - data P
     - data L
     - pilot E
     - pilot P, pilot L
   * - measurement
     - epoch count
     - receiver time of the TIC sample
     - [51:32] chip, [31:0] chip fraction
     - [63:32] Φ cycles, [31:0] Φ phase
     - [63:32] code FCW, [31:0] carrier FCW
     - [31:0] loop status as in ``LOOP_STATUS``
     - beat 6 [31:0] TIC index, beat 7 zero
   * - time mark (TIC)
     - TIC index
     - receiver time of the TIC sample
     - [40] PPS, [39:32] records in the set including this one, [31:0] PPS residual
     - [35:0] capture mask
     - TICs skipped
     - zero
     - zero
   * - time mark (edge)
     - mark index
     - receiver time of the sample
     - [7:0] cycles after its strobe
     - marks lost
     - zero
     - zero
     - zero
   * - acquisition
     - [15:0] bin index, [31:16] bins in the search
     - receiver time of the snapshot start
     - [47:32] peak code bin, [31:0] peak
     - [47:32] second code bin, [31:0] second peak
     - [63:32] bin carrier FCW, [31:0] mean of all cells
     - [9:0] G2 initial state
     - zero

Sums are written as [63:32] Q and [31:0] I. The loop status of a measurement record (beat 5 and
flags 12 to 14) is read while the set is being written, after the TIC sample and before the record
is offered to the ring, so it can be newer than the snapshot values of the same record. Flags by
type:

.. list-table::
   :header-rows: 1

   * - type
     - flag bits
   * - dump
     - [10] update applied at this epoch, [11] that update came from the loops, [12] a slew was outstanding during the interval, [13] first dump after OPEN, [14] the previous dump record of this channel was lost
   * - measurement
     - [10] slewing, [11] loop mode, [12] phase lock, [13] code lock, [14] bit or secondary sync
   * - time mark
     - [10] TIC (1) or input edge (0), [11] this TIC placed a PPS edge
   * - acquisition
     - [10] last bin of the search, [11] search aborted

The mailbox
~~~~~~~~~~~

Each channel has one mailbox entry. A dump writes the entry and sets its record flag when record
enable is set. A dump of a channel that was in loop mode at the first stage of the dump's visit
queues the channel for the loops and sets its loop flag, unless the flag is set already. The loop
flag stays set until the loops take the entry, whatever dumps land in between (host dumps after a
LOOPS clear included), so a channel waits in the loops' queue at most once and the loops read its
newest dump. The entry carries the generation and the loop mode seen at that stage. The entries of an engine are held
in a register file with one write port, one read port and ten rows, one for each slot and a spare.
An entry holds what its two readers need: the epoch count, the flags, the receiver time, the FCWs in
effect from the epoch sample, the generation, the alignment and the six sums. The alignment is read by
the loops only. It holds the epoch count modulo 20 and the secondary index of the dump epoch sample as
they stood before any update applied there, and the coherent length and the number of epochs of the
dumped interval. The count modulo 20 runs on across the wrap of the 32-bit epoch count, so after *w*
wraps it is (``EPOCH`` + 16 *w*) mod 20.

The record writer reads a dump record one beat per cycle, with beat 0 in the cycle in which it
accepts the record, and the record counts as taken from that first read. A dump of the same channel
that lands in the cycle of the first read or during the read is written into the spare row, and the
row being read becomes the spare once the record is taken, so a later dump can never mix into a
record. Such a dump is not a loss, and its record flag stays set after the take. If the record flag
is still set when the channel dumps again and no read of the record has begun, the older record is
lost, the new dump record carries the ``lost`` flag, and ``LOST`` and the dump-lost status bit count
it. A record that the ring drops is taken without a read. The loops still receive the new dump.

The two readers share the read port instead of keeping two copies of the sums. A record beat read
is registered before it reaches the register file, so its beat returns two cycles after the read and
the port is known to be busy one cycle ahead. The loops read the whole entry only in a cycle in which
no record read holds the port of any engine, and capture it one cycle after their read. A record holds
the port for eight cycles. While a loop flag is set, the record writer starts no dump record in a
cycle in which the port is busy, so a loop read waits at most eight cycles for the port under any
record load.

The ring
~~~~~~~~

Record *k* of the ring is written at ``RING_BASE`` + 64\ *k*. The writer keeps an issue pointer ahead of
the write index and several bursts outstanding on one AXI ID, so the responses return in order. The
write index advances on each OKAY response, except that it passes a TIC set only on the OKAY of the
set's last record, so firmware sees a set whole or not at all. Firmware consumes records between
``RING_RD`` and ``RING_WR`` and then writes ``RING_RD``.

Records are offered in this priority: the TIC set, then time-mark records, then acquisition records,
then dump records, which are served round robin over the engines and lowest slot first within an engine.
The writer keeps up to two records that it has taken (one being written and the next), and the priority
orders the records still waiting.
A record that finds the ring full, disabled or stopped is dropped and counted by type. A TIC set is
checked for room at its first record and is dropped whole if it does not fit.

The room is taken from ``RING_RD`` as it was two cycles earlier, because the free count is computed in
two register stages. A record that does not fit waits up to two cycles after a ``RING_RD`` write for
the new value before it is dropped. Writes during that wait do not extend it, so records keep moving
when firmware writes ``RING_RD`` in every APB access. While the ring is enabled, firmware moves
``RING_RD`` only towards ``RING_WR``. A value behind the previous one can let a record overwrite a
slot that firmware has just declared unread.

An SLVERR or DECERR response stops the issue of new bursts. The outstanding responses are drained.
The failing record and every record issued after it are counted as dropped by type, the rest of a TIC
set in progress is dropped, and the issue pointer returns to the write index. Records of that set that
landed before the error are never made visible and are not counted. Records offered while the writer
drains are held until the ring is stopped and then dropped. The ring stays stopped,
with the ring-error status bit set, until firmware clears that bit and writes ``CTRL`` bit 0 to 1
again (after a 0 or directly).

Every SLVERR or DECERR response sets the ring-error bit, including the responses drained after the
first, so the bit can set again after firmware has cleared it. The restart waits until no burst is
outstanding, and an error response in that time cancels it and leaves the ring stopped. The restart
sets ``RING_WR``, ``RING_RD``, the unread count, the issue pointer and the sequence number to 0 and
clears the drop counters. A ``RING_RD`` write between the ``CTRL`` write and the restart is
overwritten. With no burst outstanding the restart follows the ``CTRL`` write by one cycle.

Bursts issued before ``CTRL`` is cleared complete, and their OKAY responses advance ``RING_WR``. A TIC
set cut by ``CTRL`` = 0 is never made visible. Its records taken before the disable are written and
not counted, and the rest are dropped and counted as they are offered, which can be after the restart
when ``CTRL`` = 1 follows at once.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - requests in the same cycle
     - outcome
   * - a STEER reaching the slot state (end of cycle *W*\ +1) and the first stage of the slot's epoch visit in cycle *W*\ +1
     - the visit does not see the post. The post stays pending for the next dump epoch
   * - a new post and the clear of an applied post on the same channel
     - the new post stays pending
   * - a host post and a pending loop post
     - the host post replaces the loop post
   * - a loop post and a pending host post
     - the loop post is dropped
   * - OPEN or CLOSE and an in-flight visit of the same slot
     - the in-flight visit is discarded. The next visit that sees the command restarts or stops the slot
   * - a dump and the record writer's first beat read of the same mailbox entry
     - the record gets the old entry and the dump writes the new entry into the spare row with its flag set
   * - a dump and a later beat read of the same record
     - as for the first read. The flag stays set after the take
   * - a dump and the loops' read of the same mailbox entry
     - the loops get the old entry and the new dump queues the channel for the loops again
   * - a record beat read and a loop read of one entry
     - both get the same entry. The loop read uses the port in that cycle and the record read, which is registered, in the next
   * - a TIC sample while the previous set is still in the record path
     - the TIC is skipped and counted, the PPS is still placed
   * - OPEN or CLOSE while a TIC set is being written
     - the set is taken from the capture mask, which was frozen after the TIC sample's last slot
   * - a read of the channel status window and a visit's write-back of that channel
     - the read returns the state before the write-back
   * - a status event and a write-one-to-clear of that bit
     - the bit stays set
   * - a ``LOOP_STATUS`` read whose setup cycle is the cycle in which the loops update that channel's status
     - the read returns the status before the update
   * - a write of ``RING_RD`` and the coalescing timer expiring
     - the timer restarts and the record bit is not set in that cycle by the timer
   * - a write of ``RING_RD`` and the ring restart
     - ``RING_RD`` is set to 0
   * - an SLVERR or DECERR response and the ``CTRL`` write that enables the ring
     - the ring stays stopped with the ring-error bit set
   * - an ACQ command and a running search
     - the command is rejected with the busy error
   * - a TIC command and a TIC sample
     - the schedule is rearmed. The sample's TIC flag was decided before the command reached the schedule
