`include "cph_assert.svh"

module cph_loop_cn0
  import cph_pkg::*;
  import cph_loop_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  core_state_e        step_i,
    input  logic               keep_fll_i,
    input  logic        [ 2:0] block_shift_i,
    input  coh_e               coh_target_i,
    input  logic               restart_i,
    input  logic        [ 7:0] lock_threshold_i,
    input  logic        [ 7:0] interval_i,
    input  logic        [15:0] prompt_abs_i,
    input  logic        [31:0] prompt_power_i,
    input  logic               mul_valid_i,
    input  mul_tag_e           mul_tag_i,
    input  logic signed [31:0] mul_product_i,
    input  loop_state_t        state_i,
    output loop_state_t        state_o,
    output logic               db_skip_o,
    output logic signed [15:0] log_ratio_o
);

  localparam logic [15:0] Cn0Max = 16'hFFFF;

  // log2 in 8.8, piecewise-linear mantissa with a 16-entry correction
  function automatic logic [13:0] log2_fixed(logic [31:0] value);
    logic [4:0] msb;
    logic [7:0] frac;
    logic [4:0] corr;
    msb = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) begin
        msb = 5'(b);
      end
    end
    frac = 8'({value, 8'd0} >> msb);
    unique case (frac[7:4])
      4'd0: corr = 5'd3;
      4'd1: corr = 5'd9;
      4'd2: corr = 5'd14;
      4'd3: corr = 5'd17;
      4'd4: corr = 5'd20;
      4'd5: corr = 5'd21;
      4'd6: corr = 5'd22;
      4'd7: corr = 5'd22;
      4'd8: corr = 5'd21;
      4'd9: corr = 5'd20;
      4'd10: corr = 5'd18;
      4'd11: corr = 5'd16;
      4'd12: corr = 5'd13;
      4'd13: corr = 5'd10;
      4'd14: corr = 5'd6;
      default: corr = 5'd2;
    endcase
    return {1'b0, msb, 8'd0} + 14'(frac) + 14'(corr);
  endfunction

  // 30 dB less 10log10 of the interval in epochs, in 8.8
  function automatic logic [15:0] db_offset(logic [7:0] epochs);
    unique case (epochs)
      8'd2: return 16'd7680 - 16'd771;
      8'd4: return 16'd7680 - 16'd1541;
      8'd5: return 16'd7680 - 16'd1789;
      8'd10: return 16'd7680 - 16'd2560;
      8'd20: return 16'd7680 - 16'd3331;
      default: return 16'd7680;
    endcase
  endfunction

  logic [31:0] signal_power_q;
  logic signed [32:0] noise_power_q;
  logic [13:0] log_signal_q;
  logic [13:0] log_noise_q;
  logic signed [31:0] db_q;

  // block estimate
  always_ff @(posedge clk_i) begin
    if (mul_valid_i && mul_tag_i == TagSignal) begin
      signal_power_q <= mul_product_i;
    end
    if (mul_valid_i && mul_tag_i == TagDb) begin
      db_q <= mul_product_i;
    end

    unique case (step_i)
      CoreBlockNoise: begin
        noise_power_q <= $signed({1'b0, state_i.sum_power}) - $signed({1'b0, signal_power_q});
      end
      CoreBlockLog: begin
        log_signal_q <= log2_fixed(signal_power_q);
        log_noise_q  <= log2_fixed(32'(noise_power_q));
      end
      default: ;
    endcase
  end

  logic signed [31:0] cn0_db;

  assign cn0_db      = db_q + $signed({16'd0, db_offset(interval_i)});
  assign db_skip_o   = (signal_power_q == '0) || (noise_power_q <= 0);
  assign log_ratio_o = 16'($signed({2'b00, log_signal_q}) - $signed({2'b00, log_noise_q}));

  // the other fields of the state pass through unchanged
  always_comb begin
    state_o = state_i;

    // noise of the long sums and a new block from the first dump at the long length
    if (restart_i) begin
      state_o.noise = times_length_sat(state_i.noise, coh_target_i, 32);
      state_o.sum_amp = '0;
      state_o.sum_power = '0;
      state_o.block_count = '0;
    end

    unique case (step_i)
      CoreSeedSet: begin
        state_o.noise = '0;
        state_o.sum_amp = '0;
        state_o.sum_power = '0;
        state_o.block_count = '0;
        state_o.cn0 = '0;
        state_o.phase_lock = 1'b0;
        state_o.code_lock = 1'b0;
        state_o.fll_on = 1'b1;
      end

      // lock with hysteresis, FLL released on lock
      CoreLock: begin
        if (state_i.phase_lock) begin
          state_o.phase_lock = !(state_i.amp < state_i.quad);
          state_o.fll_on = keep_fll_i || (state_i.amp < state_i.quad);
        end else begin
          state_o.phase_lock = state_i.amp > (state_i.quad << 1);
          state_o.fll_on = keep_fll_i || !(state_i.amp > (state_i.quad << 1));
        end
      end

      CoreBlock: begin
        state_o.sum_amp = state_i.sum_amp + 32'(prompt_abs_i);
        state_o.sum_power = state_i.sum_power + (prompt_power_i >> block_shift_i);
        state_o.block_count = state_i.block_count + 8'd1;
      end
      CoreBlockLog: begin
        if (signal_power_q == '0) begin
          state_o.cn0 = '0;
        end else if (noise_power_q <= 0) begin
          state_o.cn0 = Cn0Max;
        end
        state_o.noise = (noise_power_q <= 0) ? '0 : 32'(noise_power_q);
        state_o.sum_amp = '0;
        state_o.sum_power = '0;
        state_o.block_count = '0;
      end
      CoreBlockDb: begin
        if (cn0_db < 0) begin
          state_o.cn0 = '0;
        end else if (cn0_db > $signed({16'd0, Cn0Max})) begin
          state_o.cn0 = Cn0Max;
        end else begin
          state_o.cn0 = 16'(cn0_db);
        end
      end

      CoreAccPll: state_o.code_lock = (state_i.cn0[15:8] >= lock_threshold_i);

      default: ;
    endcase
  end

  `CPH_ASSERT(Cn0DbOperands, step_i == CoreBlockDiff |-> !db_skip_o)

endmodule
