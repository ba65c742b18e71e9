Acquisition engine
==================

``cph_acq`` searches one L1 C/A code over a grid of Doppler bins and 4000 code bins. It first
captures 4 ms of one band into a snapshot memory at 4 Msps. The search then plays the snapshot once
per pass through 256 code-parallel correlators that share one carrier-wiped sample per cycle. Each
coherent sum is squared and added into a non-coherent cell, and at the end of every Doppler bin a
tracker reports the peak, the second peak and the mean of the 4000 cells in one acquisition record.
A snapshot can be searched again with another G2 state or another Doppler grid without a new
capture.

Capture
-------

Capture starts with the first sample on the sample bus after the cycle in which ``start_i`` is
accepted. The engine adds ten consecutive 40 Msps samples of the selected band, separately for I and
Q, so decimated sample *m* is the sum of raw samples 10\ *m* to 10\ *m* + 9 counted from the
capture start. Each sum (range -80 to 70) is shifted right arithmetically by the requantization
shift and saturated to a 4-bit two's complement value from -8 to 7. The receiver time of the first
captured sample is the capture start time reported in the status and in every record.

The snapshot holds 16,000 decimated samples. Four samples are packed into one 32-bit word
(sample 4\ *k* + *j* in bits 8\ *j* + 7 to 8\ *j*, I in the upper nibble), so the snapshot takes 4000
words in two single-port macros of 2048 words (``cph_ram_sp``, mapped to ``fakeram7_2048x39`` on
ASAP7). The snapshot is marked valid when its last word is written and invalid as soon as a new
capture starts. Band and shift act only at capture time.

Search
------

Replica
~~~~~~~

The replica is the C/A code of the programmed G2 initial state with G1 all ones, following the LFSR
conventions of the tracking channels. It is sampled exactly 4000 times per code period, replica
sample *k* (0 to 3999) taking chip floor(\ *k* · 1023 / 4000). The generator keeps the remainder
*k* · 1023 mod 4000 in an accumulator that adds 1023 per sample and subtracts 4000 once when it
overflows, which also steps the LFSRs. It reloads its initial state after sample 3999, so the replica
is periodic in the snapshot and every correlation is circular.

Code bin *b* is the replica delayed by *b* samples against the snapshot start. For snapshot sample
*n* the correlator of bin *b* uses replica sample (*n* - *b*) mod 4000, with code bit 1 taken as -1.

Passes
~~~~~~

A pass covers 256 consecutive code bins at one Doppler bin. Pass *p* of a Doppler bin covers bins
256\ *p* to 256\ *p* + 255, so 16 passes cover the 4000 bins and the last pass uses only its first
160 correlators. Doppler bin *d* (0 to ``dopp_count`` - 1) uses the carrier FCW
``dopp_start`` + *d* · ``dopp_step`` (modulo 2\ :sup:`32`), in units of 2\ :sup:`-32` cycle per
4 Msps sample.

A pass streams *L* = 4000 · 2\ :sup:`coh` · *N* snapshot samples from the start of the snapshot, one
per cycle, where 2\ :sup:`coh` ms is the coherent length and *N* the non-coherent count. The carrier
phase of sample *n* is *n* · FCW modulo 2\ :sup:`32`. It restarts at zero with every pass. The sector
in bits 31 to 29 of the phase selects cos and sin from the tracking table, and the wiped sample is
``Im = I*cos + Q*sin`` and ``Qm = Q*cos - I*sin`` (at most 24 in magnitude).

The replica reaches the correlators through a 256-stage delay line. A second generator fills a
shadow line for the next pass while the current pass streams, so the shadow is copied into the
delay line with the first sample of the next pass and no cycle is lost between passes. The shadow
generator seeks its start position by stepping once per cycle, which takes at most 4001 cycles.
Only the first pass of a search waits for it, and when the search follows a capture the seek runs
during the capture.

Coherent and non-coherent sums
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each correlator keeps a 20-bit complex coherent sum. At the end of every coherent interval the 256
sums are copied to a dump bank in one cycle and the next interval starts from zero in the same
cycle. The dump bank is drained through one magnitude pipeline, one correlator every other cycle,
which gives

   mag = (I\ :sup:`2` + Q\ :sup:`2`) >> 6

truncated to 32 bits. The non-coherent cell of the bin is the sum of the *N* values of mag in the
pass and never exceeds 32 bits for a legal setting. The 256 cells of a pass are kept in a single-port
memory of 256 words and updated by read, add and write on alternate cycles. On the last interval of a
pass the cell goes straight to the tracker in code-bin order instead of being written back.

Peak tracking
~~~~~~~~~~~~~

The tracker receives the 4000 cells of a Doppler bin, 256 per pass, and drops the bins 4000 to 4095
of the last pass. It keeps the ten largest cells seen so far in a sorted list, inserting one cell per
cycle. A tie places the new cell behind the equal ones, and because the cells arrive in ascending
bin order a tie always goes to the lower bin. At the end of the bin:

* the peak is the head of the list,
* the second peak is the first list entry whose circular distance from the peak bin,
  min(\|\ *b* - *p*\ \|, 4000 - \|\ *b* - *p*\ \|), is greater than four,
* the mean is floor(sum of the 4000 cells / 4000), formed by a serial divider in 44 cycles.

The exclusion window hides at most nine cells, so the best cell outside it is always among the top
ten. The result is exact for any values and any order of arrival, reads every cell once and needs no
second pass.

Records
-------

One acquisition record (type 3, channel 0) is offered for every Doppler bin, in bin order. The
record writer reads it beat by beat (``rec_rd_i``, ``rec_beat_o``) and takes it with
``rec_ready_i``. A beat returns two cycles after its read and is taken from the record in the
cycle of the read, because the next record can replace this one at the edge that ends the cycle of
ready. Each record is a set of one (``first`` and ``last`` set, ``count`` 1). The record writer
fills in the sequence number.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - beat
     - content
   * - 0
     - header, type 3, flag [10] last bin of the search, word [15:0] Doppler bin index, [31:16] bins in the search
   * - 1
     - receiver time of the capture start
   * - 2
     - [47:32] peak code bin, [31:0] peak
   * - 3
     - [47:32] second peak code bin, [31:0] second peak
   * - 4
     - [63:32] carrier FCW of the bin, [31:0] mean of all cells
   * - 5
     - [9:0] G2 initial state
   * - 6, 7
     - zero

The abort flag (header bit 11) is never set by this engine because an aborted search emits no
further record.

Registers
---------

The search settings are staged in the engine's own registers (``cph_acq_regs``), which the host
writes and reads over the unit register bus. The engine copies them in the cycle of the ACQ start
pulse, so later register writes do not disturb a running search.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - register
     - ``acq_cfg_t`` field
     - use in the engine
   * - ``ACQ_CFG`` [1:0]
     - ``band``
     - band to capture (0 L1, 1 L2, 2 L5)
   * - ``ACQ_CFG`` [5:2]
     - ``shift``
     - requantization shift, 0 to 15
   * - ``ACQ_CFG`` [7:6]
     - ``coh``
     - coherent length 1, 2 or 4 ms (0, 1, 2)
   * - ``ACQ_CFG`` [10:8]
     - ``ncoh``
     - non-coherent count *N*, with 2\ :sup:`coh` · *N* at most 4
   * - ``ACQ_CFG`` [11]
     - ``capture``
     - capture a new snapshot before the search (0 searches the last snapshot)
   * - ``ACQ_G2``
     - ``g2_init``
     - G2 initial state, bit *k* - 1 is stage *k*
   * - ``ACQ_DOPP_START``
     - ``dopp_start``
     - carrier FCW of Doppler bin 0
   * - ``ACQ_DOPP_STEP``
     - ``dopp_step``
     - FCW step between Doppler bins
   * - ``ACQ_DOPP_COUNT``
     - ``dopp_count``
     - number of Doppler bins, 1 to 127

``acq_status_t`` is reported as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - register
     - ``acq_status_t`` field
     - meaning
   * - ``ACQ_STATUS`` [0]
     - ``busy``
     - set from the accepted start until the last record is taken or an abort has finished
   * - ``ACQ_STATUS`` [1]
     - ``capturing``
     - the snapshot is being written
   * - ``ACQ_STATUS`` [2]
     - ``snapshot_valid``
     - a complete snapshot is held
   * - ``ACQ_CAP_LO``, ``ACQ_CAP_HI``
     - ``capture_start``
     - receiver time of the first captured sample, zero after reset
   * - ``ACQ_CYCLES``
     - ``search_cycles``
     - cycles from the first sample of the first pass to the cycle in which the last record is accepted, counted while the search runs and held afterwards. A record is accepted at its first beat read, or at its ready when the ring drops it

``done_o`` pulses for one cycle when ``busy`` falls, after a complete search and after an abort.

Timing
------

Capture takes 160,000 samples of the bus, 1.44 M cycles at nine cycles per sample. Every pass takes
*L* cycles and passes follow each other without a gap, so a search of *D* Doppler bins takes

   ``search_cycles`` = 16 · *D* · *L* + 380

when records are accepted at once. The 380 cycles are the drain of the last pass up to bin 3999, the
magnitude and tracker pipelines, the divider and the record. The full search of 21 Doppler bins with
1 ms coherent length and four non-coherent sums (*L* = 16,000) takes 5,376,380 cycles, under the
limit of 5.5 M. With ``capture`` = 0 the first pass starts up to 4001 cycles after the command while
the replica is positioned, and these cycles are not counted.

A record that is not taken holds the engine back at the last pass of the following Doppler bin. That
pass starts only when the record slot is empty, so a record is never overwritten and no result is
lost. The stall is counted in ``search_cycles``.

Special cases
-------------

An abort (``abort_i``) stops the capture or the search in the next cycle. The sample pipeline, the
drain, the non-coherent update and the tracker are cleared, and no further record is offered. A
record already offered when the abort arrives stays offered until it is taken, as the
valid-ready handshake requires. An aborted capture leaves no valid snapshot.

``start_i`` is ignored while the engine is busy, and also when ``capture`` is 0 and no valid
snapshot is held. The host rejects both cases before they reach the engine, as it rejects band 3,
zero Doppler bins and a coherent and non-coherent length over 4 ms. If such settings reach the engine
anyway, band 3 is read as L1, ``coh`` 3 as 4 ms, ``ncoh`` 0 as 1, a count over the 4 ms limit as the
largest legal count and ``dopp_count`` 0 as one bin.

A reset clears the status, the snapshot valid flag and any record in progress. The snapshot memory
itself is not cleared.

Verification
------------

The unit testbench in ``dv/unit/acq`` compares every record bit for bit with a NumPy model written
from this description (decimation, requantization, replica, correlation, magnitude, non-coherent sum
and tracker). The model forms the circular correlations by FFT and rounds them, which is exact for
these integer sums. Test signals are synthesized at 40 Msps with 4-bit quantization, noise of 2 LSB
rms per component and a requantization shift of 1.

A detection is correct when the strongest record's peak lies within one code bin of the true code
delay and within one Doppler bin of the true Doppler. The true code bin of a signal delayed by
τ raw samples from the capture start is (τ - 4.5) / 10 modulo 4000, because the boxcar centres each
decimated sample 4.5 raw samples after its first sample. Because a full search takes about
5.4 M cycles in RTL, the detection rate is measured on the bit-exact model. The RTL then searches
the eight seeds with the smallest margin in the model run (misses first, then the smallest ratio of
the largest cell within one code and one Doppler bin of the truth to the largest cell further
away), on the same samples and over three Doppler bins around the truth, and must match the model
bit-exact in every record.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - result
   * - ``test_tracker``
     - cells 9, 10, 11 at bins 7, 10, 12 give the second peak 9 at bin 7. Exclusion across the wrap at both ends, ties and random arrival order match the model
   * - ``test_configs``
     - capture on L2 with other data on L1 and L5, searches on the old snapshot with 1, 2 and 4 ms coherent length, clamped settings, another G2 state and a record held for 100,000 cycles, all bit-exact
   * - ``test_abort_and_reset``
     - abort during capture and during a search, reset during capture, a start in the first cycle after reset, and a search of the held snapshot at 2 ms coherent length in 128,380 cycles
   * - ``test_full_search``
     - 21 × 4000 bins at 42 dB-Hz in 5,376,380 cycles, bit-exact and detected
   * - ``test_detection_rate``
     - 200 of 200 seeded 42 dB-Hz cases detected on the model (1 ms coherent, four non-coherent sums, 500 Hz bins), and the eight smallest-margin seeds (0.55 to 0.96 dB) bit-exact in RTL and detected
