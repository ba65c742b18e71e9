Anti-jam front end verification plan
====================================

``cph_aj_top`` is verified as a whole by the testbench under ``dv/aj/top`` against the NumPy model
under ``dv/aj/model``. Both were written from :doc:`anti_jam` and the top's port list alone. The model
works at frame level and is bit-exact for every output sample, gain code, ``z0``, envelope, engage
state, dwell, event record, counter and statistics set. Every stage processes the sample that the
specification assigns to it in each frame, with the configuration active in that frame, so a commit
reaches the input stage, the blanker, each notch section and the gain stage at different samples
exactly as the hardware does.

The SystemVerilog top ``tb_aj`` plays ADC samples from a memory file with a gap per strobe, so any
spacing, gap or overrun is one word of the file. A sequencer plays scheduled APB accesses from a
second file, each with its setup phase in a chosen cycle, and logs its completion cycle, read data
and ``pslverr_o``. Every output strobe is logged with its cycle and data, and every change of
``irq_o`` with its cycle. Python writes the files, starts the run, and reads the logs once at the
end. Directed register accesses use cocotbext-apb or drive the pins. All tests run on Verilator with
``--assert``, on fixed seeds, and take expected values from the model only.

``make -C dv/aj/top`` runs the model checks with pytest and then the four test modules. The
switches follow the engine's testbenches (``BUILD_DIR``, ``COVERAGE=1``).

Timing rules the checks use
---------------------------

A register that the specification updates in cycle *X* holds the new value from cycle *X* + 1, as a
frame pulse raised in cycle *a* + 1 is high in that cycle. A commit or ``STATS_WINDOW`` write whose
access phase is in cycle *W* applies from the first frame whose accepted strobe is in a cycle after
*W*.

A commit takes the values staged by the end of the cycle of its frame's strobe, so a staging write
whose access phase is in that cycle still counts. A read returns the value its register holds in the
setup cycle. The specification fixes the cycle of the statistics latch, of ``STATS_READY``, of
``BLANK_FRAC`` and of the output strobe, and the tests check those to the cycle. The live values (``STATE``, the event registers, ``ENGAGE``, ``RELEASE``,
``CONTINUOUS``, ``OVERRUN``) are updated within their frame at a cycle the specification leaves
open. A read of one of them is therefore checked against the model's state after each frame whose
strobe lies in the 36 cycles before the access, and the sticky bits against what must and what may
be set since the last clear.

Testbench assertions
--------------------

``tb_aj`` carries its own reference of the strobe rule, including the two-edge release of the
internal reset, and counts assertion failures, which every test checks at its end.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - assertion
     - property
   * - ``OutStrobeDelay``
     - ``sample_strobe_o`` is high exactly six cycles after each accepted strobe and at no other
       time, so the output spacing equals the accepted input spacing
   * - ``OutDataHeld``
     - the output samples change only with an output strobe
   * - ``ResetOutputsLow``
     - while ``rst_ni`` is low, ``sample_strobe_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` are
       low, checked on both clock edges
   * - ``InternalResetNoReady``
     - ``pready_o`` stays low until the internal reset ends
   * - ``NoWaitState``
     - out of reset, every access phase completes in its first cycle

Model checks
------------

``dv/aj/model/test_model.py`` checks the model against hand-worked values and properties that do not
depend on its own code paths.

.. list-table::
   :header-rows: 1
   :widths: 36 42 22

   * - test
     - checks
     - rule
   * - ``test_rounding_and_saturation``, ``test_envelope``, ``test_gain_table``,
       ``test_gain_rounding_by_hand``
     - ``rnd``, ``sat``, the 18-bit zero, the envelope and the gain rounding on hand-worked values,
       and the mantissa table against its formula
     - Frames and latency, Pulse blanker, Gain and requantization
   * - ``test_dc_first_samples_by_hand``, ``test_dc_removal_converges``
     - the first DC estimates by hand, and convergence to a 300, -200 LSB offset
     - DC removal
   * - ``test_latency_in_every_mode``, ``test_first_outputs_after_reset_are_zero``
     - an impulse at sample *m* leaves at output index *m* + 15 in eight modes, and the first 15
       outputs after reset are zero
     - Frames and latency, Reset
   * - ``test_split_runs_match_one_run``, ``test_commit_without_change_keeps_state``,
       ``test_commit_reaches_each_stage_at_its_own_sample``
     - frame-level stepping in pieces equals one run, a commit without a change keeps all state, and
       ``LOAD_GAIN`` at frame *F* changes output index *F* and not *F* - 1
     - Configuration and commits
   * - ``test_hit_blanks_pre_to_post``, ``test_run_bound_and_continuous``,
       ``test_adaptive_floor_reseeded_ends_a_steady_run``, ``test_pulse_holdoff``
     - a hit at *j* blanks *j* - ``pre`` to *j* + ``post`` (``pre`` clamped to 8), a run stops after
       ``max_run`` - 1 hits and sets ``CONTINUOUS``, the re-seeded floor ends an adaptive run, and hit
       runs 31 and 32 samples apart make one and two pulses
     - Pulse blanker
   * - ``test_adaptive_hit_needs_two_samples_over``, ``test_pulse_counted_over_twice_the_threshold``,
       ``test_dc_holds_while_the_post_counter_runs``
     - in adaptive mode a single sample over the threshold is no hit and the second of two is, a run
       between one and two times the fixed threshold blanks but counts no pulse, and ``D`` holds while
       ``p_e`` is above zero with the blanker on and only then
     - Pulse blanker, DC removal
   * - ``test_pulse_on_an_engaged_cw_is_blanked_against_the_noise``,
       ``test_pulse_on_a_cw_without_section_0_is_measured_against_the_cw``
     - at the reset settings a 150 LSB burst of 100 samples on a CW at J/N 40 dB, after section 0 has
       engaged, blanks exactly its hits widened by ``pre`` and ``post`` and counts one pulse, with no
       blanking on the CW alone; with section 0 disabled the same burst is not blanked
     - Pulse blanker
   * - ``test_section_first_samples_by_hand``, ``test_section_step_on_its_regressor_by_hand``,
       ``test_zero_bound_by_hand``
     - the zero, predictor, rounded predictor and prediction error of a section by hand at ``m`` = 6
       and ``mu_shift`` = 10: over its first five samples, with the input turning from I to Q so that
       the conjugate and the cross terms count and the error envelope setting the step, then over two
       samples from a set state in which the regressor sets it, and the bound on ``z18`` just below
       and above 2^32 + 2^24 for both signs and on a blanked sample
     - Notch cascade
   * - ``test_cw_notch_depth_from_zero_precision``
     - a noise-free tone at three offsets is notched by at least the depth that the 18-bit zero and
       the ADC rounding allow (about 60 dB at ``m`` = 6), and its coherent residue is below the
       zero-rounding bound
     - Notch cascade
   * - ``test_blanked_samples_do_not_open_the_notch``
     - forty blanked samples every 500 leave under 15 LSB of a 1,500 LSB tone, and the section stays
       engaged
     - Notch cascade
   * - ``test_section_waits_for_the_section_before``
     - with ``prev_en`` = 0 a section on a strong tone adapts but neither engages nor counts its dwell, a
       blanked sample holds the dwell, and with ``prev_en`` = 1 it engages after ``min_dwell`` samples
     - Notch cascade
   * - ``test_engage_event_index``, ``test_cascade_takes_two_tones``
     - an engage at sample *m* records output index *m* + 16 and applies from the next sample, and
       two sections take two tones
     - Notch cascade
   * - ``test_cw_zero_converges_at_reset``, ``test_cw_notch_output_at_noise_level_at_reset``
     - at the reset settings, with a CW at J/N 20, 35 and 50 dB, 0.5 and -18 MHz from the band center,
       over noise of 4 LSB per component: from sample 10,000 to 20,000 section 0 stays engaged, its
       zero stays within 1e-3 of the tone's ``e^(j 2 pi f / fs)`` (known failure at J/N 20 dB), and
       the notch output power is within 1 dB of the noise power
     - Notch cascade
   * - ``test_noise_engages_no_section``, ``test_zero_stays_inside_bound_at_reset`` (known failure in
       the CW runs)
     - at the reset settings 100,000 samples of noise alone engage no section, and ``|z0|`` of every
       section stays at most 1 + 2^-7 on the noise and in the CW runs above
     - Notch cascade
   * - ``test_one_cw_engages_section_0_only_at_reset`` (known failure at J/N 50 dB)
     - at the reset settings each CW of the runs above, over 50,000 samples, gives exactly one event,
       the engage of section 0, which stays engaged, and sections 1 and 2 stay disengaged
     - Notch cascade
   * - ``test_disabled_section_lets_the_next_engage``
     - with section 0 disabled at the reset settings, a CW at J/N 50 dB engages section 1 at frame
       4,097, one frame after section 0 would have, and section 2 stays disengaged behind it
     - Notch cascade
   * - ``test_gain_loop_holds_target_fraction``, ``test_gain_loop_off_holds_code``
     - on noise the loop settles inside its 7/8 to 9/8 band around the target fraction, and holds its
       code when off
     - Gain and requantization
   * - ``test_statistics_window_sums``, ``test_window_restart``
     - input power, clip count, output power and gain state of four windows against sums taken from
       the model's own inputs and outputs, and the window restart
     - Statistics
   * - ``test_register_resets_and_errors``
     - register reset words and error cases
     - Registers
   * - ``test_notch_shift_symmetry``, ``test_notch_shift_of_a_narrow_notch_near_the_ca_peak``
     - the notch-shift prediction is symmetric in frequency, and one section at ``m`` = 6 on a tone
       0.5 MHz from the L1 center delays C/A by 64 ns and turns its carrier by -12 degrees
     - Notch shift

Register tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 36 42 22

   * - test
     - checks
     - rule
   * - ``aj::test_reset_values``
     - every mapped register reads its reset value
     - Registers, Reset
   * - ``aj::test_read_write_fields``
     - eight patterns through every read-write register with random byte strobes, read back masked to
       the fields
     - Registers
   * - ``aj::test_errors``
     - every unmapped word address answers ``pslverr_o`` and reads zero, every write to a read-only
       register answers ``pslverr_o``, address bits 1:0 are ignored, ``COMMIT`` reads zero without an
       error, and nothing changed
     - Registers
   * - ``aj::test_staging_until_commit``
     - staged values read back at once, and the gain code changes only with a commit naming the band
       and carrying ``LOAD_GAIN``, at the next frame
     - Configuration and commits
   * - ``aj::test_access_first_cycle_after_reset``
     - a write and a read whose setup phase is the cycle in which ``rst_ni`` rises complete after the
       internal reset, without error, and the write lands
     - Reset
   * - ``aj::test_out_index``
     - ``OUT_INDEX_LO`` read mid-stream counts the output strobes so far, and ``OUT_INDEX_HI``
     - Frames and latency, Registers

Stream tests
------------

.. list-table::
   :header-rows: 1
   :widths: 36 42 22

   * - test
     - checks
     - rule
   * - ``aj::test_latency_every_mode``
     - eight modes bit-exact, and with every stage off the L1 output equals the gain stage of the
       input 15 samples earlier, computed without the model
     - Frames and latency
   * - ``aj::test_mode_changes_mid_stream``
     - thirteen commits at random cycles turn DC removal, blanking, fixed threshold, clip blanking,
       each section and the gain loop on and off, some with ``LOAD_GAIN``, bit-exact
     - Configuration and commits
   * - ``aj::test_commit_at_strobe_edge``
     - ``LOAD_GAIN`` commits with their access phase one cycle before, in and one cycle after a
       strobe, staging writes after the commit with their access phase before, in and after the
       strobe cycle, and two commits before one frame that add up with ``LOAD_GAIN`` on one of them
     - Configuration and commits
   * - ``aj::test_strobe_spacing``
     - nine, ten and random spacings and gaps of 2,000 and 40,000 cycles, with the output spacing
       equal to the input spacing
     - Frames and latency
   * - ``aj::test_overrun``
     - strobes 1 to 8 cycles after an accepted one, two in a row, and a strobe nine cycles after an
       accepted one but fewer after a dropped one; ``OVERRUN``, ``irq_o`` and its clear
     - Frames and latency, Interrupt
   * - ``aj::test_strobe_first_cycle_after_reset``
     - strobes in the cycles in which ``rst_ni`` rises and after, so the first accepted strobe is the
       first one after the internal reset
     - Reset, Frames and latency
   * - ``aj::test_reset_in_traffic``
     - reset in mid-stream with commits behind it, outputs low through reset, outputs due before the
       reset, the block starting over from frame 0 after it, an access in the first cycle after
       ``rst_ni`` rises, and registers back at their reset values
     - Reset
   * - ``aj::test_status_and_irq``
     - every status bit set by its own source, ``irq_o`` for each enable alone, a zero write that
       clears nothing and a one that clears
     - Interrupt, Statistics
   * - ``aj::test_stats_ready_collision``
     - ``STATS_READY`` cleared in the latch cycle stays set, cleared a cycle later clears,
       ``STATS_SEQ`` around the latch cycle, and ``irq_o`` rising in the cycle after the latch
     - Statistics, Interrupt
   * - ``aj::test_stats_sets``
     - every set bit-exact with its sequence and index, read between ``STATS_SEQ`` reads, a window
       restart by a ``STATS_WINDOW`` write, and ``BLANK_FRAC`` set and not set
     - Statistics
   * - ``aj::test_restart_while_latching``
     - a ``STATS_WINDOW`` write between the last strobe of a window and the latch of its set, the set
       latched as the model has it and the next window restarted
     - Statistics
   * - ``aj::test_events``
     - every engage and release record read after it happens, ``STATE`` with it, and each record seen
     - Notch cascade, Registers
   * - ``aj::test_notch_at_reset_settings``
     - at the reset settings a CW at J/N 50 dB on L1 and one at 35 dB on L2 over 4 LSB of noise engage
       section 0 of their band at sample 4,096, and over 14,000 samples section 1 of L1 engages and
       releases once (the J/N 50 dB known issue). No other section engages, and L5 has noise alone.
       Outputs, the statistics sets of 1,024-sample windows and every event record and ``STATE`` are
       bit-exact.
     - Notch cascade
   * - ``aj::test_notch_cascade_order``
     - at the reset settings over 4 LSB of noise, a CW at J/N 40 dB switched on at sample 3,000 engages
       section 0 of L1, two CWs on L2 (40 dB at -18 MHz, 30 dB at 5 MHz) are taken one per section,
       and L5, with section 0 disabled, engages section 1 on its CW at once. Checked as in
       ``aj::test_notch_at_reset_settings``.
     - Notch cascade
   * - ``aj::test_pulses_on_an_engaged_notch``
     - pulse pairs at peak J/N 30 dB from sample 4,600 over 20 LSB of noise and a DC offset, at the
       reset settings with ``dc_shift`` 10. On L1 they ride a CW at J/N 32 dB that section 0 has taken
       at sample 4,096, and are blanked and counted on the prediction error. On L2 the same CW with
       section 0 disabled keeps them under the threshold, and nothing is blanked. L5 has no CW and a
       fixed threshold of 150. Outputs and the statistics sets of 1,024-sample windows are bit-exact.
     - Pulse blanker, DC removal
   * - ``aj::test_gain_loop_band_edges``
     - gain loop at ``gw`` = 7 and ``target`` = 8 on a pattern that repeats every 128 samples, so that
       every window counts exactly 7, 9 and 6 components on L1, L2 and L5. The codes of L1 and L2
       hold at 150 and L5 steps up. Outputs and ``STATE`` are bit-exact.
     - Gain and requantization
   * - ``aj::test_release_ratio_edge``
     - section 0 alone at ``pow_shift`` = 0, ``engage_ratio`` = 0 and ``release_ratio`` = 1, so
       that both envelopes equal the envelope of the current sample. L1 sees impulses 50 samples apart
       and engages once with no release, because between the impulses both envelopes are zero. L2 has
       noise bursts and L5 noise. Outputs, ``STATE`` and the event registers of section 0 are
       bit-exact.
     - Notch cascade

Random tests
------------

``aj::test_random_101`` to ``aj::test_random_606`` (six seeds) each play 12,000 strobes of noise with a random mix of CW, CW switched on mid-run, swept CW, pulse pairs, DC and
clipping on each band. Every field of every band starts random within its register range, and about
one commit per 10,000 cycles stages new random configurations for a random band mask, with or
without ``LOAD_GAIN``, sometimes followed by a ``STATS_WINDOW`` write. The strobes are mostly nine or
ten cycles apart, with longer gaps and strobes that come too soon. After every statistics latch the
sequencer reads the whole set, ``STATUS`` (then clears it), ``STATE`` and the event registers of all
nine sections. Every output sample, every set, every event register and ``STATE`` read, each
``STATUS`` read and ``irq_o`` against it are checked.

Review cases
------------

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - case
     - covered by
     - note
   * - AJ1
     - model ``test_run_bound_and_continuous`` and ``test_adaptive_floor_reseeded_ends_a_steady_run``,
       ``aj::test_status_and_irq`` (a fixed-threshold run past ``max_run``), and the random tests
     - bit-exact against the RTL
   * - AJ2
     - model ``test_engage_event_index``, ``aj::test_events``
     - the shift itself is measured through ``cph_top`` by the performance tests
   * - AJ3
     - model ``test_blanked_samples_do_not_open_the_notch``, bit-exact streams with pulses and tones
       together
     -
   * - AJ4
     - model ``test_cw_notch_depth_from_zero_precision``
     - the write-back timing is an assertion of the RTL
   * - AJ5
     - the performance tests
     -

Known issues
------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - test
     - issue
   * - model ``test_cw_zero_converges_at_reset`` at J/N 20 dB
     - The gradient noise of ``mu_shift`` = 10 moves the zero of section 0 up to 5.1e-3 from the tone
       between samples 10,000 and 20,000, against 1e-3. The notch output is within 0.5 dB of the noise
       all the same.
   * - model ``test_zero_stays_inside_bound_at_reset`` in the CW runs
     - Noise alone keeps every zero inside 1 + 2^-7. With a CW every section adapts on the tone
       while section 0 is still disengaged, and each zero overshoots to ``|z0|`` = 1.04 to 1.06 while
       it acquires it. Sections 1 and 2 then stay at 1.02 to 1.03 on the output of section 0. Both are
       past the pole's limit of 1 + 2^-6, and only section 0 settles inside the bound.
   * - model ``test_one_cw_engages_section_0_only_at_reset`` at J/N 50 dB
     - Section 1 starts its dwell when section 0 engages, but its ``ain`` still holds the removed tone
       after ``min_dwell`` = 4,096 samples at ``pow_shift`` = 10 (``ain / aout`` = 5.7 against an
       engage ratio of 3). It engages 4,098 samples after section 0 and releases 4,097 samples later.
       At J/N 35 dB the ratio is 1.9 and the check passes.
