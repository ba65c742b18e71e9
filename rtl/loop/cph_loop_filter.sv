`include "cph_assert.svh"

module cph_loop_filter
  import cph_pkg::*;
  import cph_loop_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  core_state_e                 step_i,
    input  logic        [          2:0] issue_i,
    input  coef_t       [LoopCoefs-2:0] coef_i,
    input  logic        [         31:0] code_base_i,
    input  coh_e                        coh_target_i,
    input  logic        [          3:0] int_shift_i,
    input  logic                        lengthen_i,
    input  err_t                        phase_err_i,
    input  err_t                        freq_err_i,
    input  err_t                        dll_err_i,
    input  logic        [         31:0] carr_fcw_next_i,
    input  logic        [         31:0] code_fcw_next_i,
    input  logic                        mul_valid_i,
    input  mul_tag_e                    mul_tag_i,
    input  logic signed [         31:0] mul_product_i,
    input  loop_state_t                 state_i,
    output mul_req_t                    mul_req_o,
    output loop_state_t                 state_o,
    output logic        [         31:0] carr_fcw_o,
    output logic        [         31:0] code_fcw_o
);

  localparam logic signed [15:0] SatMax = 16'sh7FFF;

  function automatic err_t sat16(logic signed [31:0] value);
    if (value > 32'sd32767) begin
      return SatMax;
    end else if (value < -32'sd32767) begin
      return -SatMax;
    end
    return err_t'(value);
  endfunction

  // 0.8 and 0.64 in 2^-15, which with the mantissa rounding keeps the gain within 7e-5
  localparam logic signed [15:0] FourFifths = 16'sd26214;
  localparam logic signed [15:0] SixteenTwentyFifths = 16'sd20972;
  localparam logic [5:0] ScaleShift = 6'd15;

  localparam int unsigned TermDllInt = 6;

  logic signed [31:0] term_q[7];
  logic signed [15:0] scaled_mant_q[4];
  logic signed [31:0] aid_q;
  logic signed [31:0] code_diff_q;
  logic signed [31:0] carr_sum_q;
  logic signed [31:0] code_sum_q;
  logic [31:0] carr_fcw_q;
  logic [31:0] code_fcw_q;

  // 1/L is 2^-k or 0.8 2^-k and 1/L^2 is 2^-2k or 0.64 2^-2k
  logic [2:0] inverse_shift;
  logic five_factor;

  always_comb begin
    unique case (coh_target_i)
      Coh2: inverse_shift = 3'd1;
      Coh4, Coh5: inverse_shift = 3'd2;
      Coh10: inverse_shift = 3'd3;
      Coh20: inverse_shift = 3'd4;
      default: inverse_shift = 3'd0;
    endcase
  end

  assign five_factor = coh_target_i inside {Coh5, Coh10, Coh20};

  // one-epoch dumps run the analog loop of the configured length until its post
  logic pre_long;
  logic pre_five;
  logic [5:0] single_shift;
  logic [5:0] double_shift;

  assign pre_long = !state_i.long_posted;
  assign pre_five = pre_long && five_factor;
  assign single_shift = pre_long ? 6'(inverse_shift) : 6'd0;
  assign double_shift = pre_long ? 6'(inverse_shift) << 1 : 6'd0;

  // error feedback, where a remainder in [-step/2, step/2) plus half a step is the remainder with
  // its top bit inverted, and the new remainder is the low part of the biased sum inverted back
  logic [7:0] carr_bias;
  logic [5:0] aid_bias;
  logic [7:0] code_bias;
  logic signed [31:0] carr_arg;
  logic signed [31:0] aid_arg;
  logic signed [31:0] code_arg;

  assign carr_bias = {~state_i.carr_rem[7], state_i.carr_rem[6:0]};
  assign aid_bias  = {~state_i.aid_rem[5], state_i.aid_rem[4:0]};
  assign code_bias = {~state_i.code_rem[7], state_i.code_rem[6:0]};
  assign carr_arg  = carr_sum_q + $signed({24'd0, carr_bias});
  assign aid_arg   = $signed(carr_fcw_q) + $signed({26'd0, aid_bias});
  assign code_arg  = code_sum_q + $signed({24'd0, code_bias});

  // seed aid in finer units, at most the shift of c6 below 2^-8
  logic [2:0] aid_guard;
  logic signed [31:0] aid_half;

  assign aid_guard = (coef_i[CoefAid].shift < 5'(AidShift)) ? 3'(coef_i[CoefAid].shift) :
      3'(AidShift);
  assign aid_half = (aid_guard == '0) ? 32'sd0 : (32'sd1 <<< (aid_guard - 3'd1));

  // multiplier requests
  always_comb begin
    mul_req_o = '0;
    unique case (step_i)
      // c6 times carr_fcw / 64 in two parts, so the seed aid keeps the bits that later
      // updates feed back through the aid remainder
      CoreSeedAid: begin
        mul_req_o.valid = 1'b1;
        mul_req_o.tag = TagAid;
        mul_req_o.a = coef_i[CoefAid].mant;
        mul_req_o.b = sat16($signed(carr_fcw_next_i) >>> AidShift);
        mul_req_o.shift = 6'(coef_i[CoefAid].shift) - 6'(aid_guard);
      end
      CoreSeedAidLow: begin
        mul_req_o.valid = 1'b1;
        mul_req_o.tag = TagAidLow;
        mul_req_o.a = coef_i[CoefAid].mant;
        mul_req_o.b = {10'd0, carr_fcw_next_i[AidShift-1:0]};
        mul_req_o.shift = 6'(coef_i[CoefAid].shift) + 6'(AidShift) - 6'(aid_guard);
      end

      // mantissas times 0.64 or 0.8, while the divider runs
      CoreWaitPhase: begin
        mul_req_o.valid = (issue_i < 3'd4);
        mul_req_o.tag = mul_tag_e'(5'(TagScalePllAcc) + 5'(issue_i));
        mul_req_o.b = (issue_i == 3'd0) ? SixteenTwentyFifths : FourFifths;
        mul_req_o.shift = ScaleShift;
        unique case (issue_i)
          3'd0: mul_req_o.a = coef_i[CoefPllAcc].mant;
          3'd1: mul_req_o.a = coef_i[CoefPllFreq].mant;
          3'd2: mul_req_o.a = coef_i[CoefFllAcc].mant;
          default: mul_req_o.a = coef_i[CoefDll].mant;
        endcase
      end

      CoreFilterMul: begin
        mul_req_o.valid = 1'b1;
        mul_req_o.tag   = mul_tag_e'(5'(TagPllAcc) + 5'(issue_i));
        unique case (issue_i)
          3'd0: begin
            mul_req_o.a = pre_five ? scaled_mant_q[0] : coef_i[CoefPllAcc].mant;
            mul_req_o.b = phase_err_i;
            mul_req_o.shift = 6'(coef_i[CoefPllAcc].shift) + double_shift;
          end
          3'd1: begin
            mul_req_o.a = pre_five ? scaled_mant_q[1] : coef_i[CoefPllFreq].mant;
            mul_req_o.b = phase_err_i;
            mul_req_o.shift = 6'(coef_i[CoefPllFreq].shift) + single_shift;
          end
          3'd2: begin
            mul_req_o.a = coef_i[CoefPllProp].mant;
            mul_req_o.b = phase_err_i;
            mul_req_o.shift = 6'(coef_i[CoefPllProp].shift);
          end
          3'd3: begin
            mul_req_o.a = pre_five ? scaled_mant_q[2] : coef_i[CoefFllAcc].mant;
            mul_req_o.b = state_i.fll_on ? freq_err_i : '0;
            mul_req_o.shift = 6'(coef_i[CoefFllAcc].shift) + single_shift;
          end
          3'd4: begin
            mul_req_o.a = coef_i[CoefFllFreq].mant;
            mul_req_o.b = state_i.fll_on ? freq_err_i : '0;
            mul_req_o.shift = 6'(coef_i[CoefFllFreq].shift);
          end
          3'd5: begin
            mul_req_o.a = coef_i[CoefDll].mant;
            mul_req_o.b = dll_err_i;
            mul_req_o.shift = 6'(coef_i[CoefDll].shift);
          end
          default: begin
            mul_req_o.a = pre_five ? scaled_mant_q[3] : coef_i[CoefDll].mant;
            mul_req_o.b = (int_shift_i == '0) ? '0 : dll_err_i;
            mul_req_o.shift = 6'(coef_i[CoefDll].shift) + 6'(int_shift_i) + single_shift;
          end
        endcase
      end

      CoreAidMul: begin
        mul_req_o.valid = 1'b1;
        mul_req_o.tag = TagAid;
        mul_req_o.a = coef_i[CoefAid].mant;
        mul_req_o.b = sat16(aid_arg >>> AidShift);
        mul_req_o.shift = 6'(coef_i[CoefAid].shift);
      end
      default: ;
    endcase
  end

  // products
  always_ff @(posedge clk_i) begin
    if (mul_valid_i) begin
      unique case (mul_tag_i)
        TagAid: aid_q <= mul_product_i;
        TagAidLow: aid_q <= aid_q + mul_product_i;
        TagPllAcc, TagPllFreq, TagPllProp, TagFllAcc, TagFllFreq, TagDll, TagDllInt: begin
          term_q[3'(5'(mul_tag_i)-5'(TagPllAcc))] <= mul_product_i;
        end
        TagScalePllAcc, TagScalePllFreq, TagScaleFllAcc, TagScaleDllInt: begin
          scaled_mant_q[2'(5'(mul_tag_i)-5'(TagScalePllAcc))] <= 16'(mul_product_i);
        end
        default: ;
      endcase
    end

    unique case (step_i)
      // seed from the FCWs in effect at the epoch
      CoreSeedDiff: begin
        code_diff_q <= ($signed(code_fcw_next_i) - $signed(code_base_i)) <<< FreqFrac;
        code_sum_q  <= (aid_q + aid_half) >>> aid_guard;
      end
      CoreSeedSet: begin
        carr_fcw_q <= carr_fcw_next_i;
        code_fcw_q <= code_fcw_next_i;
      end

      // carrier FCW
      CoreCarrSum:   carr_sum_q <= state_i.freq + term_q[CoefPllProp];
      CoreCarrRound: carr_fcw_q <= 32'(carr_arg >>> FreqFrac);

      // carrier-aided code rate
      CoreCodeDll: code_sum_q <= state_i.code_off + aid_q;
      CoreCodeTerm: code_sum_q <= code_sum_q + term_q[CoefDll];
      CoreCodeRound: code_sum_q <= code_arg >>> FreqFrac;
      CoreCodeBase: code_fcw_q <= code_base_i + 32'(code_sum_q);
      default: ;
    endcase
  end

  // the other fields of the state pass through unchanged
  always_comb begin
    state_o = state_i;

    unique case (step_i)
      CoreSeedSet: begin
        state_o.acc = '0;
        state_o.freq = $signed(carr_fcw_next_i) <<< FreqFrac;
        state_o.code_off = code_diff_q - code_sum_q;
        state_o.carr_rem = '0;
        state_o.aid_rem = '0;
        state_o.code_rem = '0;
      end

      // frequency step per update of L epochs, before the products that go with it
      CoreFilterMul: begin
        if (lengthen_i && issue_i == 3'd0) begin
          state_o.acc = 32'(times_length(37'(state_i.acc), coh_target_i));
        end
      end

      // carrier filter and dll integrator
      CoreAccPll: begin
        state_o.acc = state_i.acc + term_q[CoefPllAcc];
        state_o.code_off = state_i.code_off + term_q[TermDllInt];
      end
      CoreAccFll:  state_o.acc = state_i.acc + term_q[CoefFllAcc];
      CoreFreqAcc: state_o.freq = state_i.freq + (state_i.acc >>> (AccFrac - FreqFrac));
      CoreFreqPll: state_o.freq = state_i.freq + term_q[CoefPllFreq];
      CoreFreqFll: state_o.freq = state_i.freq + term_q[CoefFllFreq];

      // remainders of the three roundings
      CoreCarrRound: state_o.carr_rem = {~carr_arg[7], carr_arg[6:0]};
      CoreAidMul: state_o.aid_rem = {~aid_arg[5], aid_arg[4:0]};
      CoreCodeRound: state_o.code_rem = {~code_arg[7], code_arg[6:0]};
      default: ;
    endcase
  end

  assign carr_fcw_o = carr_fcw_q;
  assign code_fcw_o = code_fcw_q;

  `CPH_ASSERT(
      FilterTermStep,
      mul_valid_i && mul_tag_i inside {[TagPllAcc : TagDllInt]} |-> step_i inside {CoreFilterMul, CoreFilterWait})
  `CPH_ASSERT(FilterLengthenPosted, step_i == CoreFilterMul && lengthen_i |-> state_i.long_posted)
  `CPH_ASSERT(
      FilterScaleStep,
      mul_valid_i && mul_tag_i inside {[TagScalePllAcc : TagScaleDllInt]} |-> step_i == CoreWaitPhase)
  `CPH_ASSERT(FilterSeedAidStep, mul_valid_i && mul_tag_i == TagAidLow |-> step_i == CoreSeedWait)

endmodule
