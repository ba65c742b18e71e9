Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the
plan. Each fault below was shown with a concrete case and the plan was changed. A second reading of
the plan and the requirements found the cases R1 to R5, and a review of the tracking loops at code
level, with their coherent lengths, found R6 to R9. A review of the record path against firmware that
polls the ring found R10 to R12. Working through the mailbox in register files and the record path
read by beat found R13 to R16, and a review of the loop arithmetic and estimators against
floating-point models found R17 to R20. Tests at the ports with short codes, a steady record load and
commands timed to the cycle around a visit found R21 to R24, a reading of the fix of R22 found R25,
loop channels timed to hold the loops just behind a channel's dumps found R26, and a reading of the
loop seed against the coherent lengths found R27. The last column names the test or run that
covers each row. Test names are ``folder::test``, where the folder is ``dv/unit/<folder>``,
``dv/top`` (``top``) or ``dv/track`` (``track``).

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - OPEN set no FCW, so after reset the code FCW stayed zero, no epoch came and a STEER never landed. A re-opened channel kept the old satellite's rates.
     - high
     - OPEN loads the initial carrier and code FCWs and clears the pending update. CLOSE clears it too.
     - ``top::test_ca_one_channel``, ``top::test_reopen_other_signal``, ``corr::test_reopen_while_running``
   * - DR2
     - Loops off, STEER and loops on while an old dump was still in the loops. The stale loop update replaced the STEER and its state write-back undid LOOPS. A STEER between the pipeline's sampling and its write-back was erased.
     - high
     - Per-channel generation carried with posts and mailbox entries, stale loop work discarded, a loop post never replaces a host post, and the pending register is sampled and cleared in one cycle so a new post always survives.
     - ``corr::test_loop_posts``, ``corr::test_steer_at_epoch_edge``, ``top::test_steer_at_epoch``, ``loop::test_stale_generation``, ``loop::test_off_steer_on``, ``track::test_off_steer_on_in_window``
   * - DR3
     - L5 STEER with a slew of 412.75 chips. The fraction carried in a visit that had already stepped and the code landed one chip short.
     - high
     - The carry or borrow of the fraction add goes into the whole-chip count.
     - ``top::test_slews_every_signal``, ``corr::test_slew_adds_to_outstanding``, ``make formal`` (``formal/code``)
   * - DR4
     - A delay done as an advance modulo the 1 ms code. On L2C the CL code ended a whole CM period away, on C/A and L5 the epoch count and NH index ended one period ahead.
     - high
     - Signed slew. A delay suppresses steps on carry samples.
     - ``top::test_slews_every_signal``, ``corr::test_slew_adds_to_outstanding``
   * - DR5
     - SLVERR on record 10 of a 37-record TIC set with four bursts outstanding. The set was half visible, later records were uncounted and the PPS stopped.
     - high
     - The write index passes a TIC set only on its last OKAY. On error the writer drains, counts the failing and later records, drops the rest of the set and stops until firmware restarts it. PPS and TIC schedule do not depend on the record path.
     - ``top::test_error_in_tic_set``, ``host::test_error_in_tic_set``, ``host::test_tic_set_dropped_whole``
   * - DR6
     - L2C prompt on a CL chip with 1-chip spacing. A per-component history made the data late replica the previous CM chip.
     - high
     - Composite-chip history tagged CM or CL, replicas -1, 0 and +1.
     - ``top::test_all_channels_mixed``, ``corr::test_spacing_boundaries``, ``code::test_all_modes_long``
   * - DR7
     - Channel steered to +1,500 Hz, then LOOPS. The loop started from zero integrators and lost lock at handover.
     - high
     - Mailbox entries carry the FCWs and the first dump after LOOPS seeds the integrators.
     - ``loop::test_seed_from_next``, ``track::test_handover_ca``, ``track::test_handover_l5_l2c``
   * - DR8
     - L2C with 20 ms epochs and one epoch of delay gave BnT = 0.3 and the third-order PLL diverged.
     - high
     - The L2C epoch is every 1023 composite chips (1 ms).
     - ``code::test_all_modes_long``, ``top::test_l2c_cl_wrap_on_cm_epoch``, ``track::test_handover_l5_l2c``
   * - DR9
     - A DLL envelope normalized by \|E\|+\|L\| lost half its slope at 35 dB-Hz and the jitter fell 27 to 32% below theory.
     - high
     - Early-minus-late power normalized by a smoothed, noise-corrected prompt power.
     - ``loop::test_jitter_ca``, ``loop::test_jitter_l5``
   * - DR10
     - L5 pilot PLL with a four-quadrant arctangent and continuous-time coefficients gave 22% above theory at 35 dB-Hz.
     - high
     - Linear discriminators normalized by an amplitude estimate and a z-domain coefficient mapping that includes the one-epoch delay.
     - ``loop::test_jitter_ca``, ``loop::test_jitter_l5``
   * - DR11
     - 1,600 seeded 42 dB-Hz searches. The nearest cell won only 73 to 78% of the time.
     - medium
     - A detection is correct within one code bin, after the decimator delay, and one Doppler bin of the truth.
     - ``acq::test_detection_rate``
   * - DR12
     - 1.44 M cycles of capture plus 5.376 M of passes is over 5.5 M.
     - medium
     - The 5.5 M figure is the search of one PRN on a captured snapshot. Capture is reported apart.
     - ``acq::test_full_search``
   * - DR13
     - Second-peak tracker with cells 9, 10 and 11 at bins 7, 10 and 12 and a four-bin exclusion. A two-register tracker dropped the 9.
     - medium
     - A tracker that is exact for every order of arrival, including the circular wrap.
     - ``acq::test_tracker``
   * - DR14
     - A dump mailbox of about 4,300 bits per engine, over the 4,096-bit limit for flop arrays.
     - low
     - The mailbox is split into a sums array and a header array.
     - ``make elab``, ``make synth`` (the flow refuses a memory over 4,096 bits)
   * - R1
     - An L5 channel handed to the loops with unknown NH20 phase. The pilot prompt flips with NH20, the mean gain of a pure PLL discriminator is 0.2 and the third-order loop is unstable, so NH20 sync never comes.
     - high
     - Costas PLL and FLL discriminators on the pilot until secondary sync, then the pure PLL.
     - ``loop::test_nh_sync`` (all 20 starting phases), ``track::test_handover_l5_l2c``
   * - R2
     - A closed channel's snapshot bank still held an earlier satellite's values. OPEN landed during the TIC set and the channel got a record of old values under the new TIC.
     - high
     - A capture mask, cleared at each TIC and frozen after the last slot, gives the set size and its records.
     - ``meas::capture_mask_missing_slots``, ``meas::open_during_set``
   * - R3
     - STEER then LOOPS before the epoch. The mailbox entry held the FCWs of the finished interval, so the loop seeded from the old Doppler and jumped back 500 Hz.
     - high
     - The entry also carries the FCWs in effect from the epoch sample, after the update applied there, and the loops seed from those.
     - ``corr::test_mailbox_fcws_at_handover``, ``loop::test_seed_from_next``, ``track::test_steer_loops_before_epoch``
   * - R4
     - A dump overwrote the mailbox entry while its record was on the bus, and the record mixed two intervals.
     - high
     - The writer copies the whole entry into its buffer and clears the record flag in the same cycle, before the burst is issued.
     - ``host::test_record_copied_at_take``, ``corr::test_take_racing_dump``
   * - R5
     - A carrier-only STEER during a 20,000-chip L2C slew. Loading the update's slew replaced the outstanding count and the code stopped 15,000 chips short.
     - high
     - An applied slew is added to the outstanding count, so a slew of zero leaves it unchanged.
     - ``corr::test_slew_adds_to_outstanding``
   * - R6
     - C/A with bit sync and a 20 ms coherent length. The coefficients for 20 ms were used unscaled on the 1 ms dumps before sync, which is 1/20 of the design gain and below the 0.38 at which the third-order loop loses stability, so lock was lost before sync. Scaling every product by L instead ran a 200 Hz loop that handed a noisy frequency to the first 20 ms interval and slipped at 40 dB-Hz, and the smoothed amplitude and powers kept 1 ms values at the change.
     - high
     - Before the long length the products are scaled to the same analog loop (1/L^2, 1/L, 1), the switch comes with the post that carries the long length with ``acc`` times L, and A, B, P and N are rescaled at the first long dump. Firmware limits are stated per length.
     - ``loop::test_coherent_ca_20ms``, ``loop::test_coherent_ca_5ms``, ``loop::test_coherent_l5_10ms``, ``loop::test_coherent_l5_20ms``, ``loop::test_stability_limits``, ``track::test_long_coherent_ca``
   * - R7
     - C/A handed to the loops at a Doppler whose code FCW falls half an LSB between two values. The first-order DLL kept the rate error of the integer seed and of the rounded posts as a steady code lag of 1.2e-3 chip, a bias in every measurement.
     - high
     - Error-feedback rounding of the carrier FCW, the aiding term and the code FCW, a DLL error with 15 rounded fractional bits and an optional DLL integrator that removes any remaining rate error.
     - ``loop::test_rounding_bias``
   * - R8
     - L5 pilot locked after NH20 sync with the inverted code. Firmware could not see the polarity, so the accumulated carrier phase could be half a cycle off with nothing to correct it.
     - medium
     - ``LOOP_STATUS`` bit 26 reports the polarity found at sync.
     - ``loop::test_pilot_polarity``
   * - R9
     - PLL at 15 Hz with a 20 ms coherent length (Bn T = 0.3). The loop tolerates only up to 1.97 times its gain, too little for the amplitude estimate at low C/N0.
     - medium
     - The specification limits Bn T to 0.2 for the PLL, 0.1 for the FLL and 0.05 for the DLL.
     - ``loop::test_stability_limits``
   * - R10
     - Firmware polling the ring wrote ``RING_RD`` in every APB access. Each write restarted the two-cycle wait for the new free count, so no record outside a TIC set was ever decided, dump records were lost in the mailbox and TICs were skipped.
     - high
     - A ``RING_RD`` write no longer holds off a record that fits. A record that does not fit waits at most two cycles for the new count, and writes during the wait do not extend it.
     - ``host::test_ring_rd_every_access``, ``top::test_ring_rd_every_access``, ``make formal`` (``formal/ring``), ``host::ring``
   * - R11
     - Ring enabled again after firmware had consumed records up to ``RING_RD`` = 3 of 8. ``RING_WR`` returned to 0 but ``RING_RD`` kept 3, so the ring showed five unread records, set the record bit and took two records before it reported full.
     - medium
     - The restart sets ``RING_RD`` and the unread count to 0 together with ``RING_WR``.
     - ``host::test_enable_clears_indices``
   * - R12
     - SLVERR on the second of four outstanding bursts, firmware clears the ring-error bit and enables the ring, and the fourth burst also fails. Only the first response set the bit, and the ring restarted with the later error unseen.
     - medium
     - Every error response sets the bit, and one that arrives while an enable waits for the drain cancels the enable.
     - ``host::test_error_after_clear``
   * - R13
     - A dump of a channel whose record the writer was reading beat by beat. The register-file row was rewritten between two beat reads and the record mixed two intervals.
     - high
     - The first beat read takes the record. A dump into the slot being read goes to a spare row, and the row that was read becomes the spare at the take. The record flag stays set for the new dump, which is not counted as lost.
     - ``corr::test_two_readers``, ``host::test_record_copied_at_take``
   * - R14
     - The loops read a mailbox entry in the cycle in which a record beat read needed the only read port. The record beat has a fixed latency of two cycles and the loops capture the entry one cycle after their read, so neither could wait.
     - medium
     - Record beat reads are registered and have the port. The loops see the busy port one cycle ahead and read in a free cycle.
     - ``corr::test_two_readers``, ``loop::test_jitter_ca`` (port held in random bursts)
   * - R15
     - Two dump records pending in engine 0 and one in engine 1. The next candidate was chosen in the cycle of the take with the old round-robin pointer, and the next acceptance came in the cycle after the take, so engine 0 was served twice.
     - medium
     - The candidate chosen in the cycle of a take already uses the advanced pointer.
     - ``host::test_record_order``
   * - R16
     - An acquisition record taken in the cycle in which the result of the next Doppler bin arrived. A beat read in the cycle of ready returned a beat of the new record.
     - medium
     - A source takes the beat from its record in the cycle of the read.
     - ``acq::test_configs`` (every beat read again and checked against the record it was read for)
   * - R17
     - C/A handed over noise-free with the FCWs of a STEER, the code FCW 1/2 LSB above an integer. The DLL integrator's increment round(c5 g / 2^s) was zero for delay errors below about 6e-3 chip, so the code stayed 1.54e-3 chip late (1.16e-4 chip at 1/32 LSB). With error feedback on that increment alone, the rounding of the c6 aid product and the integrator remainder left out of the code rate still moved the code by up to 7e-5 chip inside the band where the early and late sums round to equal values.
     - high
     - The integrator increment carries 8 guard bits into an error-fed rounding, the code rate is summed in 2^-14 FCW with the aid formed exactly and the integrator remainder included, and the mapping keeps the integrator on by default. The noise-free code error is that of a floating-point loop on the same integer sums within 1.2e-7 chip. The rest comes from the integer sums and is listed with the rounding test.
     - ``loop::test_code_bias_float``, ``loop::test_rounding_bias`` (expected failure)
   * - R18
     - C/A at 20 ms and 50 dB-Hz, where N is 1/2,000 of the mean prompt power. The block mean of \|I\| truncated to a whole LSB, the per-dump rounding of the power sum and a 16-entry logarithm read 0.3 to 0.4 dB below the estimator on the same sums at 10 and 20 ms. A first long dump shorter than L epochs entered the restarted block, which then read up to 15 dB below the true C/N0.
     - medium
     - The mean of \|I\| keeps 8 fractional bits and is squared in two products, the power sum is exact, the logarithms carry 10 fractional bits with a 64-entry correction, and only dumps that span the length in effect enter a block.
     - ``loop::test_cn0_estimator``
   * - R19
     - C/A with bit sync and 20 ms at the bandwidth limits. The 1 ms loop before the change ran the analog prototype of the 20 ms design, whose z-domain correction is larger than 1 ms needs, at a realized 5.24 Hz (PLL) and 1.98 Hz (DLL) for 10 Hz and 2.5 Hz programmed.
     - medium
     - Pre-long factors in the spare coefficient bits raise each prototype frequency at 1 ms by a ratio that the mapping solves for the programmed bandwidth. A zero field keeps the bare 1 / L^n.
     - ``loop::test_stability_limits``, ``loop::test_coherent_ca_20ms``, ``loop::test_coherent_ca_5ms``
   * - R20
     - L5 reached NH20 sync about 20 dumps after the seed. A noisy dump before the lock detector's decision let the FLL step the frequency by more than 1 Hz, which rings for about a second in the slow pole pair of the third-order loop, and the two 1 ms dumps around the change were filtered with the long gains. The first long dumps swung up to 0.13 cycle, and 0.26 cycle once the 1 ms loop ran at its programmed bandwidth.
     - medium
     - The long length waits for phase lock, on L5 until the lock has held for 75 periods of 20 epochs, and the 1 ms dumps between its post and the first long dump leave the filters as they are.
     - ``loop::test_coherent_l5_10ms``, ``loop::test_coherent_l5_20ms`` (jitter from the first long dump)
   * - R21
     - A TIC command completing one to three cycles before the strobe of a TIC sample. The command held the TIC flag low for three cycles and re-armed the index, the next TIC time and the PPS phase at once, so that sample was decided by neither schedule, and its TIC, its set and its PPS edge were lost.
     - high
     - The compare, the armed flag and the index with the PPS phase change over when each first serves a strobe from the command cycle plus four on. Earlier strobes are decided and stepped by the old schedule.
     - ``meas::tic_command_before_strobe``, ``top::test_tic_command_before_tic_sample``
   * - R22
     - A loop channel with an epoch every four samples, faster than the 90 to 102 cycles of loop work per dump. Every dump queued the channel again, so the loops' FIFO overflowed and the other loop channels got no update. A skipped dump then stepped the secondary index past 19.
     - high
     - A channel is queued only when its loop flag is clear, so it holds one FIFO entry and the loops take its newest dump. The epoch count modulo 20, the secondary index, bit sync, the C/N0 blocks and the long-length change stay correct across a skipped dump.
     - ``corr::test_loop_dump_skipped``, ``loop::test_skipped_dumps``, ``loop::test_skipped_long_dumps``, ``top::test_loops_one_fast_channel``, ``top::test_loops_eight_short_epochs``
   * - R23
     - Dump records of three fast host channels read back to back. The record writer started its next read as soon as one ended, so the mailbox port was never free and the loop channels got no update, not even their seed.
     - high
     - While a loop flag is set, the record writer starts no dump record in a cycle in which the port is busy, so a loop read waits at most eight cycles.
     - ``corr::test_loop_reads_under_record_load``, ``top::test_loops_under_record_load``, the ``loop_wait_bound`` assertion of ``cph_corr``
   * - R24
     - LOOPS completing up to six cycles after a slot's visit began. The engine read the loop mode and the generation at write-back, so the visit's dump, loop flag and TIC snapshot showed the state after a command that the visit had not seen.
     - medium
     - The visit carries the loop mode and the generation from its first stage.
     - ``corr::test_loops_near_visit``, ``top::test_loops_around_tic_visit``, ``top::test_loops_around_dump_visit``
   * - R25
     - A loop channel whose dump waits in the loops' FIFO is turned off and on by LOOPS. Its host dump cleared the loop flag, so its next loop dump queued it a second time. Several such channels in one burst could overflow the FIFO.
     - medium
     - The loop flag marks the FIFO entry: it is set by the dump that queues the channel and cleared only by the loops' take.
     - ``corr::test_loop_queued_once_across_loops_off_on``, ``top::test_loops_off_on_while_queued``, ``top::test_loop_commands_random``
   * - R26
     - A C/A loop channel reaches bit sync while 24 loop channels dump just ahead of its dumps after each bit edge. The loops formed the secondary phase for the dump epoch after the dump they processed, but the post landed one epoch later with the same index, and a dump reporting it applied made the loops keep it, so every 20 ms dump ended one epoch after a bit edge. The same assumption sat behind the L5 phase, the 8-bit dump interval, the first long dump and a skipped dump that carried the NH20 phase, and a seed or first long post that a later post replaced left its length never applied. The C/N0 block took the first long dump by its distance from the last processed dump, so after skipped dumps a partial first long dump entered it and a full one was left out.
     - high
     - A loop post gives the secondary index less the epoch count, and the engine adds the epoch count of the epoch where the post lands. Every mailbox entry reports the epoch count modulo 20 and the index of its dump epoch and the length and epochs of its interval, and the loops post the phase and their own coherent length until a dump shows both in effect. The dump interval is formed from 16 bits and saturates. A dump enters the C/N0 block only if the epochs of its own interval equal the length in effect.
     - ``corr::test_loop_offset_lands_late``, ``corr::test_loop_offset_at_dump_visit``, ``corr::test_align_past_16_bit_epochs``, ``loop::test_late_posts_keep_bit_edges``, ``loop::test_long_gap_alias``, ``loop::test_skip_before_first_long``, ``loop::test_skipped_nh_phase_dump``, ``loop::test_first_long_one_epoch``, ``loop::test_length_post_lost``, ``corr::test_align_epochs_of_interval``, ``loop::test_partial_first_long_block``, ``loop::test_random_skips_keep_alignment``, ``top::test_sync_under_loop_load``, ``top::test_l5_sync_under_loop_load``, ``top::test_sync_under_overload``, the ``loop_index_loaded`` assertion of ``cph_corr_engine``, ``make formal`` (``formal/corr``)
   * - R27
     - A loop channel is seeded from a dump whose span differs from the length of the dumps that follow: a first long dump of k < L epochs, a dump at another length than ``ctrl[7:5]``, or a long dump followed by 1 ms dumps. The seed took A and P from its own dump and the next long dump rescaled them by L, so a seed from 19 of 20 epochs left A 19 times and P 361 times too high, and the other cases left the PLL and DLL gains up to L and L^2 times too low. One-epoch dumps after a seed at the long length entered the long filters.
     - medium
     - The seed scales A and B by the length that its post sets over k and P by its square, and sets the long sums whenever that post sets the long length. A dump whose span differs from the length of the smoothed values, other than a dump at the long length of more than one epoch, is left out of the smoothing and the filters.
     - ``loop::test_seed_from_short_long_dump``, ``loop::test_seed_at_other_length``, ``loop::test_seed_before_one_epoch``, ``loop::test_one_epoch_after_long_seed``, ``loop::test_rehandover_at_long_length``, ``loop::test_seed_after_long_steer``

Anti-jam front end
------------------

The plan of the anti-jam front end was reviewed in the same way before its design work, working
ordinary operation, limits, errors, mode changes and the budgets. AJ6 and AJ7 came later, from the
target runs of the model against the first design. AJ8 came from a model run after that, and AJ9 to
AJ13 from the review of its fix (bounded episodes and the unit-gain hold). AJ14 came from a test at
the ports after reset. Test names follow the folders of
``dv/aj``: ``aj-model`` (``dv/aj/model``), ``aj-top`` (``dv/aj/top``), ``aj-targets``
(``dv/aj/targets``) and ``aj-system`` (``dv/aj/system``).

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AJ1
     - A CW switched on at J/N 50 dB with the blanker on. Its envelope is about 360 times the floor, so every sample was blanked, the floor froze on the blanked samples and the output stayed zero with no notch adapting. The same at J/N 20 dB, with a fixed threshold and with clip blanking.
     - high
     - A run of over-threshold or clipped samples is bounded by ``max_run`` (1,024 by default). At the bound blanking ends, the floor is re-seeded from the envelope and ``CONTINUOUS`` is set. The floor resets to full scale.
     - ``aj-targets::test_cw_switch_on`` (J/N 50 and 20 dB), ``aj-targets::test_long_run_bound`` (fixed threshold and clipping), ``aj-model::test_run_bound_and_continuous``, ``aj-model::test_adaptive_floor_reseeded_ends_a_steady_run``
   * - AJ2
     - C/A with a CW 0.5 MHz away and one section engaged at ``m`` = 6. The notch's group delay near the C/A spectrum peak moved the engine's code phase by about 64 ns and its carrier phase by about -12 degrees, and the shift changed at every engage, release and sweep, while the latency target still passed.
     - high
     - The specification gives the code-phase and carrier-phase shift from each engaged section's ``z0`` and ``r``. Engage and release latch ``z0`` with the index of the first output sample affected, and every statistics set carries its sample index. A target checks the measured shift against the prediction.
     - ``aj-system::test_notch_shift_500khz``, ``aj-system::test_notch_shift_2000khz``, ``aj-targets::test_notch_shift_model``, ``aj-model::test_engage_event_index``, ``aj-top::test_events``
   * - AJ3
     - L5 with a CW at J/N 40 dB notched and DME pulse pairs at 60 dB. A blanked sample fed to the sections as zero made each section release the whole CW after every blank, decaying over ``1 / (1 - r)`` samples (about 23 dB of C/N0 loss), and every burst pulled ``z0`` off the CW.
     - high
     - On a blanked sample each section takes its own prediction as input and holds its adaptation and powers, and the blank flag zeroes the sample at the block output. A target covers CW and pulses together.
     - ``aj-targets::test_cw_and_pulses``, ``aj-model::test_blanked_samples_do_not_open_the_notch``
   * - AJ4
     - C/A with a CW at 0.5 MHz and J/N 50 dB. A 16-bit ``z0`` limited the notch depth through its rounding so that no pole setting reached 1.5 dB, and a 16-bit state stopped adapting near convergence. A read to write-back of nine cycles met the section's next read at nine-cycle strobes.
     - medium
     - ``z0`` enters the products with 18 bits and keeps 24 fractional bits of state, the recursion keeps fractional bits, and read to write-back is at most eight cycles.
     - ``aj-targets::test_one_cw`` (J/N 50 dB at 0.5 to 18 MHz), ``aj-model::test_cw_notch_depth_from_zero_precision``, ``aj-top::test_strobe_spacing`` (nine-cycle strobes)
   * - AJ5
     - Three target checks could not tell good from bad hardware. The mitigation-off loss of at least 10 dB fails on correct hardware for a C/A CW at 18 MHz (3.4 dB by the formula). The switch-on power passed with no suppression because the gain loop holds the output level. The pulse allowance took its duty from the block's own count, so over-blanking passed, and noise at a pulse edge split it into several counted pulses.
     - medium
     - The mitigation-off loss is checked against the formula, with the 10 dB floor only where the formula exceeds 11 dB. The switch-on power is taken after the notches and before the gain. The blanked count is bounded from the pulse envelope, a 1.5 dB limit applies at the default settings, and the pulse count has a hold-off of 32 samples.
     - ``aj-targets::test_one_cw_mitigation_off``, ``aj-targets::test_cw_switch_on``, ``aj-targets::test_pulse_pairs``, ``aj-model::test_pulse_holdoff``
   * - AJ6
     - L5 with a CW at J/N 40 dB and DME pulse pairs at 60 dB. The blanker sits ahead of the notches, so its floor settled on the CW envelope and only pulse samples above the threshold factor times the CW were blanked. The rest of every pulse reached the sections and the output (9.40 dB of loss), and the sections engaged and released 987 times.
     - high
     - Once section 0 is engaged the blanker compares the prediction error through a copy of section 0's filter, with its zero and engage bit from the previous frame, in place of the raw envelope, so the CW no longer raises the floor. LATENCY and the look-ahead are unchanged.
     - ``aj-targets::test_cw_and_pulses``, ``aj-top::test_pulses_on_an_engaged_notch``, ``aj-model::test_pulse_on_an_engaged_cw_is_blanked_against_the_noise``, ``aj-model::test_pulse_on_a_cw_without_section_0_is_measured_against_the_cw``
   * - AJ7
     - Pulse pairs on L5 at the reset values. With a look-ahead of two samples, eight samples of post-extension and a factor of five, the Gaussian edges below the threshold passed (1.76 to 2.26 dB of loss), noise on a slow edge counted one pulse twice at 30 dB, and clipped pulses dragged the DC estimate by about 2 LSB.
     - medium
     - An adaptive hit needs two samples in a row over the threshold, pulses are counted on twice the threshold, the DC estimate holds while the post counter runs, and the reset values are ``factor`` 0x38, ``pre`` 8 and ``post`` 40.
     - ``aj-targets::test_pulse_pairs``, ``aj-targets::test_no_interference``, ``aj-model::test_adaptive_hit_needs_two_samples_over``, ``aj-model::test_pulse_counted_over_twice_the_threshold``, ``aj-model::test_dc_holds_while_the_post_counter_runs``
   * - AJ8
     - A CW at J/N 25 dB at 2 MHz on L1 with section 0 engaged, 30 dB pulses, ``pow_shift`` 6 and ``min_dwell`` 256. On a hit the blanker's predictor was fed its own prediction, which shrank by ``|z0|`` (about 0.994) every sample, so after a long pulse the prediction fell short of the CW and every later sample was a hit. One sample under the threshold restarted the run count, so ``max_run`` never ended it, and L1 blanked 1,024 of 1,024 samples in every window.
     - high
     - Blanking comes in episodes that end only after 32 quiet samples, the run count covers every sample of an episode, and a trip re-seeds the floor and the predictor from the input. On a hit the predictor, and on a blanked sample every section, advance by the zero scaled to unit magnitude (``hold``), so they keep the interferer's amplitude. An assertion in ``cph_aj_blank`` checks the window bound.
     - ``aj-top::test_blank_ends_after_pulse_on_cw``, ``aj-top::test_long_pulses_engaged_zero`` (expected failure, see the README's known issues), ``aj-model::test_single_clean_samples_do_not_restart_the_run``, ``aj-model::test_blanked_window_bound``, ``aj-model::test_long_blank_keeps_the_prediction``, ``aj-model::test_trip_ends_a_cw_phase_jump_on_an_engaged_zero``
   * - AJ9
     - A train of 8-sample pulses every 32 samples at J/N 40 dB (``pre`` 1, ``post`` 0). Its quiet gaps of 25 samples never end the episode, so it trips after 1,023 samples and 43% of the pulse samples then reach the output, where the old rule blanked them all.
     - high
     - None. A bound that no pattern of hits can defeat must stop blanking a train whose gaps stay under the quiet count, and the old rule that blanked it for ever is the fault of AJ8. The specification states the limit, and firmware that expects such trains raises ``max_run``. DME pairs at the reset values never merge into one episode.
     - ``aj-targets::test_pulse_pairs`` (each pair its own episode, no trip), ``aj-model::test_32_quiet_samples_end_an_episode``
   * - AJ10
     - DME pairs at 60 dB with ``post`` 255. The run count also counted the quiet tail, so every pair tripped on a sample that was not raw, set ``CONTINUOUS`` 7,200 times a second and re-seeded the floor from a noise sample, which then let the next pulse through.
     - medium
     - The run count reaches ``max_run`` only on a raw sample, so an episode trips only when a raw sample is refused its hit.
     - ``aj-top::test_quiet_tail_never_trips``, ``aj-model::test_post_extension_keeps_an_episode_alive``, ``aj-model::test_no_hit_after_a_trip``, the ``TripNeverHit`` assertion of ``cph_aj_blank``
   * - AJ11
     - A commit of ``post``, ``pre`` or ``max_run`` inside an episode. The entry and the decision stage then used different extensions, so one band blanked 2,341 samples in a row against a stated bound of 1,286, and ``max_run`` set to the open run count stopped the hits with no trip.
     - medium
     - A commit that writes another ``pre``, ``post`` or ``max_run`` while the blanker stays on ends the open episode, and the bound is stated between such commits. The window assertion restarts at them.
     - ``aj-top::test_commit_inside_an_episode``, ``aj-model::test_commit_of_an_extension_ends_the_episode``
   * - AJ12
     - A blanked sample on a section at ``m`` = 1 with the zero at its bound, ``|z0|^2`` = 1.125. A second-order unit scale with the deviation clamped to 1/16 grew the predictor by 2.9% per sample, four times over a 49-sample blank.
     - low
     - The scale is third order with the deviation clamped to 1/8, so every left-out term is positive and the scale never grows the predictor.
     - ``aj-top::test_hold_far_from_the_unit_circle``, ``aj-model::test_unit_scale_never_grows_the_prediction``, ``aj-model::test_unit_scale_against_inverse_magnitude``
   * - AJ13
     - A 400-sample pulse clipped at +2047 with ``post`` 0. The DC estimate held only while the post counter ran, which it never does at ``post`` 0, so ``D`` moved by 12.5 LSB.
     - low
     - ``D`` also holds in the frame after a blanker hit.
     - ``aj-top::test_dc_hold_after_a_hit_without_post``, ``aj-model::test_dc_holds_after_a_hit_without_post``
   * - AJ14
     - Full-scale samples 0 to 3 after reset with the reset values (``pre`` 8, ``post`` 40). The decision stage formed the blank flag and the count in frames whose decision sample was negative, so ``BLANKED`` read 52 instead of 44, and every later gain window ended 7 or 8 samples late.
     - medium
     - No blank flag and no count come from a decision sample below 0. The model had the same fault and was mended from the specification.
     - ``aj-top::test_hits_in_the_first_samples``
