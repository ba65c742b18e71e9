`include "cph_assert.svh"

module cph_aj_notch_datapath
  import cph_aj_pkg::*;
#(
    parameter int unsigned TagWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          valid_i,
    input logic           [TagWidth-1:0] tag_i,
    input logic                          active_i,
    input section_in_t                   in_i,
    input section_state_t                state_i,
    input band_cfg_t                     cfg_i,

    output logic                     hist_valid_o,
    output logic      [TagWidth-1:0] hist_tag_o,
    output zero_t                    zero_o,
    output notch_iq_t                t2_o,
    output notch_iq_t                v1_o,

    output logic                            out_valid_o,
    output logic        [     TagWidth-1:0] out_tag_o,
    output section_in_t                     out_o,
    output logic        [EnvelopeWidth-1:0] ain_o,

    output logic                     aout_valid_o,
    output logic [     TagWidth-1:0] aout_tag_o,
    output logic [EnvelopeWidth-1:0] aout_o,

    output logic                        engage_valid_o,
    output logic       [  TagWidth-1:0] engage_tag_o,
    output predictor_t                  t_o,
    output logic                        en_o,
    output logic       [DwellWidth-1:0] dwell_o,
    output logic                        engage_o,
    output logic                        release_o
);

  localparam int unsigned Stages = 8;

  // error and gradient
  localparam int unsigned DiffWidth = NotchWidth + 1;
  localparam int unsigned GradientProductWidth = 2 * NotchWidth;
  localparam int unsigned GradientWidth = GradientProductWidth + 1;

  // zero step and bound
  localparam int unsigned StepScale = 24;
  localparam int unsigned StepWideWidth = GradientWidth + StepScale;
  localparam int unsigned StepWidth = ZeroWidth + 1;
  localparam int unsigned StepShiftWidth = 6;
  localparam int unsigned NormalizerShift = 2;
  localparam int unsigned SquareWidth = 2 * ZeroProductWidth;
  localparam int unsigned BoundWidth = SquareWidth + 1;
  localparam int unsigned UnitSquare = 2 * CoefFrac;
  localparam int unsigned MarginBase = 30;
  localparam int unsigned BoundShift = 10;

  // unit scale of a blanked sample
  localparam int unsigned EpsLimit = UnitSquare - 3;
  localparam int unsigned EpsShift = 12;
  localparam int unsigned UnitFrac = 20;
  localparam int unsigned E20Width = EpsLimit - EpsShift + 2;
  localparam int unsigned E2Width = 2 * (EpsLimit - EpsShift) - UnitFrac + 2;
  localparam int unsigned E3Width = 3 * (EpsLimit - EpsShift) - 2 * UnitFrac + 2;
  localparam int unsigned E3ProductWidth = E2Width + E20Width;
  localparam int unsigned E2TermShift = 3;
  localparam int unsigned E3TermShift = 4;
  localparam int unsigned ScaleWidth = UnitFrac + 1;
  localparam int unsigned ScaleSumWidth = ScaleWidth + E3TermShift;
  localparam int unsigned HoldTapWidth = FeedbackWidth - 1;
  localparam int unsigned HoldProductWidth = HoldTapWidth + ScaleWidth + 1;

  // envelopes and ratios
  localparam int unsigned ShiftWidth = 4;
  localparam int unsigned MaxPoleShift = 12;
  localparam int unsigned EnvScale = 12;
  localparam int unsigned EnvSumWidth = EnvelopeWidth + (1 << ShiftWidth);
  localparam int unsigned RatioWidth = 8;
  localparam int unsigned RatioFrac = 4;
  localparam int unsigned LevelWidth = EnvelopeWidth + RatioWidth;

  localparam logic signed [StepWidth-1:0] StepMax = {1'b0, {(StepWidth - 1) {1'b1}}};
  localparam logic signed [E20Width-1:0] E20Max = E20Width'(1 << (EpsLimit - EpsShift));
  localparam logic signed [E20Width-1:0] E20Min = -E20Max;
  localparam logic [ScaleSumWidth-1:0] ScaleUnit = ScaleSumWidth'(1 << (UnitFrac + E3TermShift));
  localparam logic signed [HoldProductWidth-1:0] HoldHalf = HoldProductWidth'(1 << (UnitFrac - 1));

  typedef struct packed {
    logic signed [ZeroProductWidth-1:0] i;
    logic signed [ZeroProductWidth-1:0] q;
  } coef_t;

  typedef struct packed {
    logic signed [FilterProductWidth-1:0] ii;
    logic signed [FilterProductWidth-1:0] qq;
    logic signed [FilterProductWidth-1:0] iq;
    logic signed [FilterProductWidth-1:0] qi;
  } filter_products_t;

  typedef struct packed {
    logic signed [GradientProductWidth-1:0] ii;
    logic signed [GradientProductWidth-1:0] qq;
    logic signed [GradientProductWidth-1:0] iq;
    logic signed [GradientProductWidth-1:0] qi;
  } gradient_products_t;

  typedef struct packed {
    logic signed [SquareWidth-1:0] i;
    logic signed [SquareWidth-1:0] q;
  } squares_t;

  typedef struct packed {
    logic signed [GradientWidth-1:0] i;
    logic signed [GradientWidth-1:0] q;
  } gradient_t;

  typedef struct packed {
    logic signed [StepWidth-1:0] i;
    logic signed [StepWidth-1:0] q;
  } step_t;

  typedef struct packed {
    logic signed [HoldProductWidth-1:0] i;
    logic signed [HoldProductWidth-1:0] q;
  } hold_products_t;

  typedef struct packed {
    logic [TagWidth-1:0]       tag;
    logic                      active;
    section_in_t               in;
    section_state_t            state;
    logic [ShiftWidth-1:0]     pole_shift;
    logic [ShiftWidth-1:0]     mu_shift;
    logic [ShiftWidth-1:0]     pow_shift;
    logic [RatioWidth-1:0]     engage_ratio;
    logic [RatioWidth-1:0]     release_ratio;
    logic [DwellWidth-1:0]     min_dwell;
    coef_t                     coef;
    notch_iq_t                 t16;
    magnitude_t                t2_magnitude;
    magnitude_t                v1_magnitude;
    filter_products_t          p_products;
    gradient_products_t        g_products;
    squares_t                  squares;
    logic [NotchWidth-1:0]     t2_envelope;
    logic [NotchWidth-1:0]     v1_envelope;
    logic [BoundWidth-1:0]     bound;
    logic                      dwell_done;
    logic [DwellWidth-1:0]     dwell_next;
    notch_iq_t                 pred;
    feedback_t                 feedback;
    gradient_t                 g;
    logic [StepShiftWidth-1:0] step_shift;
    logic                      over;
    notch_iq_t                 u;
    notch_iq_t                 v;
    error_t                    error;
    magnitude_t                u_magnitude;
    step_t                     step;
    zero_t                     bounded;
    magnitude_t                v_magnitude;
    logic [NotchWidth-1:0]     u_envelope;
    logic [EnvSumWidth-1:0]    ain_weighted;
    logic [NotchWidth-1:0]     v_envelope;
    logic [EnvSumWidth-1:0]    aout_weighted;
    logic [EnvelopeWidth-1:0]  ain_next;
    logic [EnvelopeWidth-1:0]  aout_next;
    logic [LevelWidth-1:0]     engage_level;
    logic [LevelWidth-1:0]     release_level;
    logic [BoundWidth-1:0]     eps_sum;
    logic [E20Width-1:0]       e20;
    logic [E2Width-1:0]        e2;
    logic [E3Width-1:0]        e3;
    logic [E2Width-1:0]        e2_term;
    logic [ScaleWidth-1:0]     gu;
    hold_products_t            hold_products;
  } visit_t;

  // zero step saturation and the leading one
  function automatic logic signed [StepWidth-1:0] saturate_step(
      logic signed [StepWideWidth-1:0] value);
    if (value[StepWideWidth-1:StepWidth-1] == '0 || value[StepWideWidth-1:StepWidth-1] == '1) begin
      return value[StepWidth-1:0];
    end
    return {value[StepWideWidth-1], {(StepWidth - 1) {!value[StepWideWidth-1]}}};
  endfunction

  function automatic logic signed [ZeroWidth-1:0] saturate_zero(logic signed [StepWidth-1:0] value);
    if (value[StepWidth-1] == value[StepWidth-2]) begin
      return value[ZeroWidth-1:0];
    end
    return {value[StepWidth-1], {(ZeroWidth - 1) {!value[StepWidth-1]}}};
  endfunction

  function automatic logic [ShiftWidth-1:0] leading_one(logic [NotchWidth-1:0] value);
    logic [ShiftWidth-1:0] index;
    index = '0;
    for (int b = 0; b < NotchWidth; b++) begin
      if (value[b]) begin
        index = ShiftWidth'(b);
      end
    end
    return index;
  endfunction

  // pipeline registers
  // Only the valid bits are reset. Each stage register holds the whole visit, and synthesis drops
  // the fields that no later stage reads.
  logic   [Stages:1] valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  visit_t            s1_q;
  visit_t            s2_q;
  visit_t            s3_q;
  visit_t            s4_q;
  visit_t            s5_q;
  visit_t            s6_q;
  visit_t            s7_q;
  visit_t            s8_q;
  /* verilator lint_on UNUSEDSIGNAL */
  visit_t            s0_d;
  visit_t            s1_d;
  visit_t            s2_d;
  visit_t            s3_d;
  visit_t            s4_d;
  visit_t            s5_d;
  visit_t            s6_d;
  visit_t            s7_d;

  // S0: visit, clamped shifts, rounded zero and predictor, regressor magnitudes
  always_comb begin
    s0_d               = '0;
    s0_d.tag           = tag_i;
    s0_d.active        = active_i;
    s0_d.in            = in_i;
    s0_d.state         = state_i;
    s0_d.pow_shift     = cfg_i.pow_shift;
    s0_d.engage_ratio  = cfg_i.engage_ratio;
    s0_d.release_ratio = cfg_i.release_ratio;
    s0_d.min_dwell     = cfg_i.min_dwell;

    s0_d.pole_shift    = cfg_i.pole_shift;
    if (cfg_i.pole_shift == '0) begin
      s0_d.pole_shift = ShiftWidth'(1);
    end else if (cfg_i.pole_shift > ShiftWidth'(MaxPoleShift)) begin
      s0_d.pole_shift = ShiftWidth'(MaxPoleShift);
    end
    s0_d.mu_shift       = (cfg_i.mu_shift == '0) ? ShiftWidth'(1) : cfg_i.mu_shift;

    s0_d.coef.i         = round_coef(state_i.z.i);
    s0_d.coef.q         = round_coef(state_i.z.q);
    s0_d.t16.i          = round_tap(state_i.t.i);
    s0_d.t16.q          = round_tap(state_i.t.q);
    s0_d.t2_magnitude.i = sample_magnitude(state_i.t2.i);
    s0_d.t2_magnitude.q = sample_magnitude(state_i.t2.q);
    s0_d.v1_magnitude.i = sample_magnitude(state_i.v1.i);
    s0_d.v1_magnitude.q = sample_magnitude(state_i.v1.q);
  end

  // S1: the ten products, regressor and error envelopes, bound and dwell
  always_comb begin
    s1_d = s1_q;

    s1_d.p_products.ii = FilterProductWidth'(s1_q.coef.i) * FilterProductWidth'(s1_q.t16.i);
    s1_d.p_products.qq = FilterProductWidth'(s1_q.coef.q) * FilterProductWidth'(s1_q.t16.q);
    s1_d.p_products.iq = FilterProductWidth'(s1_q.coef.i) * FilterProductWidth'(s1_q.t16.q);
    s1_d.p_products.qi = FilterProductWidth'(s1_q.coef.q) * FilterProductWidth'(s1_q.t16.i);

    s1_d.g_products.ii = GradientProductWidth'(s1_q.state.v1.i) *
        GradientProductWidth'(s1_q.state.t2.i);
    s1_d.g_products.qq = GradientProductWidth'(s1_q.state.v1.q) *
        GradientProductWidth'(s1_q.state.t2.q);
    s1_d.g_products.iq = GradientProductWidth'(s1_q.state.v1.i) *
        GradientProductWidth'(s1_q.state.t2.q);
    s1_d.g_products.qi = GradientProductWidth'(s1_q.state.v1.q) *
        GradientProductWidth'(s1_q.state.t2.i);

    s1_d.squares.i = SquareWidth'(s1_q.coef.i) * SquareWidth'(s1_q.coef.i);
    s1_d.squares.q = SquareWidth'(s1_q.coef.q) * SquareWidth'(s1_q.coef.q);

    s1_d.t2_envelope = sample_envelope(s1_q.t2_magnitude);
    s1_d.v1_envelope = sample_envelope(s1_q.v1_magnitude);

    // one's complement of 2^32 + 2^(30 - m), so that the bound test is the sign of one sum
    s1_d.bound = ~((BoundWidth'(1) << UnitSquare) |
                   (BoundWidth'(1) << (MarginBase - 32'(s1_q.pole_shift))));

    s1_d.dwell_done = s1_q.state.dwell >= s1_q.min_dwell;
    s1_d.dwell_next = (&s1_q.state.dwell) ? s1_q.state.dwell : s1_q.state.dwell + 1'b1;
  end

  // S2: complex sums, prediction, bound test, step shift, unit deviation
  logic signed [RoundSumWidth-1:0] pred_i;
  logic signed [RoundSumWidth-1:0] pred_q;
  logic signed [RoundSumWidth-1:0] feedback_i;
  logic signed [RoundSumWidth-1:0] feedback_q;
  logic signed [   BoundWidth-1:0] bound_sum;
  logic        [   NotchWidth-1:0] normalizer;

  always_comb begin
    s2_d = s2_q;

    pred_i = RoundSumWidth'(s2_q.p_products.ii) - RoundSumWidth'(s2_q.p_products.qq) + PredHalf;
    pred_q = RoundSumWidth'(s2_q.p_products.iq) + RoundSumWidth'(s2_q.p_products.qi) + PredHalf;
    s2_d.pred.i = saturate_sample(PredWideWidth'(pred_i >>> PredRound));
    s2_d.pred.q = saturate_sample(PredWideWidth'(pred_q >>> PredRound));

    feedback_i = RoundSumWidth'(s2_q.p_products.ii) - RoundSumWidth'(s2_q.p_products.qq) +
        FeedbackHalf;
    feedback_q = RoundSumWidth'(s2_q.p_products.iq) + RoundSumWidth'(s2_q.p_products.qi) +
        FeedbackHalf;
    s2_d.feedback.i = FeedbackWidth'(feedback_i >>> FeedbackRound);
    s2_d.feedback.q = FeedbackWidth'(feedback_q >>> FeedbackRound);

    s2_d.g.i = GradientWidth'(s2_q.g_products.ii) + GradientWidth'(s2_q.g_products.qq);
    s2_d.g.q = GradientWidth'(s2_q.g_products.qi) - GradientWidth'(s2_q.g_products.iq);

    bound_sum = BoundWidth'(s2_q.squares.i) + BoundWidth'(s2_q.squares.q) + $signed(s2_q.bound);
    s2_d.over = !bound_sum[BoundWidth-1];
    s2_d.eps_sum = (BoundWidth'(1) << UnitSquare) - BoundWidth'(s2_q.squares.i) -
        BoundWidth'(s2_q.squares.q);

    // The maximum of the two envelopes is replaced by their OR, which has the same leading one and
    // needs no compare ahead of the encoder.
    normalizer = s2_q.t2_envelope | (s2_q.v1_envelope >> NormalizerShift);

    // the rounding shift 2 L + mu_shift, less one for the shifter in S3
    s2_d.step_shift = StepShiftWidth'({leading_one(normalizer), 1'b0}) +
        StepShiftWidth'(s2_q.mu_shift) - StepShiftWidth'(1);
  end

  // S3: input or prediction, prediction error, predictor error, zero step and bound, e20 clamp
  logic signed [BoundWidth-1:0] e20_wide;

  always_comb begin
    s3_d = s3_q;

    if (s3_q.in.blank) begin
      s3_d.u = s3_q.pred;
      s3_d.v = '0;
    end else begin
      s3_d.u = s3_q.in.sample;
      s3_d.v.i =
          saturate_sample(PredWideWidth'(DiffWidth'(s3_q.in.sample.i) - DiffWidth'(s3_q.pred.i)));
      s3_d.v.q =
          saturate_sample(PredWideWidth'(DiffWidth'(s3_q.in.sample.q) - DiffWidth'(s3_q.pred.q)));
    end
    s3_d.u_magnitude.i = sample_magnitude(s3_d.u.i);
    s3_d.u_magnitude.q = sample_magnitude(s3_d.u.q);

    s3_d.error.i = ErrorWidth'($signed({s3_d.u.i, TapRound'(0)})) - ErrorWidth'(s3_q.feedback.i);
    s3_d.error.q = ErrorWidth'($signed({s3_d.u.q, TapRound'(0)})) - ErrorWidth'(s3_q.feedback.q);

    // (g << 24) >>> (s - 1), saturated so that one more halving with rounding fits the zero
    s3_d.step.i = saturate_step($signed({s3_q.g.i, StepScale'(0)}) >>> s3_q.step_shift);
    s3_d.step.q = saturate_step($signed({s3_q.g.q, StepScale'(0)}) >>> s3_q.step_shift);

    // Clamping eps >>> 12 gives the same e20 as clamping eps, because both limits are multiples
    // of 2^12.
    e20_wide = $signed(s3_q.eps_sum) >>> EpsShift;
    if (e20_wide > BoundWidth'(E20Max)) begin
      s3_d.e20 = E20Max;
    end else if (e20_wide < BoundWidth'(E20Min)) begin
      s3_d.e20 = E20Min;
    end else begin
      s3_d.e20 = E20Width'(e20_wide);
    end

    // z - (z >>> 10) never leaves the zero's range
    s3_d.bounded = s3_q.state.z;
    if (s3_q.over) begin
      s3_d.bounded.i = s3_q.state.z.i - (s3_q.state.z.i >>> BoundShift);
      s3_d.bounded.q = s3_q.state.z.q - (s3_q.state.z.q >>> BoundShift);
    end
  end

  // S4: state advance, error magnitude, input envelope, e2
  logic signed [  StepWidth-1:0] zero_sum_i;
  logic signed [  StepWidth-1:0] zero_sum_q;
  logic signed [SquareWidth-1:0] e20_square;

  always_comb begin
    s4_d = s4_q;

    s4_d.state.t.i = saturate_predictor(
        PredictorSumWidth'(s4_q.feedback.i) + PredictorSumWidth'(s4_q.error.i >>> s4_q.pole_shift));
    s4_d.state.t.q = saturate_predictor(
        PredictorSumWidth'(s4_q.feedback.q) + PredictorSumWidth'(s4_q.error.q >>> s4_q.pole_shift));
    s4_d.state.t2 = s4_q.t16;
    s4_d.state.v1 = s4_q.v;

    // rnd of the step by one more bit is a carry into the add, except at the top of the range
    zero_sum_i = StepWidth'(s4_q.bounded.i) + (s4_q.step.i >>> 1) +
        $signed(StepWidth'(s4_q.step.i[0] && s4_q.step.i != StepMax));
    zero_sum_q = StepWidth'(s4_q.bounded.q) + (s4_q.step.q >>> 1) +
        $signed(StepWidth'(s4_q.step.q[0] && s4_q.step.q != StepMax));
    if (!s4_q.in.blank) begin
      s4_d.state.z.i = saturate_zero(zero_sum_i);
      s4_d.state.z.q = saturate_zero(zero_sum_q);
    end

    e20_square = SquareWidth'($signed(s4_q.e20)) * SquareWidth'($signed(s4_q.e20));
    s4_d.e2 = E2Width'(e20_square >> UnitFrac);

    s4_d.v_magnitude.i = sample_magnitude(s4_q.v.i);
    s4_d.v_magnitude.q = sample_magnitude(s4_q.v.q);

    // ain + ((e << 12) - ain) >>> p is formed as ((e << 12) + ain (2^p - 1)) >> p, so that each
    // envelope update takes one add here and one in the next stage
    s4_d.u_envelope = sample_envelope(s4_q.u_magnitude);
    s4_d.ain_weighted = (EnvSumWidth'(s4_q.state.ain) << s4_q.pow_shift) -
        EnvSumWidth'(s4_q.state.ain);

    if (!s4_q.active) begin
      s4_d.state.z  = '0;
      s4_d.state.t  = '0;
      s4_d.state.t2 = '0;
      s4_d.state.v1 = '0;
    end
  end

  // S5: section output, input envelope update, output envelope, e3 and the e2 term
  notch_iq_t                        section_out;
  logic                             section_en;
  logic        [   EnvSumWidth-1:0] ain_sum;
  logic signed [E3ProductWidth-1:0] e3_product;

  always_comb begin
    s5_d = s5_q;

    if (!s5_q.active) begin
      section_out = s5_q.in.sample;
      section_en  = 1'b1;
    end else begin
      section_out = s5_q.state.en ? s5_q.v : s5_q.u;
      section_en  = s5_q.state.en;
    end

    ain_sum = EnvSumWidth'({s5_q.u_envelope, EnvScale'(0)}) + s5_q.ain_weighted;
    s5_d.ain_next = s5_q.state.ain;
    if (!s5_q.active) begin
      s5_d.ain_next = '0;
    end else if (!s5_q.in.blank) begin
      s5_d.ain_next = EnvelopeWidth'(ain_sum >> s5_q.pow_shift);
    end

    e3_product = E3ProductWidth'($signed(s5_q.e2)) * E3ProductWidth'($signed(s5_q.e20));
    s5_d.e3 = E3Width'(e3_product >>> UnitFrac);
    s5_d.e2_term = (s5_q.e2 + (s5_q.e2 << 1)) >> E2TermShift;

    s5_d.v_envelope = sample_envelope(s5_q.v_magnitude);
    s5_d.aout_weighted = (EnvSumWidth'(s5_q.state.aout) << s5_q.pow_shift) -
        EnvSumWidth'(s5_q.state.aout);
  end

  // S6: output envelope update, unit scale
  logic [  EnvSumWidth-1:0] aout_sum;
  logic [ScaleSumWidth-1:0] gu_sum;

  always_comb begin
    s6_d = s6_q;

    aout_sum = EnvSumWidth'({s6_q.v_envelope, EnvScale'(0)}) + s6_q.aout_weighted;
    s6_d.aout_next = s6_q.state.aout;
    if (!s6_q.active) begin
      s6_d.aout_next = '0;
    end else if (!s6_q.in.blank) begin
      s6_d.aout_next = EnvelopeWidth'(aout_sum >> s6_q.pow_shift);
    end

    // The sum is taken at four more fractional bits, so that one add tree gives the rounded-down
    // 5 e3 / 16 next to the other terms, which are whole. eps >>> 13 is e20 >>> 1.
    gu_sum = ScaleUnit + (ScaleSumWidth'($signed(s6_q.e20) >>> 1) << E3TermShift) +
        (ScaleSumWidth'(s6_q.e2_term) << E3TermShift) + ScaleSumWidth'($signed(s6_q.e3)) +
        (ScaleSumWidth'($signed(s6_q.e3)) << 2);
    s6_d.gu = ScaleWidth'(gu_sum >> E3TermShift);
  end

  // S7: ratio products, hold products
  always_comb begin
    s7_d = s7_q;
    s7_d.engage_level = LevelWidth'(s7_q.aout_next) * LevelWidth'(s7_q.engage_ratio);
    s7_d.release_level = LevelWidth'(s7_q.aout_next) * LevelWidth'(s7_q.release_ratio);

    s7_d.hold_products.i = HoldProductWidth'($signed(s7_q.feedback.i[HoldTapWidth-1:0])) *
        HoldProductWidth'($signed({1'b0, s7_q.gu}));
    s7_d.hold_products.q = HoldProductWidth'($signed(s7_q.feedback.q[HoldTapWidth-1:0])) *
        HoldProductWidth'($signed({1'b0, s7_q.gu}));
  end

  // S8: engage and release, predictor of a blanked sample
  logic [LevelWidth-1:0] input_level;
  logic                  on;
  logic                  off;
  logic                  decide;
  logic                  idle;

  assign input_level = LevelWidth'({s8_q.ain_next, RatioFrac'(0)});
  assign on          = input_level > s8_q.engage_level;
  assign off         = input_level < s8_q.release_level;
  assign idle        = !s8_q.state.en && !s8_q.in.prev_en;
  assign decide      = s8_q.active && !s8_q.in.blank && s8_q.dwell_done;
  assign engage_o    = valid_q[8] && decide && !idle && !s8_q.state.en && on;
  assign release_o   = valid_q[8] && decide && s8_q.state.en && off;

  always_comb begin
    en_o    = s8_q.state.en;
    dwell_o = s8_q.state.dwell;
    if (!s8_q.active) begin
      en_o    = 1'b0;
      dwell_o = '0;
    end else if (!s8_q.in.blank) begin
      if (idle) begin
        dwell_o = '0;
      end else if (engage_o || release_o) begin
        en_o    = engage_o;
        dwell_o = '0;
      end else begin
        dwell_o = s8_q.dwell_next;
      end
    end
  end

  logic signed [HoldProductWidth-1:0] hold_sum_i;
  logic signed [HoldProductWidth-1:0] hold_sum_q;

  always_comb begin
    hold_sum_i = s8_q.hold_products.i + HoldHalf;
    hold_sum_q = s8_q.hold_products.q + HoldHalf;
    t_o = s8_q.state.t;
    if (s8_q.active && s8_q.in.blank) begin
      t_o.i = saturate_predictor(PredictorSumWidth'(hold_sum_i >>> UnitFrac));
      t_o.q = saturate_predictor(PredictorSumWidth'(hold_sum_q >>> UnitFrac));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= s0_d;
    s2_q <= s1_d;
    s3_q <= s2_d;
    s4_q <= s3_d;
    s5_q <= s4_d;
    s6_q <= s5_d;
    s7_q <= s6_d;
    s8_q <= s7_d;
  end

  // zero and history at the end of S4
  assign hist_valid_o   = valid_q[4];
  assign hist_tag_o     = s4_q.tag;
  assign zero_o         = s4_d.state.z;
  assign t2_o           = s4_d.state.t2;
  assign v1_o           = s4_d.state.v1;

  // section output and input envelope at the end of S5
  assign out_valid_o    = valid_q[5];
  assign out_tag_o      = s5_q.tag;
  assign out_o.sample   = section_out;
  assign out_o.blank    = s5_q.in.blank;
  assign out_o.prev_en  = section_en;
  assign ain_o          = s5_d.ain_next;

  // output envelope at the end of S6
  assign aout_valid_o   = valid_q[6];
  assign aout_tag_o     = s6_q.tag;
  assign aout_o         = s6_d.aout_next;

  // engage state and predictor at the end of S8
  // The predictor is written back eight cycles after its read, and not with the zero, because the
  // unit scale needs five stages after the squares. The section's next read is nine cycles later.
  assign engage_valid_o = valid_q[8];
  assign engage_tag_o   = s8_q.tag;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.ctrl, cfg_i.dc_shift, cfg_i.factor, cfg_i.fixed_threshold,
                        cfg_i.floor_shift, cfg_i.pre, cfg_i.post, cfg_i.max_run, cfg_i.gain,
                        cfg_i.gain_window, cfg_i.mag_threshold, cfg_i.target};

  `CPH_ASSERT_KNOWN(valid_known, valid_q)
  `CPH_ASSERT(one_event, !(engage_o && release_o))
  `CPH_ASSERT(engage_behind_engaged, engage_o |-> s8_q.in.prev_en)
  `CPH_ASSERT(blank_holds_zero,
              valid_q[4] && s4_q.active && s4_q.in.blank |-> zero_o == s4_q.state.z)
  `CPH_ASSERT(ain_in_range,
              valid_q[5] && s5_q.active |-> (ain_sum >> s5_q.pow_shift) >> EnvelopeWidth == '0)
  `CPH_ASSERT(aout_in_range,
              valid_q[6] && s6_q.active |-> (aout_sum >> s6_q.pow_shift) >> EnvelopeWidth == '0)

endmodule
