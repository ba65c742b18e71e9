`include "cph_assert.svh"

module cph_loop_core
  import cph_pkg::*;
  import cph_loop_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  logic                             seed_i,
    input  cplx_t                            early_i,
    input  cplx_t                            prompt_i,
    input  cplx_t                            late_i,
    input  logic        [LoopEpochWidth-1:0] epoch_i,
    input  logic        [              31:0] carr_fcw_next_i,
    input  logic        [              31:0] code_fcw_next_i,
    input  dump_align_t                      align_i,
    input  loop_state_t                      state_i,
    input  loop_cfg_t                        cfg_i,
    output logic                             busy_o,
    output logic                             done_o,
    output loop_state_t                      state_o,
    output logic        [              31:0] carr_fcw_o,
    output logic        [              31:0] code_fcw_o,
    output logic                             coh_valid_o,
    output coh_e                             coh_o,
    output logic                             sec_valid_o,
    output sec_t                             sec_offset_o
);

  localparam logic signed [15:0] SatMax = 16'sh7FFF;
  localparam logic [15:0] InvGain = 16'd19898;
  localparam logic [15:0] DbPerOctave = 16'd771;
  localparam int unsigned HalfWrap = 1 << 14;

  core_state_e step;
  logic [2:0] issue;
  logic seed;
  logic block_end;
  logic cordic_done_q;

  // configuration fields
  sig_e sig;
  logic keep_fll;
  logic sync_enable;
  coh_e coh_target;
  logic [3:0] sum_shift;
  logic [2:0] block_shift;
  logic [3:0] smooth_shift;
  logic [3:0] int_shift;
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
  assign int_shift = cfg_i.ctrl[CtrlDllIntLsb+:4];
  assign lock_threshold = cfg_i.ctrl[CtrlLockLsb+:8];

  for (genvar k = 0; k < LoopCoefs - 1; k++) begin : g_coef
    assign coef[k] = coef_t'(cfg_i.coef[k]);
  end

  // working registers
  err_t prompt_i_q;
  err_t prompt_q_q;
  logic [31:0] prompt_power_q;
  logic [31:0] early_power_q;
  logic [31:0] late_power_q;
  logic [7:0] interval_q;
  logic rescale_q;
  logic held_q;
  logic skipped_q;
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
  logic [23:0] amp_seed_q;
  logic [31:0] seed_power_q;
  loop_state_t st_q;

  // synchronization, C/N0, lock and filters
  loop_state_t sync_state;
  loop_state_t cn0_state;
  loop_state_t step_state;
  logic db_skip;
  logic signed [15:0] log_ratio;
  logic lengthen;
  logic coh_valid;
  coh_e coh;
  logic sec_valid;
  sec_t sec_offset;

  // shared arithmetic
  logic mul_valid;
  logic signed [15:0] mul_a;
  logic signed [15:0] mul_b;
  logic [5:0] mul_shift;
  mul_tag_e mul_tag;
  logic mul_valid_out;
  logic signed [31:0] mul_product;
  logic [4:0] mul_tag_raw;
  mul_tag_e mul_tag_out;
  mul_req_t filter_mul;

  cph_loop_mul #(
      .TagWidth(5)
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
  logic div_round;
  logic div_negate;
  logic [47:0] div_dividend;
  logic [31:0] div_divisor;
  logic div_busy;
  logic div_done;
  logic signed [15:0] div_ratio;

  cph_loop_div u_div (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(div_start),
      .round_i(div_round),
      .negate_i(div_negate),
      .dividend_i(div_dividend),
      .divisor_i(div_divisor),
      .busy_o(div_busy),
      .done_o(div_done),
      .ratio_o(div_ratio)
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

  logic [LoopEpochWidth-1:0] epoch_gap;
  logic [7:0] interval;
  sec_t dump_offset;
  logic [7:0] length_in_effect;
  logic long_dump;
  logic restart_block;
  logic nh_in_effect;
  logic sync_pending;

  // epochs since the last processed dump, saturated
  assign epoch_gap = epoch_i - state_i.last_epoch;
  assign interval = (epoch_gap > LoopEpochWidth'(8'hFF)) ? 8'hFF : epoch_gap[7:0];

  // The engine reports the count and index of every dump epoch, so the loops never carry them
  // across skipped dumps. Their difference only changes where an update loads a new index.
  assign dump_offset = sec_sub(align_i.sec_index, align_i.epoch_mod);
  assign nh_in_effect = state_i.sec_sync && dump_offset == state_i.sec_target;

  assign length_in_effect = state_i.long_sums ? coh_epochs(coh_target) : 8'd1;
  assign long_dump = state_i.long_posted && coh_target != Coh1 && align_i.coh == coh_target &&
      align_i.epochs > 5'd1;
  assign sync_pending = sync_enable && (sig == SigCa || sig == SigL5);
  assign restart_block = rescale_q && step == CoreSquare && issue == 3'd0;

  // The seed dump spans k epochs and is scaled to the length that the seed's own post sets, the
  // amplitude through the CORDIC gain correction and the prompt power in two halves.
  localparam int unsigned MaxSpan = SecPeriod;

  function automatic ratio_t [MaxSpan:0] span_ratios(longint unsigned num, logic squared);
    ratio_t [MaxSpan:0] ratios;
    for (int k = 0; k <= MaxSpan; k++) begin
      longint unsigned den;
      den = (k == 0) ? 1 : (squared ? longint'(k * k) : longint'(k));
      ratios[k] = ratio_of(num, den);
    end
    return ratios;
  endfunction

  localparam ratio_t [MaxSpan:0] AmpPerSpan = span_ratios(longint'(InvGain), 1'b0);
  localparam ratio_t [MaxSpan:0] PowerPerSpan = span_ratios(1, 1'b1);

  logic [4:0] seed_span;
  coh_e seed_coh;
  ratio_t amp_ratio;
  ratio_t power_ratio;
  logic [31:0] span_power;
  logic [23:0] seed_amp;

  // the first dump after OPEN spans no whole epoch and is taken as one
  assign seed_span = (align_i.epochs == '0 || align_i.epochs > 5'(MaxSpan)) ? 5'd1 :
      align_i.epochs;
  assign seed_coh = sync_pending ? Coh1 : coh_target;
  assign amp_ratio = AmpPerSpan[seed_span];
  assign power_ratio = PowerPerSpan[seed_span];
  assign span_power = (seed_span == 5'd1) ? prompt_power_q : seed_power_q;
  assign seed_amp = 24'(times_length_sat(32'(amp_seed_q), seed_coh, 24));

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

  // The tracked sums are turned so that a locked channel lies on I, then scaled, two values a
  // cycle: the prompt at the load and the early and late sums as their squares are issued.
  cplx_t scale_source;
  logic signed [31:0] turned_i;
  logic signed [31:0] turned_q;
  err_t scaled_i;
  err_t scaled_q;

  always_comb begin
    if (step == CoreSquare && issue[2]) begin
      scale_source = late_i;
    end else if (step == CoreSquare && issue[1]) begin
      scale_source = early_i;
    end else begin
      scale_source = prompt_i;
    end
    turned_i = (sig == SigL5) ? scale_source.q : scale_source.i;
    turned_q = (sig == SigL5) ? -scale_source.i : scale_source.q;
  end

  assign scaled_i = scale(turned_i, sum_shift);
  assign scaled_q = scale(turned_q, sum_shift);

  // multiplier issue, registered into the first multiplier stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid <= 1'b0;
      mul_tag   <= TagPromptI;
    end else begin
      mul_valid <= filter_mul.valid;
      mul_shift <= filter_mul.shift;
      if (filter_mul.valid) begin
        mul_tag <= filter_mul.tag;
        mul_a   <= filter_mul.a;
        mul_b   <= filter_mul.b;
      end
      unique case (step)
        CoreSquare: begin
          mul_valid <= 1'b1;
          mul_tag   <= mul_tag_e'(5'(issue));
          unique case (issue)
            3'd0: begin
              mul_a <= prompt_i_q;
              mul_b <= prompt_i_q;
            end
            3'd1: begin
              mul_a <= prompt_q_q;
              mul_b <= prompt_q_q;
            end
            3'd2, 3'd4: begin
              mul_a <= scaled_i;
              mul_b <= scaled_i;
            end
            default: begin
              mul_a <= scaled_q;
              mul_b <= scaled_q;
            end
          endcase
        end
        CoreSeedAmp: begin
          mul_valid <= cordic_done_q;
          mul_tag <= TagAmp;
          mul_a <= 16'(magnitude_q >> 2);
          mul_b <= amp_ratio.mant;
          mul_shift <= 6'd5 + amp_ratio.shift;
        end

        // a seed of one epoch keeps its prompt power as it is
        CoreSeedPower: begin
          mul_valid <= seed_span != 5'd1;
          mul_tag <= TagSeedPower;
          mul_a <= 16'(prompt_power_q[30:16]);
          mul_b <= power_ratio.mant;
          mul_shift <= power_ratio.shift - 6'd16;
        end
        CoreSeedPowerLow: begin
          mul_valid <= seed_span != 5'd1;
          mul_tag <= TagSeedPowerLow;
          mul_a <= 16'(prompt_power_q[15:1]);
          mul_b <= power_ratio.mant;
          mul_shift <= power_ratio.shift - 6'd1;
        end
        CoreBlockMul: begin
          mul_valid <= 1'b1;
          mul_tag <= TagSignal;
          mul_a <= 16'(st_q.sum_amp >> block_shift);
          mul_b <= 16'(st_q.sum_amp >> block_shift);
        end
        CoreBlockFrac: begin
          mul_valid <= 1'b1;
          mul_tag <= TagSignalFrac;
          mul_a <= 16'(st_q.sum_amp >> block_shift);
          mul_b <= 16'(8'({st_q.sum_amp, 8'd0} >> block_shift));
          mul_shift <= 6'd7;
        end
        CoreBlockDiff: begin
          mul_valid <= 1'b1;
          mul_tag <= TagDb;
          mul_a <= log_ratio;
          mul_b <= DbPerOctave;
          mul_shift <= 6'd8;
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
      div_start  <= 1'b0;
      div_round  <= 1'b0;
      div_negate <= 1'b0;
      unique case (step)
        CoreDivPhase: begin
          div_start <= 1'b1;
          div_negate <= costas_q ? (prompt_q_q[15] ^ prompt_i_q[15]) : (prompt_q_q[15] ^ st_q.polarity);
          div_dividend <= 48'(prompt_q_abs) << (PhaseFrac + AmpFrac);
          div_divisor <= (st_q.amp == '0) ? 32'd1 : 32'(st_q.amp);
        end
        CoreDllDen: begin
          div_start <= 1'b1;
          div_round <= 1'b1;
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

  assign cordic_start = (step == CoreSquare) && (issue == 3'd0);

  cph_loop_sync u_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .step_i(step),
      .sig_i(sig),
      .sync_enable_i(sync_enable),
      .coh_target_i(coh_target),
      .interval_i(interval_q),
      .sign_i(prompt_i_q[15]),
      .align_i(align_i),
      .dump_offset_i(dump_offset),
      .state_i(st_q),
      .state_o(sync_state),
      .lengthen_o(lengthen),
      .coh_valid_o(coh_valid),
      .coh_o(coh),
      .sec_valid_o(sec_valid),
      .sec_offset_o(sec_offset)
  );

  logic block_take;

  cph_loop_cn0 u_cn0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .step_i(step),
      .keep_fll_i(keep_fll),
      .block_shift_i(block_shift),
      .coh_target_i(coh_target),
      .restart_i(restart_block),
      .lock_threshold_i(lock_threshold),
      .dump_epochs_i(align_i.epochs),
      .prompt_abs_i(prompt_i_abs),
      .prompt_power_i(prompt_power_q),
      .mul_valid_i(mul_valid_out),
      .mul_tag_i(mul_tag_out),
      .mul_product_i(mul_product),
      .state_i(sync_state),
      .state_o(cn0_state),
      .block_take_o(block_take),
      .db_skip_o(db_skip),
      .log_ratio_o(log_ratio)
  );

  cph_loop_filter u_filter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .step_i(step),
      .issue_i(issue),
      .coef_i(coef),
      .code_base_i(cfg_i.coef[CoefCodeBase]),
      .coh_target_i(coh_target),
      .int_shift_i(int_shift),
      .lengthen_i(lengthen),
      .held_i(held_q),
      .phase_err_i(phase_err_q),
      .freq_err_i(freq_err_q),
      .dll_err_i(dll_err_q),
      .carr_fcw_next_i(carr_fcw_next_i),
      .code_fcw_next_i(code_fcw_next_i),
      .mul_valid_i(mul_valid_out),
      .mul_tag_i(mul_tag_out),
      .mul_product_i(mul_product),
      .state_i(cn0_state),
      .mul_req_o(filter_mul),
      .state_o(step_state),
      .carr_fcw_o(carr_fcw_o),
      .code_fcw_o(code_fcw_o)
  );

  // cordic result of this dump is in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_done_q <= 1'b0;
    end else if (step == CoreLoad) begin
      cordic_done_q <= 1'b0;
    end else if (cordic_done) begin
      cordic_done_q <= 1'b1;
    end
  end

  assign block_end = block_take && (st_q.block_count + 8'd1) == (8'd1 << block_shift);

  cph_loop_seq u_seq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .seed_i(seed_i),
      .mul_valid_i(mul_valid_out),
      .mul_tag_i(mul_tag_out),
      .div_done_i(div_done),
      .cordic_ready_i(cordic_done_q),
      .block_end_i(block_end),
      .db_skip_i(db_skip),
      .step_o(step),
      .issue_o(issue),
      .seed_o(seed)
  );

  // datapath
  always_ff @(posedge clk_i) begin
    // u_sync, u_cn0 and u_filter return st_q with their own fields stepped, the arms below write
    // the rest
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
        TagAmp: amp_seed_q <= 24'(mul_product);
        TagSeedPower: seed_power_q <= mul_product;
        TagSeedPowerLow: seed_power_q <= seed_power_q + mul_product;
        default: ;
      endcase
    end

    if (cordic_done) begin
      angle_q <= cordic_angle;
      magnitude_q <= cordic_magnitude;
    end

    unique case (step)
      CoreLoad: begin
        prompt_i_q <= scaled_i;
        prompt_q_q <= scaled_q;
        st_q <= state_i;
        interval_q <= interval;
        rescale_q <= !seed && long_dump && !state_i.long_sums;
        held_q <= {3'd0, align_i.epochs} != length_in_effect && !long_dump;
        skipped_q <= !(state_i.long_posted && !state_i.long_sums && coh_target != Coh1) &&
            interval != length_in_effect;
        costas_q <= (sig == SigCa) || (sig == SigL5 && sync_enable && !nh_in_effect);
      end

      // The first dump at the long length carries sums about L times those the smoothed values
      // were formed from, so these are raised before the dump is used.
      CoreSquare: begin
        if (rescale_q && issue == 3'd0) begin
          st_q.amp <= 24'(times_length_sat(32'(st_q.amp), coh_target, 24));
          st_q.power <= times_length_sat(st_q.power, coh_target, 32);
          st_q.long_sums <= 1'b1;
        end
        if (rescale_q && issue == 3'd1) begin
          st_q.quad  <= st_q.amp >> 1;
          st_q.power <= times_length_sat(st_q.power, coh_target, 32);
        end
      end

      // seed of the discriminator history
      CoreSeedDiff: seed_power_q <= times_length_sat(span_power, seed_coh, 32);
      CoreSeedSet: begin
        st_q.long_sums <= seed_coh != Coh1;
        st_q.amp <= seed_amp;
        // quadrature starts at the lock threshold, so a channel handed over in lock is
        // declared locked within a few dumps and one that is not stays with the FLL
        st_q.quad <= seed_amp >> 1;
        st_q.power <= times_length_sat(seed_power_q, seed_coh, 32);
        st_q.angle <= angle_q;
        st_q.have_prev <= 1'b1;
        st_q.prev_sign <= prompt_i_q[15];
        st_q.last_epoch <= epoch_i;
      end

      // smoothed amplitude, quadrature and prompt power
      CoreSmoothDelta: begin
        amp_delta_q <= $signed({1'b0, prompt_i_abs, 8'd0}) - $signed({1'b0, st_q.amp});
        quad_delta_q <= $signed({1'b0, prompt_q_abs, 8'd0}) - $signed({1'b0, st_q.quad});
        power_delta_q <= $signed({1'b0, prompt_power_q}) - $signed({1'b0, st_q.power});
        dll_num_q <= $signed({1'b0, early_power_q}) - $signed({1'b0, late_power_q});
      end
      // A dump that spans another length than the smoothed values hold is left out of them and
      // out of the filters. Only a dump at the long length may be shorter, as the first one is.
      CoreSmoothApply: begin
        if (!held_q) begin
          st_q.amp   <= 24'($signed({1'b0, st_q.amp}) + (amp_delta_q >>> smooth_shift));
          st_q.quad  <= 24'($signed({1'b0, st_q.quad}) + (quad_delta_q >>> smooth_shift));
          st_q.power <= 32'($signed({1'b0, st_q.power}) + (power_delta_q >>> smooth_shift));
        end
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
          // the angle step over a skipped dump spans more than one update
          if (!st_q.have_prev || skipped_q) begin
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

      // history for the next dump
      CoreSyncUpdate: begin
        st_q.prev_sign <= prompt_i_q[15];
        st_q.angle <= angle_q;
        st_q.have_prev <= 1'b1;
        st_q.last_epoch <= epoch_i;
      end
      default: ;
    endcase
  end

  assign busy_o = (step != CoreIdle);
  assign done_o = (step == CoreDone);
  assign state_o = st_q;
  assign coh_valid_o = coh_valid;
  assign coh_o = coh;
  assign sec_valid_o = sec_valid;
  assign sec_offset_o = sec_offset;

  `CPH_COVER(CoreIntervalSaturated, step == CoreLoad && epoch_gap > LoopEpochWidth'(8'hFF))

  `CPH_ASSERT(CoreDivStartFree, div_start |-> !div_busy)
  `CPH_ASSERT(CoreCordicStartFree, cordic_start |-> !cordic_busy)
  `CPH_ASSERT(AmpSeedAfterCordic, mul_valid && mul_tag == TagAmp |-> $past(cordic_done_q))
  `CPH_ASSERT(CoreSumsHeld, step != CoreIdle |-> $stable({early_i, prompt_i, late_i}))
  `CPH_ASSERT(CoreSeedSpan, step == CoreSeedSet |-> align_i.epochs <= 5'(MaxSpan))

endmodule
