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
    input  logic                        held_i,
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
  localparam logic signed [31:0] AidHalf = 32'sd1 <<< (AidShift - 1);

  localparam int unsigned TermDllInt = 6;
  localparam int unsigned CodeSumWidth = 40;
  localparam int unsigned ScaledTerms = 7;
  localparam logic [FactorWidth-1:0] FactorOne = FactorWidth'(1 << FactorFrac);

  // power n of 1/L^n taken by each term before the long length
  localparam logic [ScaledTerms-1:0][1:0] TermPower = {2'd1, 2'd0, 2'd0, 2'd1, 2'd0, 2'd1, 2'd2};

  logic signed [31:0] term_q[ScaledTerms];
  logic signed [15:0] scaled_mant_q[ScaledTerms];
  logic signed [31:0] aid_q;
  logic signed [31:0] code_diff_q;
  logic signed [31:0] carr_sum_q;
  logic signed [CodeSumWidth-1:0] code_sum_q;
  logic signed [31:0] int_arg_q;
  logic signed [AidShift:0] int_frac_q;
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

  // one-epoch dumps run the loop of the configured length until its post
  logic pre_long;

  assign pre_long = !state_i.long_posted;

  // One-epoch dumps between the post of the long length and the first long dump carry errors
  // sqrt(L) times noisier than the long gains expect, and a post formed from them holds for L
  // epochs, so they leave the filters alone and the loop hands over its own state.
  logic bridge;

  assign bridge = state_i.long_posted && !state_i.long_sums && coh_target_i != Coh1;

  logic hold;

  assign hold = bridge || held_i;

  // per term: its mantissa, its power of 1/L and its pre-long factor, the integrator taking c5
  // with the factor held in the spare bits of c6
  logic signed [15:0] term_mant[ScaledTerms];
  logic [4:0] term_shift[ScaledTerms];
  logic [FactorWidth-1:0] term_factor[ScaledTerms];
  logic [2:0] term_sel;

  assign term_sel = (issue_i < 3'(ScaledTerms)) ? issue_i : 3'(TermDllInt);

  always_comb begin
    for (int k = 0; k < ScaledTerms - 1; k++) begin
      term_mant[k]   = coef_i[k].mant;
      term_shift[k]  = coef_i[k].shift;
      term_factor[k] = coef_i[k].factor;
    end
    term_mant[TermDllInt]   = coef_i[CoefDll].mant;
    term_shift[TermDllInt]  = coef_i[CoefDll].shift;
    term_factor[TermDllInt] = coef_i[CoefAid].factor;
  end

  // A zero factor keeps the bare 1/L^n. A factor above one is applied with the mantissa shifted
  // down by its headroom, so the scaled mantissa still fits 16 bits.
  logic term_custom[ScaledTerms];
  logic term_scaled[ScaledTerms];
  logic [1:0] term_headroom[ScaledTerms];
  logic signed [6:0] term_net_shift[ScaledTerms];
  logic [5:0] term_product_shift[ScaledTerms];
  logic term_underflow[ScaledTerms];
  logic [3:0] dll_raise;

  // Short epochs give c5 a small shift, as in the top-level tests, and the integrator then keeps
  // as many guard bits as that shift allows.
  logic [3:0] int_guard;

  assign int_guard = (coef_i[CoefDll].shift < 5'(IntGuard)) ? 4'(coef_i[CoefDll].shift) :
      4'(IntGuard);

  always_comb begin
    for (int k = 0; k < ScaledTerms; k++) begin
      term_custom[k] = (term_factor[k] != '0);
      term_scaled[k] = pre_long && (term_custom[k] || (TermPower[k] != '0 && five_factor));
      if (!pre_long || !term_custom[k] || term_factor[k] <= FactorOne) begin
        term_headroom[k] = 2'd0;
      end else if (term_factor[k] <= FactorOne << 1) begin
        term_headroom[k] = 2'd1;
      end else if (term_factor[k] <= FactorOne << 2) begin
        term_headroom[k] = 2'd2;
      end else begin
        term_headroom[k] = 2'd3;
      end

      term_net_shift[k] = 7'(term_shift[k]) - 7'(term_headroom[k]);
      if (pre_long && TermPower[k] == 2'd2) begin
        term_net_shift[k] = term_net_shift[k] + 7'({inverse_shift, 1'b0});
      end else if (pre_long && TermPower[k] == 2'd1) begin
        term_net_shift[k] = term_net_shift[k] + 7'(inverse_shift);
      end
      // the dll term joins the code sum in 2^-14 FCW and the integrator carries its guard bits
      if (k == CoefDll) begin
        term_net_shift[k] = term_net_shift[k] - 7'(AidShift);
      end else if (k == TermDllInt) begin
        term_net_shift[k] = term_net_shift[k] - 7'(int_guard);
      end

      term_underflow[k] = term_net_shift[k] < 0;
      term_product_shift[k] = term_underflow[k] ? 6'd0 : 6'(term_net_shift[k]);
    end

    // a dll term short of its shift is raised in the code sum instead
    dll_raise = term_underflow[CoefDll] ? 4'(-term_net_shift[CoefDll]) : 4'd0;
  end

  // The integrator keeps its remainder as an offset from minus half a step, so the new
  // remainder is the low part of the argument and needs no bias.
  logic [5:0] int_step;
  logic [IntRemWidth-1:0] int_mask;

  assign int_step = 6'(int_shift_i) + 6'(int_guard);
  assign int_mask = IntRemWidth'((64'd1 << int_step) - 64'd1);

  // The remainder also joins the code sum, rounded to 2^-14 FCW. Left out, it would be a rate
  // error of up to half an LSB of off that no DLL error corrects while E and L round equal.
  logic [AidShift:0] int_top;
  logic [AidShift:0] int_round;

  assign int_top   = (AidShift + 1)'({state_i.int_rem, (AidShift + 1)'(0)} >> int_step);
  assign int_round = (int_top >> 1) + (AidShift + 1)'(int_top[0]);

  // error feedback, where a remainder in [-step/2, step/2) plus half a step is the remainder with
  // its top bit inverted, and the new remainder is the low part of the biased sum inverted back
  logic [7:0] carr_bias;
  logic [CodeFrac-1:0] code_bias;
  logic signed [31:0] carr_arg;
  logic signed [CodeSumWidth-1:0] code_arg;

  assign carr_bias = {~state_i.carr_rem[7], state_i.carr_rem[6:0]};
  assign code_bias = {~state_i.code_rem[CodeFrac-1], state_i.code_rem[CodeFrac-2:0]};
  assign carr_arg  = carr_sum_q + $signed({24'd0, carr_bias});
  assign code_arg  = code_sum_q + $signed({(CodeSumWidth - CodeFrac)'(0), code_bias});

  // c6 times carr_fcw / 64 in two parts, exact to 2^-14 FCW
  logic [31:0] aid_fcw;
  logic [ 5:0] aid_high_shift;

  assign aid_fcw = (step_i inside {CoreSeedAid, CoreSeedAidLow}) ? carr_fcw_next_i : carr_fcw_q;
  assign aid_high_shift = 6'(coef_i[CoefAid].shift) - 6'(AidShift);

  // multiplier requests
  always_comb begin
    mul_req_o = '0;
    unique case (step_i)
      CoreSeedAid, CoreAidMul: begin
        mul_req_o.valid = 1'b1;
        mul_req_o.tag = TagAid;
        mul_req_o.a = coef_i[CoefAid].mant;
        mul_req_o.b = sat16($signed(aid_fcw) >>> AidShift);
        mul_req_o.shift = aid_high_shift;
      end
      CoreSeedAidLow, CoreAidLow: begin
        mul_req_o.valid = 1'b1;
        mul_req_o.tag = TagAidLow;
        mul_req_o.a = coef_i[CoefAid].mant;
        mul_req_o.b = {10'd0, aid_fcw[AidShift-1:0]};
        mul_req_o.shift = 6'(coef_i[CoefAid].shift);
      end

      // pre-long mantissas while the divider runs
      CoreWaitPhase: begin
        mul_req_o.valid = (issue_i < 3'(ScaledTerms));
        mul_req_o.tag = mul_tag_e'(5'(TagScalePllAcc) + 5'(issue_i));
        mul_req_o.a = term_mant[term_sel];
        if (term_custom[term_sel]) begin
          mul_req_o.b = 16'(term_factor[term_sel]);
          mul_req_o.shift = 6'(FactorFrac) + 6'(term_headroom[term_sel]);
        end else begin
          mul_req_o.b = (TermPower[term_sel] == 2'd2) ? SixteenTwentyFifths : FourFifths;
          mul_req_o.shift = ScaleShift;
        end
      end

      CoreFilterMul: begin
        mul_req_o.valid = 1'b1;
        mul_req_o.tag = mul_tag_e'(5'(TagPllAcc) + 5'(issue_i));
        mul_req_o.a = term_scaled[term_sel] ? scaled_mant_q[term_sel] : term_mant[term_sel];
        mul_req_o.shift = term_product_shift[term_sel];
        unique case (issue_i)
          3'd0, 3'd1, 3'd2: mul_req_o.b = hold ? '0 : phase_err_i;
          3'd3, 3'd4: mul_req_o.b = (state_i.fll_on && !hold) ? freq_err_i : '0;
          3'd5: mul_req_o.b = hold ? '0 : dll_err_i;
          default: mul_req_o.b = (int_shift_i == '0 || hold) ? '0 : dll_err_i;
        endcase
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
        TagScalePllAcc, TagScalePllFreq, TagScalePllProp, TagScaleFllAcc, TagScaleFllFreq,
            TagScaleDll, TagScaleDllInt: begin
          scaled_mant_q[3'(5'(mul_tag_i)-5'(TagScalePllAcc))] <= 16'(mul_product_i);
        end
        default: ;
      endcase
    end

    unique case (step_i)
      // seed from the FCWs in effect at the epoch
      CoreSeedDiff: begin
        code_diff_q <= ($signed(code_fcw_next_i) - $signed(code_base_i)) <<< FreqFrac;
        code_sum_q  <= CodeSumWidth'((CodeSumWidth'(aid_q) + CodeSumWidth'(AidHalf)) >>> AidShift);
      end
      CoreSeedSet: begin
        carr_fcw_q <= carr_fcw_next_i;
        code_fcw_q <= code_fcw_next_i;
      end

      // dll integrator argument with its remainder
      CoreAccPll: begin
        int_arg_q <= term_q[TermDllInt] + $signed({(32 - IntRemWidth)'(0), state_i.int_rem});
      end

      CoreFreqAcc: begin
        if (int_shift_i == '0) begin
          int_frac_q <= '0;
        end else begin
          int_frac_q <= $signed(int_round) - $signed((AidShift + 1)'(1 << (AidShift - 1)));
        end
      end

      // carrier FCW
      CoreCarrSum:   carr_sum_q <= state_i.freq + term_q[CoefPllProp];
      CoreCarrRound: carr_fcw_q <= 32'(carr_arg >>> FreqFrac);

      // carrier-aided code rate
      CoreCodeDll: begin
        code_sum_q <= (CodeSumWidth'(state_i.code_off) <<< AidShift) + CodeSumWidth'(aid_q) +
            CodeSumWidth'(int_frac_q);
      end
      CoreCodeTerm: code_sum_q <= code_sum_q + (CodeSumWidth'(term_q[CoefDll]) <<< dll_raise);
      CoreCodeRound: code_sum_q <= code_arg >>> CodeFrac;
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
        state_o.code_off = code_diff_q - 32'(code_sum_q);
        state_o.carr_rem = '0;
        state_o.code_rem = '0;
        state_o.int_rem = IntRemWidth'(1) << (int_step - 6'd1);
      end

      // frequency step per update of L epochs, before the products that go with it
      CoreFilterMul: begin
        if (lengthen_i && issue_i == 3'd0) begin
          state_o.acc = 32'(times_length(37'(state_i.acc), coh_target_i));
        end
      end

      // carrier filter and dll integrator
      CoreAccPll:  state_o.acc = state_i.acc + term_q[CoefPllAcc];
      CoreAccFll: begin
        state_o.acc = state_i.acc + term_q[CoefFllAcc];
        if (int_shift_i != '0) begin
          state_o.code_off = state_i.code_off + (int_arg_q >>> int_step);
          state_o.int_rem  = IntRemWidth'(int_arg_q) & int_mask;
        end
      end
      CoreFreqAcc: state_o.freq = state_i.freq + (state_i.acc >>> (AccFrac - FreqFrac));
      CoreFreqPll: state_o.freq = state_i.freq + term_q[CoefPllFreq];
      CoreFreqFll: state_o.freq = state_i.freq + term_q[CoefFllFreq];

      // remainders of the carrier and code roundings
      CoreCarrRound: state_o.carr_rem = {~carr_arg[7], carr_arg[6:0]};
      CoreCodeRound: state_o.code_rem = {~code_arg[CodeFrac-1], code_arg[CodeFrac-2:0]};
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
  `CPH_ASSERT(
      FilterShiftRange,
      step_i == CoreFilterMul && issue_i != 3'(CoefDll) && (issue_i != 3'(TermDllInt) || int_shift_i != '0) |-> !term_underflow[term_sel])
  `CPH_ASSERT(FilterSeedAidStep,
              mul_valid_i && mul_tag_i == TagAidLow |-> step_i inside {CoreSeedWait, CoreAidWait})
  `CPH_ASSERT(FilterAidShift, step_i == CoreAidMul |-> coef_i[CoefAid].shift >= 5'(AidShift))

endmodule
