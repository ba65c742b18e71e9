Verification plan
=================

Every unit is verified by its own cocotb testbench under ``dv/unit/<unit>`` and the whole block by
the top-level testbench under ``dv/top``, whose closed-loop tracking tests sit in ``dv/track``. All of them run on Verilator with ``--assert``, use fixed
seeds and check the design against a model or an independent implementation written from
:doc:`interface`. The concurrent assertions inside the RTL (``CPH_ASSERT``) check the handshakes,
FIFOs and invariants of each module in every test.

The top-level benches are built from two shared pieces in ``dv/lib``. ``cph_tb_player`` plays
samples from a memory file, either at a fixed spacing with an optional extra strobe or with a gap
stored in each word. ``cph_tb_engine`` holds ``cph_top`` with the timed APB write, the time-mark
pulse and the monitors of its outputs. ``tb_top`` (also built against the gate-level netlist in
Icarus), ``tb_aj`` and ``tb_system`` instantiate them. ``tb_top`` and ``tb_system`` take their
ports, cycle counter and engine instance from the includes ``cph_tb_ports.svh`` and
``cph_tb_body.svh``, and the Python bench of the engine
(``dv/lib/cph_bench.py``) drives ``tb_top`` and ``tb_system`` alike.

A bench must end a hang with an error. Every wait of a bench helper for a handshake, an access or
the end of a playback has its own cycle limit, and every test fails once it runs past the watchdog
of its bench, 20,000,000 cycles in the engine's bench and 2,000,000 cycles in that of the anti-jam
block.

A test check shows that the outcome was right when a case occurred. A cover point shows that the
case did occur. Cover points are ``CPH_COVER`` properties placed with the other assertions of the
module that owns the signals, and they take the naming style of that module's assertions. They are
counted by ``make coverage``, which merges the Verilator coverage that every test folder collects
during its ``make test`` run. The target requires every cover point in ``rtl/`` to be hit at least
once, besides 90% line and branch coverage. A cover point that is never hit is a gap in the tests.
It is closed by a test, never by removing the cover point.

Tests are named ``folder::test``, where the folder is ``dv/unit/<folder>``, ``top`` for ``dv/top``
or ``track`` for ``dv/track``. ``corr::holdoff``, ``code::continuity`` and ``host::ring`` are the
random-stimulus runs of the properties of ``formal/corr``, ``formal/code`` and ``formal/ring``, built
by the correlator, code and host folders.

Channel, loop, TIC and acquisition settings are staged in register blocks inside their units
(``cph_corr_regs``, ``cph_loop_regs``, ``cph_meas_regs`` and ``cph_acq_regs``), which the host
writes over a narrow register bus. The correlator, loop, measurement and acquisition benches need a
new command or configuration in any cycle, which that bus cannot deliver, so they force the output
of the unit's register block from the testbench and read the status structures by hierarchical
reference. The host bench instantiates the four register blocks and checks the configuration they
present with each command and every readback, and the top-level tests cover the whole path.

Proofs
------

``make formal`` runs three SymbiYosys jobs. Each has a bounded or unbounded proof, a cover task, and
its properties also run as concurrent assertions in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - job
     - properties
     - result
   * - ``formal/code``
     - Chip continuity of a watched slot of the universal generator against a reference generator,
       across slot switching, slews and short cycles. Two helper invariants tie the slot registers to
       the reference.
     - bounded at depth 20 with short codes, and unbounded by k-induction at depth 4 (smtbmc with
       yices) for every code length up to 2^20 - 1 chips, with the secondary codes at zero
   * - ``formal/corr``
     - Update hold-off of the correlator engine: a post is applied only at a dump epoch of its own
       slot and generation, and a post that arrives during the apply survives. An applied STEER
       loads its own secondary index, and an applied loop post loads its offset (0 to 19) plus the
       epoch count modulo 20 of the epoch where it lands. Eight helper invariants keep the frame
       sequencer, the slots of the pipeline stages, slot flags, pending posts and their stored
       indices, and the epoch flags and counts in step with the reference.
     - bounded at depth 40, and unbounded by k-induction at depth 12 (smtbmc with yices), with a
       coherent length of one epoch and a stand-in code generator
   * - ``formal/ring``
     - The record arbiter and ring writer with one engine: every accepted record is written exactly
       once, in order, at the next ring slot (``RecordSlot``, ``RecordData``, ``BurstHasRecord``,
       ``WriteHasRecord``); ``RING_WR`` passes a record only after the OKAY of its own burst
       (``WrAfterOkay``, ``WrMovesOnOkay``); a TIC set becomes visible whole or not at all, also
       after an SLVERR inside it (``SetWhole``). While the memory keeps up (ready channels, each
       response within 8 cycles, ``RING_RD`` written in any APB access), an offered record is
       accepted or dropped after at most 29 cycles of waiting, not counting the eight cycles in
       which the record before it is read, and its burst address is on the bus within 4 cycles of
       acceptance (``DecideBound``, ``IssueBound``).
     - unbounded by k-induction (smtbmc with bitwuzla) at depth 4 at ring sizes 8 and 4 with
       sixteen helper invariants, and the bounds at depth 31 with those invariants assumed. The
       cover task reaches a three-record TIC set made visible and an SLVERR inside a set.

The record harness varies only the tag, type, channel, flags, sequence and beat-index fields of a
record, and resets only at the start. Its sources return each beat two cycles after its read, a
source that was not read returns the beat with its tag inverted, and a mailbox entry may change
until the first beat read of its record. Its firmware model clears ``RING_RD`` before it enables
the ring and writes the same value again until the first record of the new period.

Scenarios
---------

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - scenario
     - checked by
     - cover point (module)
   * - An update is applied at a dump epoch and reported in the dump record
     - ``corr::test_mixed_signals``, ``corr::test_steer_at_epoch_edge``, ``top::test_steer_at_epoch``
     - ``update_applied`` (``cph_corr_engine``)
   * - A STEER reaching the slot state in the cycle of the epoch visit's first stage misses that epoch
     - ``corr::test_steer_at_epoch_edge``
     - ``steer_misses_epoch`` (``cph_corr_engine``)
   * - A STEER posted in the cycle that clears an applied update stays pending
     - ``corr::holdoff``
     - ``steer_during_apply`` (``cph_corr_cmd``)
   * - A positive slew whose fraction carries into the whole-chip count
     - ``corr::test_steer_at_epoch_edge``, ``corr::test_mixed_signals``, ``top::test_slews_every_signal``
     - ``slew_ahead_carry`` (``cph_corr_nco``)
   * - A negative slew whose fraction carries into the whole-chip count
     - ``corr::test_mixed_signals``, ``top::test_slews_every_signal``
     - ``slew_behind_carry`` (``cph_corr_nco``)
   * - A positive slew steps on a visit without a natural carry
     - ``corr::test_slew_adds_to_outstanding``, ``corr::test_mixed_signals``
     - ``slew_extra_step`` (``cph_corr_nco``)
   * - A negative slew holds the code on a visit with a natural carry
     - ``corr::test_mixed_signals``, ``top::test_slews_every_signal``
     - ``slew_held_step`` (``cph_corr_nco``)
   * - L5 XA reloads at its short-cycle point inside the code period
     - ``code::test_all_modes_long``, ``top::test_slews_every_signal``
     - ``xa_short_cycle`` (``cph_code``)
   * - L2C CL reloads on an epoch at which CM also starts a new period
     - ``code::test_all_modes_long``, ``top::test_l2c_cl_wrap_on_cm_epoch``
     - ``cl_reload_on_epoch`` (``cph_code``)
   * - OPEN or CLOSE discards the visit of the slot that is in flight
     - ``corr::test_reopen_while_running``, ``corr::test_open_close_leave_loop_mode``, ``top::test_reopen_other_signal``
     - ``restart_discards_visit`` (``cph_corr_engine``)
   * - The record writer takes a mailbox entry in the cycle of its dump and gets the old entry
     - ``corr::test_take_racing_dump``
     - ``take_racing_dump`` (``cph_corr_mbox``)
   * - A dump finds the record flag still set, so the older dump record is lost
     - ``corr::test_take_racing_dump``
     - ``dump_record_lost`` (``cph_corr_mbox``)
   * - A dump lands while the record writer reads the same entry and goes to the spare row
     - ``corr::test_two_readers``
     - ``dump_during_read`` (``cph_corr_mbox``)
   * - The record writer and the loops start to read one mailbox entry in the same cycle
     - ``corr::test_two_readers``
     - ``readers_same_slot`` (``cph_corr_mbox``)
   * - A loop post of an old generation is dropped by the correlator
     - ``corr::test_loop_posts``
     - ``loop_post_stale`` (``cph_corr_cmd``)
   * - LOOPS reaches the slot state during a dump or TIC visit, which keeps the loop mode and generation of its first stage
     - ``corr::test_loops_near_visit``, ``top::test_loops_around_tic_visit``, ``top::test_loops_around_dump_visit``
     - ``loops_during_visit`` (``cph_corr_engine``)
   * - A loop channel dumps again before the loops took its previous dump, and gets one update from the newer dump
     - ``corr::test_loop_dump_skipped``, ``loop::test_skipped_dumps``, ``loop::test_skipped_long_dumps``, ``top::test_loops_one_fast_channel``, ``top::test_loops_eight_short_epochs``
     - ``loop_dump_skipped`` (``cph_corr_mbox``)
   * - A host dump lands while the channel's loop dump waits in the loops' FIFO, and LOOPS on again does not queue it twice
     - ``corr::test_loop_queued_once_across_loops_off_on``, ``top::test_loops_off_on_while_queued``, ``top::test_loop_commands_random``
     - ``loop_held_over_host_dump`` (``cph_corr_mbox``)
   * - A loop post with a secondary offset lands one or more dump epochs late, also over a pending post and in the cycles around a dump visit, and loads the index of its landing epoch
     - ``corr::test_loop_offset_lands_late``, ``corr::test_loop_offset_at_dump_visit``, ``corr::test_steer_index_after_loop_post``
     - ``loop_phase_applied`` (``cph_corr_engine``)
   * - The alignment of a loop entry over an OPEN restart, dumps that the loops skip and epoch counts past 65,536
     - ``corr::test_align_over_restart_and_skipped_dumps``, ``corr::test_align_past_16_bit_epochs``
     -
   * - The epochs of a dumped interval at every coherent length, after a length or index that lands off the new length's grid, and over an OPEN restart in the middle of an interval
     - ``corr::test_align_epochs_of_interval``
     -
   * - C/A bit sync while 24 loop channels hold the loops just behind the channel's dumps after each bit edge
     - ``top::test_sync_under_loop_load``
     - ``SyncPhaseReposted`` (``cph_loop_sync``)
   * - L5 NH20 sync while 27 loop channels hold the loops, so that the posts of the found secondary phase and of the long length land two epochs after their dumps, with every dump wiped with the signal's index from the landing on and the long dumps on index 0 of the length
     - ``top::test_l5_sync_under_loop_load``
     -
   * - C/A bit sync on twelve loop channels that track one signal with their dumps at the loops' take rate, and on fourteen that overload the loops, with the bit phase, the long dumps on the bit edges and no more updates than one per 90 cycles
     - ``top::test_sync_under_overload``
     -
   * - A loop read meets dump records read back to back and gets the mailbox port within eight cycles
     - ``corr::test_loop_reads_under_record_load``, ``top::test_loops_under_record_load``
     - ``record_held_for_loops`` (``cph_corr``)
   * - A dump whose generation changed during loop processing gives no post
     - ``loop::test_stale_generation``
     - ``LoopPostStale`` (``cph_loop``)
   * - The cycles from a take to its post and to the next take for a seed, an ordinary dump, a block end with and without the dB step, a discarded dump and a channel no longer in loop mode, and a burst of 36 block ends
     - ``loop::test_dump_cycles``
     -
   * - A TIC falls on an epoch sample and captures chip 0 with the new epoch count
     - ``top::test_tic_all_channels``, ``corr::test_reopen_while_running``
     - ``tic_on_epoch`` (``cph_corr_engine``)
   * - A TIC falls while the previous set is in the record path and is skipped
     - ``meas::skip_when_busy``
     - ``TicSkipped`` (``cph_meas``)
   * - A TIC begins a PPS period and places the edge
     - ``meas::pps_placement``, ``top::test_pps_offsets``
     - ``PpsPlaced`` (``cph_meas_sched``)
   * - A TIC command completes one to three cycles before a TIC strobe, and the old schedule keeps that TIC
     - ``meas::tic_command_before_strobe``, ``meas::tic_schedule``, ``meas::pps_placement``, ``top::test_tic_command_before_tic_sample``
     - ``OldScheduleTic`` (``cph_meas_sched``)
   * - A time-mark edge is captured with its sample and cycle
     - ``fe::time_mark_capture``, ``top::test_time_marks``
     - ``MarkCaptured`` (``cph_fe``)
   * - A time mark finds the mark queue full and is lost
     - ``meas::input_marks``, ``top::test_mark_queue_overrun``
     - ``MarkLost`` (``cph_meas_mark``)
   * - A strobe less than nine cycles after the last accepted one is dropped
     - ``fe::strobe_overrun``, ``top::test_strobe_overrun``
     - ``StrobeOverrun`` (``cph_fe``)
   * - A histogram window ends and its counts go to the readout bank
     - ``fe::window_boundaries``, ``fe::histograms_all_bands``
     - ``WindowEnd`` (``cph_fe_hist``)
   * - A record finds the ring full and is dropped
     - ``host::test_full_ring``, ``top::test_full_ring``
     - ``RingFullDrop`` (``cph_host_ring``)
   * - A TIC set does not fit at its first record and is dropped whole
     - ``host::test_tic_set_dropped_whole``
     - ``TicSetDropped`` (``cph_host_ring``)
   * - An AXI write response is SLVERR or DECERR and stops the ring
     - ``host::test_error_in_tic_set``, ``top::test_error_in_tic_set``
     - ``AxiErrorResponse`` (``cph_host_ring``)
   * - Responses still outstanding after the error are drained and counted as dropped
     - ``host::test_error_in_tic_set``, ``top::test_error_in_tic_set``
     - ``ErrorDrain`` (``cph_host_ring``)
   * - Firmware writes ``RING_RD`` in every APB access while dump, TIC and acquisition records flow
     - ``host::test_ring_rd_every_access``, ``top::test_ring_rd_every_access``, ``host::ring``
     -
   * - Enabling the ring sets ``RING_WR``, ``RING_RD`` and the unread count to 0
     - ``host::test_enable_clears_indices``
     -
   * - An error response drained after firmware cleared the ring-error bit sets it again and cancels a waiting enable
     - ``host::test_error_after_clear``
     -
   * - The unread count reaches the coalescing threshold before the timeout
     - ``host::test_coalescing``, ``top::test_coalescing``
     - ``CoalesceThreshold`` (``cph_host_irq``)
   * - The coalescing timeout expires below the threshold
     - ``host::test_coalescing``, ``top::test_coalescing``
     - ``CoalesceTimeout`` (``cph_host_irq``)
   * - A status event and a write-one-to-clear of the same bit meet, and the bit stays set
     - ``host::test_status_collision``
     - ``SetBeatsClear`` (``cph_host_irq``)
   * - ACQ_ABORT stops a search during capture
     - ``acq::test_abort_and_reset``
     - ``AbortInCapture`` (``cph_acq``)
   * - ACQ_ABORT stops a search during the correlation passes
     - ``acq::test_abort_and_reset``
     - ``AbortInSearch`` (``cph_acq``)
   * - The second peak lies across the circular wrap of the code bins from the peak
     - ``acq::test_tracker``
     - ``SecondAcrossWrap`` (``cph_acq_tracker``)
   * - A channel with bit sync changes to a 20 ms coherent length, dumps on the bit edges and keeps lock
     - ``loop::test_coherent_ca_20ms``, ``loop::test_coherent_ca_5ms``, ``track::test_long_coherent_ca``
     -
   * - An L5 channel with NH20 sync changes to 10 ms and 20 ms after phase lock has held, with the jitter of the programmed loop from the first long dump
     - ``loop::test_coherent_l5_10ms``, ``loop::test_coherent_l5_20ms``
     -
   * - The 1 ms loop before the long length realizes the programmed bandwidths
     - ``loop::test_stability_limits``, ``loop::test_coherent_ca_20ms``, ``loop::test_coherent_ca_5ms``
     -
   * - NH20 sync from both carrier polarities reports ``pilot_inv``
     - ``loop::test_pilot_polarity``
     -
   * - C/A loop posts that land one to five epochs late, some replaced before they land, still put every long dump on the bit edges
     - ``loop::test_late_posts_keep_bit_edges``
     -
   * - A gap of more than 256 epochs between two processed dumps of a channel is not taken as one epoch, before bit sync and at 20 ms
     - ``loop::test_long_gap_alias``
     - ``CoreIntervalSaturated`` (``cph_loop_core``)
   * - A 1 ms dump skipped between the post of the long length and its landing is not taken as the first long dump
     - ``loop::test_skip_before_first_long``
     -
   * - An L5 NH20 phase that lands late, or at a dump that the loops skip, gives the right index and the long length
     - ``loop::test_skipped_nh_phase_dump``
     - ``SyncLengthReposted`` (``cph_loop_sync``)
   * - A lost first post of a 2 ms length whose repost lands at an odd index behind a skipped dump leaves the one-epoch dump after it out of the rescale and the C/N0 block
     - ``loop::test_first_long_one_epoch``
     -
   * - A first long dump enters the C/N0 block only if it spans the long length, also when it comes exactly that many epochs after the last dump the loops took or later
     - ``loop::test_partial_first_long_block``
     -
   * - A dropped or replaced seed post still brings a channel without sync to its long length, and a channel with sync handed over at 20 ms back to 1 ms and bit sync
     - ``loop::test_length_post_lost``
     - ``SyncLengthReposted`` (``cph_loop_sync``)
   * - A channel without sync handed over again while it dumps at 20 ms keeps its amplitude, C/N0 and phase jitter against a control run on the same noise
     - ``loop::test_rehandover_at_long_length``
     -
   * - A channel without sync that a STEER put at 20 ms before its first LOOPS keeps the amplitude seeded from a 20 ms dump, and its C/N0 and phase jitter match a control run on the same noise
     - ``loop::test_seed_after_long_steer``
     -
   * - A seed from a first long dump of 19 epochs is scaled to 20 ms and tracks like a seed from 20 epochs
     - ``loop::test_seed_from_short_long_dump``
     -
   * - A seed from a 10 ms dump at a 20 ms target is scaled to 20 ms, and the 10 ms dump before its post lands is held out
     - ``loop::test_seed_at_other_length``
     -
   * - A seed from a 20 ms dump whose post sets 1 ms is scaled to one epoch, and the 20 ms dump before its post lands is held out
     - ``loop::test_seed_before_one_epoch``
     -
   * - The 1 ms dumps of a pending STEER after a seed at the long length are held out of the smoothing and the filters
     - ``loop::test_one_epoch_after_long_seed``
     -
   * - Random hidden dumps, late and lost posts and gaps keep C/A long dumps on the bit edges and L5 dumps on the NH20 code, land the long length once, rescale at the first long dump taken and keep C/N0 blocks of the dumps that span the long length
     - ``loop::test_random_skips_keep_alignment``
     -
   * - The loops hold no code bias at a code FCW between two values (known failure)
     - ``loop::test_rounding_bias``
     -
   * - The noise-free code error equals that of a floating-point loop on the same integer sums
     - ``loop::test_code_bias_float``
     -
   * - C/N0 at 1, 10 and 20 ms agrees with the estimator's model on the same sums and with the truth
     - ``loop::test_cn0_estimator``
     -
   * - Loop gain margins at the stated bandwidth limits
     - ``loop::test_stability_limits``
     -
   * - The RTL search agrees bit-exact with the model on the eight smallest-margin seeds
     - ``acq::test_detection_rate``
     -
   * - ``ACQ_CYCLES`` of a search on a held snapshot starts at the first pass, not at the command
     - ``acq::test_abort_and_reset``, ``top::test_acquisition_handover``
     -

Notes on the cover points
-------------------------

Cover points sample at the clock edge with reset and time zero excluded, like the assertions. The
slew points are taken in the pipeline stage where the fraction carry is added to the whole-chip
count, so they show the carry itself rather than its later effect on the steps.

``cl_reload_on_epoch`` is taken in the visit that steps into an L2C epoch sample. Both register
counts are zero there only when CM and CL have both just reloaded. With the lengths firmware loads
(``SHORT_LEN`` 10230, ``CODE_LEN`` 767250) this happens every 1.5 s, so the tests use shorter
lengths whose periods meet sooner.

``LoopPostStale`` and ``loop_post_stale`` check the same rule at two places. The loops discard
their own result when the generation changed during processing, and the correlator drops any
post that still arrives with an old generation.
