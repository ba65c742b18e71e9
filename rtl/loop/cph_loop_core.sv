`include "cph_assert.svh"

module cph_loop_core
  import cph_pkg::*;
  import cph_loop_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic               seed_i,
    input  cplx_t              early_i,
    input  cplx_t              prompt_i,
    input  cplx_t              late_i,
    input  logic        [31:0] epoch_i,
    input  logic        [31:0] carr_fcw_next_i,
    input  logic        [31:0] code_fcw_next_i,
    input  logic               applied_i,
    input  logic               from_loop_i,
    input  loop_state_t        state_i,
    input  loop_cfg_t          cfg_i,
    output logic               busy_o,
    output logic               done_o,
    output loop_state_t        state_o,
    output logic        [31:0] carr_fcw_o,
    output logic        [31:0] code_fcw_o,
    output logic               coh_valid_o,
    output coh_e               coh_o,
    output logic               sec_valid_o,
    output sec_t               sec_phase_o
);

  localparam logic signed [15:0] SatMax = 16'sh7FFF;
  localparam logic [15:0] InvGain = 16'd19898;
  localparam logic [15:0] DbPerOctave = 16'd771;
  localparam logic signed [31:0] AidHalf = 32'sd1 <<< (AidShift - 1);
  localparam int unsigned HalfWrap = 1 << 14;

  core_state_e state_q;
  logic [2:0] issue_q;
  logic seed_q;
  logic cordic_done_q;

  // configuration fields
  sig_e sig;
  logic keep_fll;
  logic sync_enable;
  coh_e coh_target;
  logic [3:0] sum_shift;
  logic [2:0] block_shift;
  logic [3:0] smooth_shift;
  logic [7:0] lock_threshold;
  coef_t [LoopCoefs-2:0] coef;

  assign sig = sig_e'(cfg_i.ctrl[CtrlSigLsb+:2]);
  assign keep_fll = cfg_i.ctrl[CtrlKeepFll];
  assign sync_enable = cfg_i.ctrl[CtrlSyncEnable];
  assign coh_target = coh_e'(cfg_i.ctrl[CtrlCohLsb+:3]);
  assign sum_shift = cfg_i.ctrl[CtrlShiftLsb+:4];
  assign block_shift = (cfg_i.ctrl[CtrlBlockLsb+:4] > 4'(MaxBlockShift)) ? 3'(MaxBlockShift) :
      cfg_i.ctrl[CtrlBlockLsb+:3];
  assign smooth_shift = cfg_i.ctrl[CtrlSmoothLsb+:4];
  assign lock_threshold = cfg_i.ctrl[CtrlLockLsb+:8];

  for (genvar k = 0; k < LoopCoefs - 1; k++) begin : g_coef
    assign coef[k] = coef_t'(cfg_i.coef[k][20:0]);
  end

  // working registers
  err_t early_i_q, early_q_q, prompt_i_q, prompt_q_q, late_i_q, late_q_q;
  logic [31:0] prompt_power_q;
  logic [31:0] early_power_q;
  logic [31:0] late_power_q;
  logic [7:0] interval_q;
  logic costas_q;
  logic [15:0] angle_q;
  logic [17:0] magnitude_q;
  logic signed [24:0] amp_delta_q;
  logic signed [24:0] quad_delta_q;
  logic signed [32:0] power_delta_q;
  logic signed [32:0] dll_num_q;
  logic signed [32:0] dll_den_q;
  err_t phase_err_q;
  err_t freq_err_q;
  err_t dll_err_q;
  logic signed [31:0] term_q[6];
  logic signed [31:0] aid_q;
  logic [23:0] amp_seed_q;
  logic signed [31:0] code_diff_q;
  logic signed [31:0] carr_sum_q;
  logic signed [31:0] code_sum_q;
  logic [31:0] carr_fcw_q;
  logic [31:0] code_fcw_q;
  loop_state_t st_q;

  // synchronization, C/N0 and lock
  loop_state_t sync_state;
  loop_state_t step_state;
  logic db_skip;
  logic signed [15:0] log_ratio;
  logic coh_valid;
  coh_e coh;
  logic sec_valid;
  sec_t sec_phase;


  // shared arithmetic
  logic mul_valid;
  logic signed [15:0] mul_a;
  logic signed [15:0] mul_b;
  logic [4:0] mul_shift;
  mul_tag_e mul_tag;
  logic mul_valid_out;
  logic signed [31:0] mul_product;
  logic [3:0] mul_tag_raw;
  mul_tag_e mul_tag_out;

  cph_loop_mul #(
      .TagWidth(4)
  ) u_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(mul_valid),
      .a_i(mul_a),
      .b_i(mul_b),
      .shift_i(mul_shift),
      .tag_i(mul_tag),
      .valid_o(mul_valid_out),
      .product_o(mul_product),
      .tag_o(mul_tag_raw)
  );

  assign mul_tag_out = mul_tag_e'(mul_tag_raw);

  logic div_start;
  logic div_integer;
  logic div_negate;
  logic [47:0] div_dividend;
  logic [31:0] div_divisor;
  logic div_busy;
  logic div_done;
  logic signed [15:0] div_ratio;
  logic [31:0] div_remainder;

  cph_loop_div u_div (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(div_start),
      .integer_i(div_integer),
      .negate_i(div_negate),
      .dividend_i(div_dividend),
      .divisor_i(div_divisor),
      .busy_o(div_busy),
      .done_o(div_done),
      .ratio_o(div_ratio),
      .remainder_o(div_remainder)
  );

  logic cordic_start;
  logic cordic_busy;
  logic cordic_done;
  logic [15:0] cordic_angle;
  logic [17:0] cordic_magnitude;

  cph_loop_cordic u_cordic (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(cordic_start),
      .x_i(prompt_i_q),
      .y_i(prompt_q_q),
      .busy_o(cordic_busy),
      .done_o(cordic_done),
      .angle_o(cordic_angle),
      .magnitude_o(cordic_magnitude)
  );

  // helpers
  function automatic err_t scale(logic signed [31:0] value, logic [3:0] shift);
    logic signed [31:0] shifted;
    shifted = value >>> shift;
    if (shifted > 32'sd32767) begin
      return SatMax;
    end else if (shifted < -32'sd32767) begin
      return -SatMax;
    end
    return err_t'(shifted);
  endfunction

  function automatic logic [15:0] magnitude(err_t value);
    return (value < 0) ? 16'(-value) : 16'(value);
  endfunction

  function automatic err_t sat16(logic signed [31:0] value);
    if (value > 32'sd32767) begin
      return SatMax;
    end else if (value < -32'sd32767) begin
      return -SatMax;
    end
    return err_t'(value);
  endfunction

  // multiplier issue, registered into the first multiplier stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid <= 1'b0;
      mul_tag   <= TagPromptI;
    end else begin
      mul_valid <= 1'b0;
      mul_shift <= '0;
      unique case (state_q)
        CoreSquare: begin
          mul_valid <= 1'b1;
          mul_tag   <= mul_tag_e'(4'(issue_q));
          unique case (issue_q)
            3'd0: begin
              mul_a <= prompt_i_q;
              mul_b <= prompt_i_q;
            end
            3'd1: begin
              mul_a <= prompt_q_q;
              mul_b <= prompt_q_q;
            end
            3'd2: begin
              mul_a <= early_i_q;
              mul_b <= early_i_q;
            end
            3'd3: begin
              mul_a <= early_q_q;
              mul_b <= early_q_q;
            end
            3'd4: begin
              mul_a <= late_i_q;
              mul_b <= late_i_q;
            end
            default: begin
              mul_a <= late_q_q;
              mul_b <= late_q_q;
            end
          endcase
        end
        CoreSeedAmp: begin
          mul_valid <= cordic_done_q;
          mul_tag <= TagAmp;
          mul_a <= 16'(magnitude_q >> 2);
          mul_b <= InvGain;
          mul_shift <= 5'd5;
        end
        CoreSeedAid: begin
          mul_valid <= 1'b1;
          mul_tag <= TagAid;
          mul_a <= coef[CoefAid].mant;
          mul_b <= sat16(($signed(carr_fcw_next_i) + AidHalf) >>> AidShift);
          mul_shift <= coef[CoefAid].shift;
        end
        CoreBlockMul: begin
          mul_valid <= 1'b1;
          mul_tag <= TagSignal;
          mul_a <= 16'(st_q.sum_amp >> block_shift);
          mul_b <= 16'(st_q.sum_amp >> block_shift);
        end
        CoreBlockDiff: begin
          mul_valid <= 1'b1;
          mul_tag <= TagDb;
          mul_a <= log_ratio;
          mul_b <= DbPerOctave;
          mul_shift <= 5'd8;
        end
        CoreFilterMul: begin
          mul_valid <= 1'b1;
          mul_tag <= mul_tag_e'(4'(TagPllAcc) + 4'(issue_q));
          mul_a <= coef[issue_q].mant;
          mul_shift <= coef[issue_q].shift;
          unique case (int'(issue_q))
            CoefPllAcc, CoefPllFreq, CoefPllProp: mul_b <= phase_err_q;
            CoefFllAcc, CoefFllFreq: mul_b <= st_q.fll_on ? freq_err_q : '0;
            default: mul_b <= dll_err_q;
          endcase
        end
        CoreAidMul: begin
          mul_valid <= 1'b1;
          mul_tag <= TagAid;
          mul_a <= coef[CoefAid].mant;
          mul_b <= sat16(($signed(carr_fcw_q) + AidHalf) >>> AidShift);
          mul_shift <= coef[CoefAid].shift;
        end
        default: ;
      endcase
    end
  end

  // divider issue
  logic [15:0] prompt_q_abs;
  logic [15:0] prompt_i_abs;
  logic [32:0] dll_num_abs;

  assign prompt_i_abs = magnitude(prompt_i_q);
  assign prompt_q_abs = magnitude(prompt_q_q);
  assign dll_num_abs  = dll_num_q[32] ? 33'(-dll_num_q) : 33'(dll_num_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_start <= 1'b0;
    end else begin
      div_start   <= 1'b0;
      div_integer <= 1'b0;
      div_negate  <= 1'b0;
      unique case (state_q)
        CoreSquareWait: begin
          div_start <= seed_q && !div_busy && mul_valid_out && mul_tag_out == TagLateQ;
          div_integer <= 1'b1;
          div_negate <= 1'b0;
          div_dividend <= {16'd0, epoch_i};
          div_divisor <= 32'(SecPeriod);
        end
        CoreDivPhase: begin
          div_start <= 1'b1;
          div_integer <= 1'b0;
          div_negate <= costas_q ? (prompt_q_q[15] ^ prompt_i_q[15]) : (prompt_q_q[15] ^ st_q.polarity);
          div_dividend <= 48'(prompt_q_abs) << (PhaseFrac + AmpFrac);
          div_divisor <= (st_q.amp == '0) ? 32'd1 : 32'(st_q.amp);
        end
        CoreDllDen: begin
          div_start <= 1'b1;
          div_integer <= 1'b0;
          div_negate <= dll_num_q[32];
          div_dividend <= 48'(dll_num_abs) << DllFrac;
          if (dll_den_q <= $signed({1'b0, st_q.power >> 4})) begin
            div_divisor <= (st_q.power >> 4 == '0) ? 32'd1 : st_q.power >> 4;
          end else begin
            div_divisor <= 32'(dll_den_q);
          end
        end
        default: ;
      endcase
    end
  end

  assign cordic_start = (state_q == CoreSquare) && (issue_q == 3'd0);

  cph_loop_sync u_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .step_i(state_q),
      .sig_i(sig),
      .sync_enable_i(sync_enable),
      .coh_target_i(coh_target),
      .interval_i(interval_q),
      .sign_i(prompt_i_q[15]),
      .applied_i(applied_i),
      .from_loop_i(from_loop_i),
      .remainder_i(sec_t'(div_remainder)),
      .state_i(st_q),
      .state_o(sync_state),
      .coh_valid_o(coh_valid),
      .coh_o(coh),
      .sec_valid_o(sec_valid),
      .sec_phase_o(sec_phase)
  );

  cph_loop_cn0 u_cn0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .step_i(state_q),
      .keep_fll_i(keep_fll),
      .block_shift_i(block_shift),
      .lock_threshold_i(lock_threshold),
      .interval_i(interval_q),
      .prompt_abs_i(prompt_i_abs),
      .prompt_power_i(prompt_power_q),
      .mul_valid_i(mul_valid_out),
      .mul_tag_i(mul_tag_out),
      .mul_product_i(mul_product),
      .state_i(sync_state),
      .state_o(step_state),
      .db_skip_o(db_skip),
      .log_ratio_o(log_ratio)
  );

  // sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CoreIdle;
      issue_q <= '0;
      seed_q <= 1'b0;
      cordic_done_q <= 1'b0;
    end else begin
      if (cordic_done) begin
        cordic_done_q <= 1'b1;
      end
      unique case (state_q)
        CoreIdle: begin
          if (start_i) begin
            state_q <= CoreLoad;
            seed_q  <= seed_i;
          end
        end
        CoreLoad: begin
          state_q <= CoreSquare;
          issue_q <= '0;
          cordic_done_q <= 1'b0;
        end
        CoreSquare: begin
          issue_q <= issue_q + 3'd1;
          if (issue_q == 3'd5) begin
            state_q <= CoreSquareWait;
          end
        end
        CoreSquareWait: begin
          if (mul_valid_out && mul_tag_out == TagLateQ) begin
            state_q <= seed_q ? CoreSeedAmp : CoreSmoothDelta;
          end
        end
        CoreSeedAmp: begin
          if (cordic_done_q) begin
            state_q <= CoreSeedAid;
          end
        end
        CoreSeedAid: state_q <= CoreSeedWait;
        CoreSeedWait: begin
          if (mul_valid_out && mul_tag_out == TagAid) begin
            state_q <= CoreSeedDiff;
          end
        end
        CoreSeedDiff: begin
          if (!div_busy) begin
            state_q <= CoreSeedSet;
          end
        end
        CoreSeedSet: state_q <= CoreDone;
        CoreSmoothDelta: state_q <= CoreSmoothApply;
        CoreSmoothApply: state_q <= CoreDivPhase;
        CoreDivPhase: state_q <= CoreWaitPhase;
        CoreWaitPhase: begin
          if (div_done) begin
            state_q <= CoreDllDen;
          end
        end
        CoreDllDen: state_q <= CoreWaitDll;
        CoreWaitDll: begin
          if (div_done) begin
            state_q <= CoreLock;
          end
        end
        CoreLock: state_q <= CoreFll;
        CoreFll: begin
          if (cordic_done_q) begin
            state_q <= CoreBlock;
          end
        end
        CoreBlock: begin
          state_q <= ((st_q.block_count + 8'd1) == (8'd1 << block_shift)) ? CoreBlockMul :
              CoreFilterMul;
          issue_q <= '0;
        end
        CoreBlockMul: state_q <= CoreBlockWait;
        CoreBlockWait: begin
          if (mul_valid_out && mul_tag_out == TagSignal) begin
            state_q <= CoreBlockNoise;
          end
        end
        CoreBlockNoise: state_q <= CoreBlockLog;
        CoreBlockLog: begin
          if (db_skip) begin
            state_q <= CoreFilterMul;
          end else begin
            state_q <= CoreBlockDiff;
          end
        end
        CoreBlockDiff: state_q <= CoreBlockWaitDb;
        CoreBlockWaitDb: begin
          if (mul_valid_out && mul_tag_out == TagDb) begin
            state_q <= CoreBlockDb;
          end
        end
        CoreBlockDb: begin
          state_q <= CoreFilterMul;
          issue_q <= '0;
        end
        CoreFilterMul: begin
          issue_q <= issue_q + 3'd1;
          if (issue_q == 3'd5) begin
            state_q <= CoreFilterWait;
          end
        end
        CoreFilterWait: begin
          if (mul_valid_out && mul_tag_out == TagDll) begin
            state_q <= CoreAccPll;
          end
        end
        CoreAccPll: state_q <= CoreAccFll;
        CoreAccFll: state_q <= CoreFreqAcc;
        CoreFreqAcc: state_q <= CoreFreqPll;
        CoreFreqPll: state_q <= CoreFreqFll;
        CoreFreqFll: state_q <= CoreCarrSum;
        CoreCarrSum: state_q <= CoreCarrRound;
        CoreCarrRound: state_q <= CoreAidMul;
        CoreAidMul: state_q <= CoreAidWait;
        CoreAidWait: begin
          if (mul_valid_out && mul_tag_out == TagAid) begin
            state_q <= CoreCodeDll;
          end
        end
        CoreCodeDll: state_q <= CoreCodeTerm;
        CoreCodeTerm: state_q <= CoreCodeRound;
        CoreCodeRound: state_q <= CoreCodeBase;
        CoreCodeBase: state_q <= CoreSyncUpdate;
        CoreSyncUpdate: state_q <= CoreSyncPost;
        CoreSyncPost: state_q <= CoreDone;
        CoreDone: state_q <= CoreIdle;
        default: state_q <= CoreIdle;
      endcase
    end
  end

  // datapath
  always_ff @(posedge clk_i) begin
    // u_sync and u_cn0 return st_q with their own fields stepped, the arms below write the rest
    st_q <= step_state;

    // multiplier results
    if (mul_valid_out) begin
      unique case (mul_tag_out)
        TagPromptI: prompt_power_q <= mul_product;
        TagPromptQ: prompt_power_q <= prompt_power_q + mul_product;
        TagEarlyI: early_power_q <= mul_product;
        TagEarlyQ: early_power_q <= early_power_q + mul_product;
        TagLateI: late_power_q <= mul_product;
        TagLateQ: late_power_q <= late_power_q + mul_product;
        TagAid: aid_q <= mul_product;
        TagAmp: amp_seed_q <= 24'(mul_product);
        TagSignal, TagDb: ;
        default: term_q[3'(4'(mul_tag_out)-4'(TagPllAcc))] <= mul_product;
      endcase
    end

    if (cordic_done) begin
      angle_q <= cordic_angle;
      magnitude_q <= cordic_magnitude;
    end

    unique case (state_q)
      // tracked component, turned so that a locked channel lies on I
      CoreLoad: begin
        if (sig == SigL5) begin
          early_i_q  <= scale(early_i.q, sum_shift);
          early_q_q  <= scale(-early_i.i, sum_shift);
          prompt_i_q <= scale(prompt_i.q, sum_shift);
          prompt_q_q <= scale(-prompt_i.i, sum_shift);
          late_i_q   <= scale(late_i.q, sum_shift);
          late_q_q   <= scale(-late_i.i, sum_shift);
        end else begin
          early_i_q  <= scale(early_i.i, sum_shift);
          early_q_q  <= scale(early_i.q, sum_shift);
          prompt_i_q <= scale(prompt_i.i, sum_shift);
          prompt_q_q <= scale(prompt_i.q, sum_shift);
          late_i_q   <= scale(late_i.i, sum_shift);
          late_q_q   <= scale(late_i.q, sum_shift);
        end
        st_q <= state_i;
        interval_q <= epoch_i[7:0] - state_i.last_epoch;
        costas_q <= (sig == SigCa) || (sig == SigL5 && sync_enable && !(state_i.sec_sync &&
            state_i.sec_known && !state_i.posted_sec));
      end

      // seed from the FCWs in effect at the epoch
      CoreSeedDiff: begin
        code_diff_q <= $signed(code_fcw_next_i) - $signed(cfg_i.coef[CoefCodeBase]);
      end
      CoreSeedSet: begin
        st_q.acc <= '0;
        st_q.freq <= $signed(carr_fcw_next_i) <<< FreqFrac;
        st_q.code_off <= (code_diff_q <<< FreqFrac) - aid_q;
        st_q.amp <= amp_seed_q;
        // quadrature starts at the lock threshold, so a channel handed over in lock is
        // declared locked within a few dumps and one that is not stays with the FLL
        st_q.quad <= amp_seed_q >> 1;
        st_q.power <= prompt_power_q;
        st_q.angle <= angle_q;
        st_q.have_prev <= 1'b1;
        st_q.prev_sign <= prompt_i_q[15];
        st_q.last_epoch <= epoch_i[7:0];
        carr_fcw_q <= carr_fcw_next_i;
        code_fcw_q <= code_fcw_next_i;
      end

      // smoothed amplitude, quadrature and prompt power
      CoreSmoothDelta: begin
        amp_delta_q <= $signed({1'b0, prompt_i_abs, 8'd0}) - $signed({1'b0, st_q.amp});
        quad_delta_q <= $signed({1'b0, prompt_q_abs, 8'd0}) - $signed({1'b0, st_q.quad});
        power_delta_q <= $signed({1'b0, prompt_power_q}) - $signed({1'b0, st_q.power});
        dll_num_q <= $signed({1'b0, early_power_q}) - $signed({1'b0, late_power_q});
      end
      CoreSmoothApply: begin
        st_q.amp   <= 24'($signed({1'b0, st_q.amp}) + (amp_delta_q >>> smooth_shift));
        st_q.quad  <= 24'($signed({1'b0, st_q.quad}) + (quad_delta_q >>> smooth_shift));
        st_q.power <= 32'($signed({1'b0, st_q.power}) + (power_delta_q >>> smooth_shift));
      end
      CoreDivPhase: begin
        dll_den_q <= $signed({1'b0, st_q.power}) - $signed({1'b0, st_q.noise});
      end
      CoreWaitPhase: begin
        if (div_done) begin
          phase_err_q <= div_ratio;
        end
      end
      CoreWaitDll: begin
        if (div_done) begin
          dll_err_q <= div_ratio;
        end
      end

      CoreFll: begin
        if (cordic_done_q) begin
          if (!st_q.have_prev) begin
            freq_err_q <= '0;
          end else if (costas_q) begin
            logic signed [15:0] turn;
            turn = $signed(angle_q - st_q.angle);
            if (turn >= $signed(16'(HalfWrap))) begin
              freq_err_q <= turn - $signed(16'(2 * HalfWrap));
            end else if (turn < -$signed(16'(HalfWrap))) begin
              freq_err_q <= turn + $signed(16'(2 * HalfWrap));
            end else begin
              freq_err_q <= turn;
            end
          end else begin
            freq_err_q <= $signed(angle_q - st_q.angle);
          end
        end
      end

      // carrier filter
      CoreAccPll: st_q.acc <= st_q.acc + term_q[CoefPllAcc];
      CoreAccFll: st_q.acc <= st_q.acc + term_q[CoefFllAcc];
      CoreFreqAcc: st_q.freq <= st_q.freq + (st_q.acc >>> (AccFrac - FreqFrac));
      CoreFreqPll: st_q.freq <= st_q.freq + term_q[CoefPllFreq];
      CoreFreqFll: st_q.freq <= st_q.freq + term_q[CoefFllFreq];
      CoreCarrSum: carr_sum_q <= st_q.freq + term_q[CoefPllProp];
      CoreCarrRound: carr_fcw_q <= 32'((carr_sum_q + 32'sd128) >>> FreqFrac);

      // carrier-aided code rate
      CoreCodeDll:   code_sum_q <= st_q.code_off + aid_q;
      CoreCodeTerm:  code_sum_q <= code_sum_q + term_q[CoefDll];
      CoreCodeRound: code_sum_q <= (code_sum_q + 32'sd128) >>> FreqFrac;
      CoreCodeBase:  code_fcw_q <= cfg_i.coef[CoefCodeBase] + 32'(code_sum_q);

      // history for the next dump
      CoreSyncUpdate: begin
        st_q.prev_sign <= prompt_i_q[15];
        st_q.angle <= angle_q;
        st_q.have_prev <= 1'b1;
        st_q.last_epoch <= epoch_i[7:0];
      end
      default: ;
    endcase
  end

  assign busy_o = (state_q != CoreIdle);
  assign done_o = (state_q == CoreDone);
  assign state_o = st_q;
  assign carr_fcw_o = carr_fcw_q;
  assign code_fcw_o = code_fcw_q;
  assign coh_valid_o = coh_valid;
  assign coh_o = coh;
  assign sec_valid_o = sec_valid;
  assign sec_phase_o = sec_phase;

  `CPH_ASSERT(CoreStartIdle, start_i |-> state_q == CoreIdle)
  `CPH_ASSERT(CoreDivStartFree, div_start |-> !div_busy)
  `CPH_ASSERT(CoreCordicStartFree, cordic_start |-> !cordic_busy)
  `CPH_ASSERT(CoreRemainderRange, state_q == CoreSeedSet |-> div_remainder < 32'(SecPeriod))
  `CPH_ASSERT_KNOWN(CoreStateKnown, state_q)
  `CPH_ASSERT(AmpSeedAfterCordic, mul_valid && mul_tag == TagAmp |-> $past(cordic_done_q))

endmodule
