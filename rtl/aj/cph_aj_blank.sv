`include "cph_assert.svh"

module cph_aj_blank
  import cph_aj_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          frame_i,
    input  frame_ctrl_t                   frame_ctrl_i,
    input  band_cfg_t      [NumBands-1:0] cfg_i,
    input  adc_iq_t        [NumBands-1:0] sample_i,
    input  logic           [NumBands-1:0] clipped_i,
    input  first_section_t [NumBands-1:0] first_i,
    output blank_out_t     [NumBands-1:0] out_o,
    output logic           [NumBands-1:0] post_active_o,
    output logic           [NumBands-1:0] continuous_o,
    output blank_stats_t   [NumBands-1:0] stats_o
);

  // band n takes its configuration in step 2 n and enters the entry pipeline in step 2 n + 1
  localparam int unsigned BandSpacing = 2;
  localparam int unsigned EntryStages = 8;
  localparam int unsigned Steps = BandSpacing * (NumBands - 1) + EntryStages + 1;
  localparam int unsigned DecisionStep = 3;
  localparam int unsigned LineDepth = MaxPre + 1;
  localparam int unsigned MagWidth = AdcWidth;
  localparam int unsigned FactorWidth = 8;
  localparam int unsigned FactorFrac = 4;
  localparam int unsigned ProductWidth = FloorWidth + FactorWidth;
  localparam int unsigned FloorDiffWidth = FloorWidth + 1;
  localparam int unsigned HoldoffWidth = $clog2(PulseHoldoff) + 1;
  localparam logic [RunWidth-1:0] MaxRunMin = RunWidth'(2);
  localparam int unsigned QuietWidth = 6;
  localparam logic [QuietWidth-1:0] QuietEnd = QuietWidth'(32);

  // prediction error and pole
  localparam int unsigned DiffWidth = NotchWidth + 1;
  localparam int unsigned ShiftWidth = 4;
  localparam int unsigned MaxPoleShift = 12;
  localparam int unsigned ErrorRound = 3;
  localparam int unsigned RoundedEnvWidth = NotchWidth + 1;

  // unit gain of the predictor on a hit
  localparam int unsigned SquareWidth = 2 * ZeroProductWidth;
  localparam int unsigned EpsWidth = SquareWidth + 1;
  localparam int unsigned UnitSquare = 2 * CoefFrac;
  localparam int unsigned EpsLimit = UnitSquare - 3;
  localparam int unsigned EpsShift = 12;
  localparam int unsigned HoldGainFrac = 20;
  localparam int unsigned HoldGainWidth = HoldGainFrac + 1;
  localparam int unsigned E20Width = EpsLimit - EpsShift + 2;
  localparam int unsigned E20SquareWidth = 2 * (EpsLimit - EpsShift) + 1;
  localparam int unsigned E2Width = E20SquareWidth - HoldGainFrac;
  localparam int unsigned E3ProductWidth = E2Width + 1 + E20Width;
  localparam int unsigned E3Width = E3ProductWidth - HoldGainFrac;
  localparam int unsigned TripleWidth = E2Width + 1;
  localparam int unsigned TripleShift = 3;
  localparam int unsigned QuintupleShift = 4;
  localparam int unsigned GainSumWidth = HoldGainWidth + QuintupleShift + 1;
  localparam int unsigned HoldTapWidth = FeedbackWidth - 1;
  localparam int unsigned HoldProductWidth = HoldTapWidth + HoldGainWidth;
  localparam int unsigned HoldRoundedWidth = HoldProductWidth - HoldGainFrac;

  localparam logic [EnvWidth-1:0] EnvMax = '1;
  localparam logic signed [EpsWidth-1:0] EpsUnit = EpsWidth'(1) << UnitSquare;
  localparam logic signed [EpsWidth-1:0] E20Max = EpsWidth'(1) << (EpsLimit - EpsShift);
  localparam logic signed [EpsWidth-1:0] E20Min = -E20Max;
  localparam logic [HoldGainWidth-1:0] HoldGainUnit = HoldGainWidth'(1) << HoldGainFrac;
  localparam logic signed [HoldProductWidth-1:0] HoldHalf =
      HoldProductWidth'(1) << (HoldGainFrac - 1);

  typedef struct packed {
    logic  valid;
    band_t band;
    logic  parity;
  } entry_tag_t;

  typedef struct packed {
    logic signed [SquareWidth-1:0] i;
    logic signed [SquareWidth-1:0] q;
  } zero_square_t;

  typedef struct packed {
    logic signed [HoldProductWidth-1:0] i;
    logic signed [HoldProductWidth-1:0] q;
  } hold_product_t;

  function automatic logic [MagWidth-1:0] magnitude(logic signed [AdcWidth-1:0] value);
    return value[AdcWidth-1] ? MagWidth'(-value) : MagWidth'(value);
  endfunction

  // step_q[s] is high in cycle a + 2 + s of accepted strobe a
  logic [Steps-1:0] step_q;
  logic             parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q   <= '0;
      parity_q <= 1'b0;
    end else begin
      step_q <= {step_q[Steps-2:0], frame_i};
      if (frame_i) begin
        parity_q <= !parity_q;
      end
    end
  end

  logic window_last;
  logic window_restart;

  assign window_last = frame_ctrl_i.window_last;
  assign window_restart = frame_ctrl_i.window_restart;

  // per-band entry state
  adc_iq_t                               sample_line_q    [NumBands] [LineDepth+1];
  logic         [    NumBands-1:0]       clipped_q;
  logic         [   LineDepth-1:0]       hit_line_q       [NumBands];
  band_cfg_t    [    NumBands-1:0]       cfg_q;
  logic         [    NumBands-1:0]       window_last_q;
  logic         [    NumBands-1:0]       window_restart_q;
  logic         [    NumBands-1:0]       enabled_q;
  logic         [    NumBands-1:0]       turned_on;
  logic         [    NumBands-1:0]       bound_changed;
  logic         [  FloorWidth-1:0]       floor_q          [NumBands];
  logic         [    RunWidth-1:0]       run_q            [NumBands];
  logic         [  QuietWidth-1:0]       quiet_q          [NumBands];
  logic         [ ExtendWidth-1:0]       post_entry_q     [NumBands];
  logic         [HoldoffWidth-1:0]       holdoff_q        [NumBands];
  logic         [    NumBands-1:0]       over_last_q;
  predictor_t                            predictor_q      [NumBands];
  notch_iq_t                             tap_q            [NumBands];
  logic         [            31:0]       pulse_count_q    [NumBands];
  logic         [    NumBands-1:0]       continuous_q;
  blank_stats_t [    NumBands-1:0]       stats_q;
  logic         [    NumBands-1:0][31:0] blanked_next;

  for (genvar b = 0; b < NumBands; b++) begin : g_band
    // a commit that turns the blanker on clears the entry state before the frame
    assign turned_on[b] = frame_ctrl_i.commit[b] && cfg_i[b].ctrl.blank_en && !enabled_q[b];

    // read in step 2 b, before cfg_q takes the new configuration
    assign bound_changed[b] = frame_ctrl_i.commit[b] && cfg_i[b].ctrl.blank_en &&
        cfg_q[b].ctrl.blank_en && (cfg_i[b].pre != cfg_q[b].pre ||
        cfg_i[b].post != cfg_q[b].post || cfg_i[b].max_run != cfg_q[b].max_run);

    // DC removal holds after an entry with a hit or with the post counter left running
    assign post_active_o[b] = (post_entry_q[b] != '0) || hit_line_q[b][0];
    assign continuous_o[b] = continuous_q[b];

    `CPH_COVER(BlankerTurnedOn, step_q[0] && turned_on[b])
    `CPH_ASSERT(TurnedOnIdle, step_q[0] && turned_on[b] |-> !cfg_q[b].ctrl.blank_en)
  end

  // entry pipeline, one band every other cycle
  entry_tag_t entry_tag;
  entry_tag_t tag_q[1:EntryStages-1];

  always_comb begin
    entry_tag = '0;
    for (int n = 0; n < NumBands; n++) begin
      if (step_q[BandSpacing*n+1]) begin
        entry_tag.valid = 1'b1;
        entry_tag.band  = band_t'(n);
      end
    end
    entry_tag.parity = parity_q;
  end

  // P0 and P1: the complex product z18 q16 on two real multipliers
  band_t                                  multiply_band;
  logic                                   multiply_second;
  rounded_zero_t                          multiply_zero;
  notch_iq_t                              multiply_tap;
  logic signed   [  ZeroProductWidth-1:0] operand_a;
  logic signed   [  ZeroProductWidth-1:0] operand_b;
  logic signed   [        NotchWidth-1:0] operand_c;
  logic signed   [        NotchWidth-1:0] operand_d;
  logic signed   [FilterProductWidth-1:0] product_a_q;
  logic signed   [FilterProductWidth-1:0] product_b_q;
  logic signed   [FilterProductWidth-1:0] held_a_q;
  logic signed   [FilterProductWidth-1:0] held_b_q;

  assign multiply_second = !entry_tag.valid;
  assign multiply_band   = entry_tag.valid ? entry_tag.band : tag_q[1].band;

  always_comb begin
    multiply_zero = first_i[multiply_band].z;
    if (!cfg_q[multiply_band].ctrl.notch_en[0]) begin
      multiply_zero = '0;
    end
    multiply_tap = tap_q[multiply_band];

    // zi ti and zq tq first, then zi tq and zq ti
    operand_a = multiply_zero.i;
    operand_b = multiply_zero.q;
    operand_c = multiply_second ? multiply_tap.q : multiply_tap.i;
    operand_d = multiply_second ? multiply_tap.i : multiply_tap.q;
  end

  always_ff @(posedge clk_i) begin
    product_a_q <= FilterProductWidth'(operand_a) * FilterProductWidth'(operand_c);
    product_b_q <= FilterProductWidth'(operand_b) * FilterProductWidth'(operand_d);
    held_a_q    <= product_a_q;
    held_b_q    <= product_b_q;
  end

  // G0 to G4, beside P0 to P4: the unit-gain scale gu of the zero
  zero_square_t                       zero_square_q;
  logic signed  [      EpsWidth-1:0] eps_sum;
  logic signed  [      EpsWidth-1:0] eps_scaled;
  logic signed  [      E20Width-1:0] e20_q;
  logic signed  [      E20Width-1:0] e20_2_q;
  logic signed  [      E20Width-1:0] e20_3_q;
  logic         [E20SquareWidth-1:0] e20_square;
  logic         [       E2Width-1:0] e2_q;
  logic signed  [E3ProductWidth-1:0] e3_product;
  logic signed  [       E3Width-1:0] e3_q;
  logic         [   TripleWidth-1:0] e2_triple_q;
  logic signed  [  GainSumWidth-1:0] gain_sum;
  logic         [ HoldGainWidth-1:0] hold_gain_q;

  assign eps_sum = EpsUnit - EpsWidth'(zero_square_q.i) - EpsWidth'(zero_square_q.q);
  assign eps_scaled = eps_sum >>> EpsShift;
  assign e20_square = E20SquareWidth'(E20SquareWidth'(e20_q) * E20SquareWidth'(e20_q));
  assign e3_product = E3ProductWidth'($signed({1'b0, e2_q})) * E3ProductWidth'(e20_2_q);

  // (5 e3) >>> 4 joins the sum at four more fraction bits, so the scale is one adder tree
  assign gain_sum = (GainSumWidth'(HoldGainUnit) << QuintupleShift) +
      (GainSumWidth'(e20_3_q >>> 1) << QuintupleShift) +
      (GainSumWidth'(e2_triple_q >> TripleShift) << QuintupleShift) + GainSumWidth'(e3_q) +
      (GainSumWidth'(e3_q) << 2);

  always_ff @(posedge clk_i) begin
    zero_square_q.i <= SquareWidth'(multiply_zero.i) * SquareWidth'(multiply_zero.i);
    zero_square_q.q <= SquareWidth'(multiply_zero.q) * SquareWidth'(multiply_zero.q);

    if (eps_scaled > E20Max) begin
      e20_q <= E20Width'(E20Max);
    end else if (eps_scaled < E20Min) begin
      e20_q <= E20Width'(E20Min);
    end else begin
      e20_q <= E20Width'(eps_scaled);
    end

    e2_q    <= E2Width'(e20_square >> HoldGainFrac);
    e20_2_q <= e20_q;

    e3_q        <= E3Width'(e3_product >>> HoldGainFrac);
    e2_triple_q <= TripleWidth'(e2_q) + (TripleWidth'(e2_q) << 1);
    e20_3_q     <= e20_2_q;

    hold_gain_q <= HoldGainWidth'(gain_sum >>> QuintupleShift);
  end

  // P2: prediction and the rounded product
  logic signed [RoundSumWidth-1:0] pred_sum_i;
  logic signed [RoundSumWidth-1:0] pred_sum_q;
  logic signed [RoundSumWidth-1:0] feedback_sum_i;
  logic signed [RoundSumWidth-1:0] feedback_sum_q;
  notch_iq_t                       pred_q;
  feedback_t                       feedback_q;

  assign pred_sum_i = RoundSumWidth'(held_a_q) - RoundSumWidth'(held_b_q) + PredHalf;
  assign pred_sum_q = RoundSumWidth'(product_a_q) + RoundSumWidth'(product_b_q) + PredHalf;
  assign feedback_sum_i = RoundSumWidth'(held_a_q) - RoundSumWidth'(held_b_q) + FeedbackHalf;
  assign feedback_sum_q = RoundSumWidth'(product_a_q) + RoundSumWidth'(product_b_q) + FeedbackHalf;

  always_ff @(posedge clk_i) begin
    pred_q.i     <= saturate_sample(PredWideWidth'(pred_sum_i >>> PredRound));
    pred_q.q     <= saturate_sample(PredWideWidth'(pred_sum_q >>> PredRound));
    feedback_q.i <= FeedbackWidth'(feedback_sum_i >>> FeedbackRound);
    feedback_q.q <= FeedbackWidth'(feedback_sum_q >>> FeedbackRound);
  end

  // P3: prediction error, predictor errors for a hit and a pass, floor product
  band_t                          band3;
  adc_iq_t                        sample3;
  notch_iq_t                      x3;
  logic signed [   DiffWidth-1:0] error_wide_i;
  logic signed [   DiffWidth-1:0] error_wide_q;
  notch_iq_t                      prediction_error;
  logic        [    MagWidth-1:0] mag_i;
  logic        [    MagWidth-1:0] mag_q;
  magnitude_t                     error_magnitude_q;
  error_t                         error_pass_q;
  feedback_t                      feedback3_q;
  logic        [    EnvWidth-1:0] envelope_q;
  logic                           clipped3_q;
  logic        [ProductWidth-1:0] product_q;

  assign band3 = tag_q[3].band;
  assign sample3 = sample_line_q[band3][0];
  assign x3.i = NotchWidth'(sample3.i) <<< NotchFrac;
  assign x3.q = NotchWidth'(sample3.q) <<< NotchFrac;
  assign error_wide_i = DiffWidth'(x3.i) - DiffWidth'(pred_q.i);
  assign error_wide_q = DiffWidth'(x3.q) - DiffWidth'(pred_q.q);
  assign prediction_error.i = saturate_sample(PredWideWidth'(error_wide_i));
  assign prediction_error.q = saturate_sample(PredWideWidth'(error_wide_q));
  assign mag_i = magnitude(sample3.i);
  assign mag_q = magnitude(sample3.q);

  always_ff @(posedge clk_i) begin
    error_magnitude_q.i <= sample_magnitude(prediction_error.i);
    error_magnitude_q.q <= sample_magnitude(prediction_error.q);
    error_pass_q.i <= ErrorWidth'($signed({x3.i, TapRound'(0)})) - ErrorWidth'(feedback_q.i);
    error_pass_q.q <= ErrorWidth'($signed({x3.q, TapRound'(0)})) - ErrorWidth'(feedback_q.q);
    feedback3_q <= feedback_q;
    envelope_q <= (mag_i > mag_q) ? mag_i + (mag_q >> 1) : mag_q + (mag_i >> 1);
    clipped3_q <= clipped_q[band3];
    product_q <= floor_q[band3] * cfg_q[band3].factor;
  end

  // P4: envelope of xd, or of the prediction error once section 0 is engaged
  band_t                           band4;
  logic                            cancel;
  logic      [RoundedEnvWidth-1:0] error_envelope;
  logic      [       EnvWidth-1:0] error_level;
  logic      [       EnvWidth-1:0] level_q;
  error_t                          error_pass4_q;
  feedback_t                       feedback4_q;
  logic                            clipped4_q;
  logic      [   ProductWidth-1:0] product4_q;

  assign band4 = tag_q[4].band;
  assign cancel = first_i[band4].en && cfg_q[band4].ctrl.notch_en[0];
  assign error_envelope = (RoundedEnvWidth'(sample_envelope(
      error_magnitude_q
  )) + RoundedEnvWidth'(1 << (ErrorRound - 1))) >> ErrorRound;
  assign error_level = (error_envelope > RoundedEnvWidth'(EnvMax)) ? EnvMax :
      EnvWidth'(error_envelope);

  always_ff @(posedge clk_i) begin
    level_q       <= cancel ? error_level : envelope_q;
    error_pass4_q <= error_pass_q;
    feedback4_q   <= feedback3_q;
    clipped4_q    <= clipped3_q;
    product4_q    <= product_q;
  end

  // P5: thresholds, episode bound, hit and pulse start
  band_t                      band5;
  band_cfg_t                  hit_cfg;
  logic      [  RunWidth-1:0] max_run;
  logic                       over_now;
  logic                       over_twice;
  logic                       over;
  logic                       raw;
  logic                       quiet;
  logic      [QuietWidth-1:0] quiet_next;
  logic                       episode_over;
  logic      [    RunWidth:0] run_plus;
  logic                       run_full;
  logic      [  RunWidth-1:0] run_limit;
  logic      [  RunWidth-1:0] run_next;
  logic                       hit;
  logic                       strong_hit;
  logic                       trip;
  logic                       frozen;
  logic                       pulse_start;

  assign band5   = tag_q[5].band;
  assign hit_cfg = cfg_q[band5];
  assign max_run = (hit_cfg.max_run < MaxRunMin) ? MaxRunMin : hit_cfg.max_run;

  always_comb begin
    if (hit_cfg.ctrl.fixed_mode) begin
      over_now   = level_q > hit_cfg.fixed_threshold;
      over_twice = {1'b0, level_q} > {hit_cfg.fixed_threshold, 1'b0};
    end else begin
      over_now   = ProductWidth'({level_q, (FloorFrac + FactorFrac)'(0)}) > product4_q;
      over_twice = ProductWidth'({level_q, (FloorFrac + FactorFrac - 1)'(0)}) > product4_q;
    end

    // adaptive mode needs this and the last sample over the threshold
    over     = over_now && (hit_cfg.ctrl.fixed_mode || over_last_q[band5]);
    raw      = hit_cfg.ctrl.blank_en && (over || (hit_cfg.ctrl.clip_blank && clipped4_q));

    // an episode ends on its 32nd quiet sample in a row
    quiet        = !raw && (post_entry_q[band5] == '0);
    quiet_next   = '0;
    if (quiet) begin
      quiet_next = (quiet_q[band5] == QuietEnd) ? QuietEnd : quiet_q[band5] + QuietWidth'(1);
    end
    episode_over = (quiet_next == QuietEnd) || ((run_q[band5] == '0) && !raw);

    // only a raw sample takes the run to max_run, so a long quiet tail never trips
    run_plus  = {1'b0, run_q[band5]} + (RunWidth + 1)'(1);
    run_full  = run_plus >= {1'b0, max_run};
    run_limit = raw ? max_run : max_run - RunWidth'(1);
    if (episode_over) begin
      run_next = '0;
    end else if (run_q[band5] == max_run) begin
      run_next = max_run;
    end else if (run_plus >= {1'b0, run_limit}) begin
      run_next = run_limit;
    end else begin
      run_next = RunWidth'(run_plus);
    end
    hit  = raw && !run_full;
    trip = raw && (run_q[band5] == max_run - RunWidth'(1));

    frozen      = hit || (post_entry_q[band5] != '0);
    strong_hit  = hit && (over_twice || (hit_cfg.ctrl.clip_blank && clipped4_q));
    pulse_start = strong_hit && (holdoff_q[band5] == '0);
  end

  logic                             hit_q;
  logic                             trip_q;
  logic                             frozen_q;
  logic                             pulse_start_q;
  logic signed [FloorDiffWidth-1:0] floor_diff_q;
  logic        [    FloorWidth-1:0] floor_seed_q;
  error_t                           error_q;
  feedback_t                        feedback5_q;
  hold_product_t                    hold_product_q;

  always_ff @(posedge clk_i) begin
    hit_q         <= hit;
    trip_q        <= trip;
    frozen_q      <= frozen;
    pulse_start_q <= pulse_start;
    floor_seed_q  <= {level_q, FloorFrac'(0)};
    floor_diff_q  <= $signed({1'b0, level_q, FloorFrac'(0)}) - $signed({1'b0, floor_q[band5]});
    error_q       <= error_pass4_q;
    feedback5_q   <= feedback4_q;

    hold_product_q.i <= HoldProductWidth'($signed(feedback4_q.i[HoldTapWidth-1:0])) *
        HoldProductWidth'($signed({1'b0, hold_gain_q}));
    hold_product_q.q <= HoldProductWidth'($signed(feedback4_q.q[HoldTapWidth-1:0])) *
        HoldProductWidth'($signed({1'b0, hold_gain_q}));
  end

  // P6: predictor, floor and pulse count
  band_t                                band6;
  band_cfg_t                            update_cfg;
  logic        [      ShiftWidth-1:0] pole_shift;
  logic signed [HoldRoundedWidth-1:0] hold_i;
  logic signed [HoldRoundedWidth-1:0] hold_q;
  predictor_t                           predictor_next;
  logic        [      FloorWidth-1:0] floor_next;
  logic        [                31:0] pulse_next;

  assign band6 = tag_q[6].band;
  assign update_cfg = cfg_q[band6];

  always_comb begin
    pole_shift = update_cfg.pole_shift;
    if (update_cfg.pole_shift == '0) begin
      pole_shift = ShiftWidth'(1);
    end else if (update_cfg.pole_shift > ShiftWidth'(MaxPoleShift)) begin
      pole_shift = ShiftWidth'(MaxPoleShift);
    end

    // a trip seeds x3 << 8, which is the pass update taken without a shift
    if (trip_q) begin
      pole_shift = '0;
    end

    hold_i = HoldRoundedWidth'((hold_product_q.i + HoldHalf) >>> HoldGainFrac);
    hold_q = HoldRoundedWidth'((hold_product_q.q + HoldHalf) >>> HoldGainFrac);

    if (hit_q) begin
      predictor_next.i = saturate_predictor(PredictorSumWidth'(hold_i));
      predictor_next.q = saturate_predictor(PredictorSumWidth'(hold_q));
    end else begin
      predictor_next.i = saturate_predictor(
          PredictorSumWidth'(feedback5_q.i) + PredictorSumWidth'(error_q.i >>> pole_shift));
      predictor_next.q = saturate_predictor(
          PredictorSumWidth'(feedback5_q.q) + PredictorSumWidth'(error_q.q >>> pole_shift));
    end
  end

  assign floor_next = floor_q[band6] + FloorWidth'(floor_diff_q >>> update_cfg.floor_shift);
  assign pulse_next = (window_restart_q[band6] ? '0 : pulse_count_q[band6]) + 32'(pulse_start_q);

  // P7: the rounded predictor for the next frame
  band_t band7;

  assign band7 = tag_q[7].band;

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumBands; n++) begin
        sample_line_q[n] <= '{default: '0};
        hit_line_q[n]    <= '0;
        floor_q[n]       <= FloorFullScale;
        run_q[n]         <= '0;
        quiet_q[n]       <= '0;
        post_entry_q[n]  <= '0;
        holdoff_q[n]     <= '0;
        predictor_q[n]   <= '0;
        tap_q[n]         <= '0;
        pulse_count_q[n] <= '0;
      end
      tag_q            <= '{default: '0};
      clipped_q        <= '0;
      cfg_q            <= {NumBands{BandCfgReset}};
      window_last_q    <= '0;
      window_restart_q <= '0;
      enabled_q        <= {NumBands{BandCfgReset.ctrl.blank_en}};
      over_last_q      <= '0;
      continuous_q     <= '0;
      stats_q          <= '0;
    end else begin
      tag_q[1] <= entry_tag;
      for (int k = 2; k < EntryStages; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
      continuous_q <= '0;

      // sample and configuration
      for (int n = 0; n < NumBands; n++) begin
        if (step_q[0]) begin
          sample_line_q[n][0] <= sample_i[n];
          for (int j = 1; j <= LineDepth; j++) begin
            sample_line_q[n][j] <= sample_line_q[n][j-1];
          end
          clipped_q[n] <= clipped_i[n];
          enabled_q[n] <= cfg_i[n].ctrl.blank_en;
        end
        if (step_q[BandSpacing*n]) begin
          cfg_q[n]            <= cfg_i[n];
          window_last_q[n]    <= window_last;
          window_restart_q[n] <= window_restart;
        end
      end

      if (tag_q[5].valid) begin
        hit_line_q[band5] <= {hit_line_q[band5][LineDepth-2:0], hit};
        if (hit_cfg.ctrl.blank_en) begin
          run_q[band5]       <= run_next;
          quiet_q[band5]     <= quiet_next;
          over_last_q[band5] <= over_now;
          if (hit) begin
            post_entry_q[band5] <= hit_cfg.post;
          end else if (post_entry_q[band5] != '0) begin
            post_entry_q[band5] <= post_entry_q[band5] - ExtendWidth'(1);
          end
          if (strong_hit) begin
            holdoff_q[band5] <= HoldoffWidth'(PulseHoldoff);
          end else if (holdoff_q[band5] != '0) begin
            holdoff_q[band5] <= holdoff_q[band5] - HoldoffWidth'(1);
          end
        end
      end

      if (tag_q[6].valid) begin
        continuous_q[band6]  <= trip_q;
        pulse_count_q[band6] <= window_last_q[band6] ? '0 : pulse_next;
        if (window_last_q[band6]) begin
          stats_q[band6].pulses <= pulse_next;
        end
        if (update_cfg.ctrl.blank_en) begin
          predictor_q[band6] <= predictor_next;
        end
        if (trip_q) begin
          floor_q[band6] <= floor_seed_q;
        end else if (update_cfg.ctrl.blank_en && !update_cfg.ctrl.fixed_mode && !frozen_q) begin
          floor_q[band6] <= floor_next;
        end
      end

      if (tag_q[7].valid && cfg_q[band7].ctrl.blank_en) begin
        tap_q[band7].i <= round_tap(predictor_q[band7].i);
        tap_q[band7].q <= round_tap(predictor_q[band7].q);
      end

      // the clear comes last, but no write of an earlier frame can meet it
      if (step_q[0]) begin
        for (int n = 0; n < NumBands; n++) begin
          if (turned_on[n]) begin
            floor_q[n]      <= FloorFullScale;
            run_q[n]        <= '0;
            quiet_q[n]      <= '0;
            post_entry_q[n] <= '0;
            holdoff_q[n]    <= '0;
            over_last_q[n]  <= 1'b0;
            predictor_q[n]  <= '0;
            tap_q[n]        <= '0;
          end
        end
      end

      // A new pre, post or max_run ends the open episode. The clear waits for step 2 n, because
      // band 2 writes its entry state of the frame before in step 1 when strobes are 9 cycles apart.
      for (int n = 0; n < NumBands; n++) begin
        if (step_q[BandSpacing*n] && bound_changed[n]) begin
          run_q[n]   <= '0;
          quiet_q[n] <= '0;
        end
      end

      // decision statistics
      if (step_q[DecisionStep+1] && window_last) begin
        for (int n = 0; n < NumBands; n++) begin
          stats_q[n].blanked <= blanked_next[n];
        end
      end
    end
  end

  // decision
  localparam int unsigned DecidedWidth = $clog2(DecisionLag + 1);

  logic [DecidedWidth-1:0] decided_q;
  logic                    decision_live;

  // the first DecisionLag frames decide samples before sample 0, which are never blanked
  assign decision_live = (decided_q == DecidedWidth'(DecisionLag));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= '0;
    end else if (step_q[DecisionStep] && !decision_live) begin
      decided_q <= decided_q + DecidedWidth'(1);
    end
  end

  `CPH_ASSERT(DecidedBound, decided_q <= DecidedWidth'(DecisionLag))

  for (genvar b = 0; b < NumBands; b++) begin : g_decision
    band_cfg_t                    cfg;
    logic       [            3:0] pre;
    logic       [  LineDepth-1:0] ahead;
    logic                         blank;
    logic       [ExtendWidth-1:0] post_decision_q;
    blank_out_t                   out_q;
    logic       [           31:0] blanked_count_q;

    assign cfg = cfg_i[b];
    assign pre = (cfg.pre > 4'(MaxPre)) ? 4'(MaxPre) : cfg.pre;

    // hit_line_q[b][j] holds the hit of sample m + j of decision sample m
    assign ahead[0] = hit_line_q[b][LineDepth-1];
    for (genvar j = 1; j < LineDepth; j++) begin : g_ahead
      assign ahead[j] = hit_line_q[b][LineDepth-1-j] && (4'(j) <= pre);
    end

    assign blank           = decision_live && ((post_decision_q != '0) || (|ahead));
    assign blanked_next[b] = (window_restart ? '0 : blanked_count_q) + 32'(out_q.blank);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        post_decision_q <= '0;
        out_q           <= '0;
        blanked_count_q <= '0;
      end else begin
        if (step_q[DecisionStep]) begin
          out_q.sample <= sample_line_q[b][LineDepth];
          out_q.blank  <= blank;
          if (hit_line_q[b][LineDepth-1]) begin
            post_decision_q <= cfg.post;
          end else if (post_decision_q != '0) begin
            post_decision_q <= post_decision_q - ExtendWidth'(1);
          end
        end
        if (step_q[DecisionStep+1]) begin
          blanked_count_q <= window_last ? '0 : blanked_next[b];
        end
      end
    end

    assign out_o[b] = out_q;

    `CPH_ASSERT(HoldoffBound, holdoff_q[b] <= HoldoffWidth'(PulseHoldoff))
    `CPH_ASSERT(QuietBound, quiet_q[b] <= QuietEnd)
    `CPH_ASSERT(BoundClearApart,
                step_q[BandSpacing*b] && bound_changed[b] |-> !(tag_q[5].valid && band5 == band_t'(b)))
    `CPH_ASSERT(ContinuousPulse, continuous_q[b] |=> !continuous_q[b])
    `CPH_ASSERT(NoHitBeforeSampleZero,
                step_q[DecisionStep] && !decision_live |-> !ahead[0] && post_decision_q == '0)
    `CPH_COVER(FullLookAhead, step_q[DecisionStep] && pre == 4'(MaxPre) && hit_line_q[b][0])

`ifndef SYNTHESIS
    // window bound on the blank flags
    localparam int unsigned HistoryDepth = (1 << RunWidth) - 1 + (1 << ExtendWidth) - 1 + 31;
    localparam int unsigned HistoryWidth = $clog2(HistoryDepth + 1);
    localparam logic [HistoryWidth-1:0] HistoryLast = HistoryWidth'(HistoryDepth - 1);

    logic                    bound_history_q[HistoryDepth];
    logic [HistoryWidth-1:0] bound_head_q;
    logic [HistoryWidth-1:0] bound_tail;
    logic [HistoryWidth-1:0] bound_filled_q;
    logic [HistoryWidth-1:0] bound_count_q;
    logic [HistoryWidth-1:0] bound_limit_q;
    logic [HistoryWidth-1:0] bound_length;
    logic [HistoryWidth-1:0] bound_limit;
    logic [    RunWidth-1:0] bound_max_run;
    logic [             3:0] drain_q;
    logic                    old_post_q;
    logic                    old_hit;
    logic                    bound_restart;
    logic                    leaving;

    assign bound_max_run = (cfg.max_run > MaxRunMin) ? cfg.max_run : MaxRunMin;
    assign bound_length = HistoryWidth'(bound_max_run) + HistoryWidth'(cfg.post) + HistoryWidth'(31);
    assign bound_limit = HistoryWidth'(bound_max_run) - HistoryWidth'(1) + HistoryWidth'(pre) +
        HistoryWidth'(cfg.post);
    assign bound_tail = (bound_head_q >= bound_length) ? bound_head_q - bound_length :
        bound_head_q + HistoryWidth'(HistoryDepth) - bound_length;
    assign leaving = (bound_filled_q == bound_length) && bound_history_q[bound_tail];

    // The bound holds for one configuration. Hits entered before a commit stay in the line for
    // eight more decisions and their post extension may outlast them, so the window restarts
    // until both are gone.
    assign old_hit = frame_ctrl_i.commit[b] || (drain_q != '0);
    assign bound_restart = !cfg.ctrl.blank_en || old_hit || (old_post_q && post_decision_q != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bound_head_q   <= '0;
        bound_filled_q <= '0;
        bound_count_q  <= '0;
        bound_limit_q  <= '0;
        drain_q        <= '0;
        old_post_q     <= 1'b0;
      end else if (step_q[DecisionStep]) begin
        bound_head_q  <= (bound_head_q == HistoryLast) ? '0 : bound_head_q + HistoryWidth'(1);
        bound_limit_q <= bound_limit;
        if (bound_restart) begin
          bound_filled_q <= '0;
          bound_count_q  <= '0;
        end else begin
          bound_count_q <= bound_count_q + HistoryWidth'(blank) - HistoryWidth'(leaving);
          if (bound_filled_q != bound_length) begin
            bound_filled_q <= bound_filled_q + HistoryWidth'(1);
          end
        end

        if (frame_ctrl_i.commit[b]) begin
          drain_q <= 4'(LineDepth - 1);
        end else if (drain_q != '0) begin
          drain_q <= drain_q - 4'(1);
        end
        old_post_q <= ahead[0] ? old_hit : (old_post_q || frame_ctrl_i.commit[b]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (step_q[DecisionStep]) begin
        bound_history_q[bound_head_q] <= blank;
      end
    end

    `CPH_ASSERT(BlankWindow, bound_count_q <= bound_limit_q)
`endif

    logic unused_cfg;
    assign unused_cfg = ^{cfg, cfg_q[b]};
  end

  assign stats_o = stats_q;

  // checks
  logic [CyclesPerSample-2:0] frame_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_history_q <= '0;
    end else begin
      frame_history_q <= {frame_history_q[CyclesPerSample-3:0], frame_i};
    end
  end

  `CPH_ASSERT(FrameSpacing, frame_i |-> frame_history_q == '0)
  `CPH_ASSERT(OneBandEntering, $onehot0({step_q[5], step_q[3], step_q[1]}))
  `CPH_ASSERT(MultiplierShared, !(entry_tag.valid && tag_q[1].valid))
  `CPH_ASSERT(HitOnlyEnabled, tag_q[5].valid && hit |-> hit_cfg.ctrl.blank_en)
  `CPH_ASSERT(TripNeverHit, !(hit && trip))
  `CPH_ASSERT(RunWithinBound, tag_q[5].valid && hit_cfg.ctrl.blank_en |-> run_q[band5] <= max_run)

  // the hold multiplies take the rounded product one bit narrower than it is kept
  `CPH_ASSERT(HoldTapFits,
              tag_q[5].valid |-> feedback4_q.i[FeedbackWidth-1] == feedback4_q.i[HoldTapWidth-1] &&
                                 feedback4_q.q[FeedbackWidth-1] == feedback4_q.q[HoldTapWidth-1])

  // the blanker reads section 0 as the notch wrote it back in the frame before
  `CPH_ASSERT(FirstZeroOfLastFrame,
              entry_tag.valid |-> first_i[entry_tag.band].z_parity != entry_tag.parity)
  `CPH_ASSERT(FirstZeroHeld, tag_q[1].valid |-> first_i[tag_q[1].band].z_parity != tag_q[1].parity)
  `CPH_ASSERT(FirstEngageOfLastFrame,
              tag_q[4].valid |-> first_i[band4].en_parity != tag_q[4].parity)

  `CPH_COVER(EpisodeTripped, tag_q[5].valid && trip)
  `CPH_COVER(PulseStarted, tag_q[5].valid && pulse_start)
  `CPH_COVER(WeakHit, tag_q[5].valid && hit && !strong_hit)
  `CPH_COVER(PredictionErrorUsed, tag_q[4].valid && cancel)

  logic unused_ctrl;
  assign unused_ctrl = ^{frame_ctrl_i.load_gain, frame_ctrl_i.window_shift, hit_cfg, update_cfg, tag_q[2],
                         tag_q[3].valid, tag_q[3].parity, tag_q[5].parity, tag_q[6].parity,
                         tag_q[7].parity};

endmodule
