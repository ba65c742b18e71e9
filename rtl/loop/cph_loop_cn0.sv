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
    input  logic        [ 4:0] dump_epochs_i,
    input  logic        [15:0] prompt_abs_i,
    input  logic        [31:0] prompt_power_i,
    input  logic               mul_valid_i,
    input  mul_tag_e           mul_tag_i,
    input  logic signed [31:0] mul_product_i,
    input  loop_state_t        state_i,
    output loop_state_t        state_o,
    output logic               block_take_o,
    output logic               db_skip_o,
    output logic signed [15:0] log_ratio_o
);

  localparam logic [15:0] Cn0Max = 16'hFFFF;

  // log2 in 5.10, piecewise-linear mantissa with a 64-entry correction (error below 0.004 octave)
  localparam int unsigned LogFrac = 10;
  localparam logic [63:0][6:0] Log2Corr = {
    7'd3,
    7'd7,
    7'd11,
    7'd15,
    7'd20,
    7'd24,
    7'd27,
    7'd31,
    7'd35,
    7'd39,
    7'd42,
    7'd45,
    7'd49,
    7'd52,
    7'd55,
    7'd58,
    7'd61,
    7'd63,
    7'd66,
    7'd68,
    7'd71,
    7'd73,
    7'd75,
    7'd77,
    7'd79,
    7'd80,
    7'd82,
    7'd83,
    7'd84,
    7'd85,
    7'd86,
    7'd87,
    7'd88,
    7'd88,
    7'd88,
    7'd89,
    7'd88,
    7'd88,
    7'd88,
    7'd87,
    7'd86,
    7'd85,
    7'd84,
    7'd83,
    7'd81,
    7'd80,
    7'd77,
    7'd75,
    7'd73,
    7'd70,
    7'd67,
    7'd64,
    7'd61,
    7'd57,
    7'd53,
    7'd49,
    7'd44,
    7'd39,
    7'd34,
    7'd29,
    7'd23,
    7'd17,
    7'd11,
    7'd4
  };

  function automatic logic [LogFrac+4:0] log2_fixed(logic [31:0] value);
    logic [4:0] msb;
    logic [LogFrac-1:0] frac;
    msb = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) begin
        msb = 5'(b);
      end
    end
    frac = LogFrac'({value, LogFrac'(0)} >> msb);
    return {msb, LogFrac'(0)} + (LogFrac + 5)'(frac) + (LogFrac + 5)'(Log2Corr[frac[LogFrac-1-:6]]);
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
  logic [PowerWidth-1:0] mean_power_q;
  logic [SumPowerWidth-1:0] power_half;

  assign power_half = (block_shift_i == '0) ? '0 : SumPowerWidth'(1) << (block_shift_i - 3'd1);
  logic signed [32:0] noise_power_q;
  logic [LogFrac+4:0] log_signal_q;
  logic [LogFrac+4:0] log_noise_q;
  logic signed [LogFrac+5:0] log_diff;
  logic signed [31:0] db_q;

  // block estimate
  always_ff @(posedge clk_i) begin
    // The block mean of |I| keeps eight fractional bits and is squared as the integer part
    // squared plus twice the cross term, because at high C/N0 the noise is a small difference
    // of two large powers.
    if (mul_valid_i && mul_tag_i == TagSignal) begin
      signal_power_q <= mul_product_i;
    end
    if (mul_valid_i && mul_tag_i == TagSignalFrac) begin
      signal_power_q <= signal_power_q + mul_product_i;
    end
    if (mul_valid_i && mul_tag_i == TagDb) begin
      db_q <= mul_product_i;
    end

    unique case (step_i)
      CoreBlockMul: mean_power_q <= PowerWidth'((state_i.sum_power + power_half) >> block_shift_i);
      CoreBlockNoise: begin
        noise_power_q <= $signed({2'b00, mean_power_q}) - $signed({1'b0, signal_power_q});
      end
      CoreBlockLog: begin
        log_signal_q <= log2_fixed(signal_power_q);
        log_noise_q  <= log2_fixed(32'(noise_power_q));
      end
      default: ;
    endcase
  end

  // A dump enters the block only if its own interval spans the length in effect. The epochs since
  // the last processed dump cannot show this, because a first long dump that spans fewer than L
  // epochs can come L epochs after it when the loops skipped the dumps in between.
  logic [7:0] block_interval;

  assign block_interval = state_i.long_sums ? coh_epochs(coh_target_i) : 8'd1;

  assign block_take_o   = {3'd0, dump_epochs_i} == block_interval;

  logic signed [31:0] cn0_db;

  assign cn0_db      = db_q + $signed({16'd0, db_offset(block_interval)});
  assign db_skip_o   = (signal_power_q == '0) || (noise_power_q <= 0);
  // ratio rounded once to the 8.8 of the dB multiply
  assign log_diff    = $signed({1'b0, log_signal_q}) - $signed({1'b0, log_noise_q});
  assign log_ratio_o = 16'((log_diff + (LogFrac + 6)'(2)) >>> (LogFrac - 8));

  // the other fields of the state pass through unchanged
  always_comb begin
    state_o = state_i;

    // noise of the long sums and a new block from the first dump at the long length
    if (restart_i) begin
      state_o.noise = PowerWidth'(times_length_sat(32'(state_i.noise), coh_target_i, PowerWidth));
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
        if (block_take_o) begin
          state_o.sum_amp = state_i.sum_amp + SumAmpWidth'(prompt_abs_i);
          state_o.sum_power = state_i.sum_power + SumPowerWidth'(prompt_power_i);
          state_o.block_count = state_i.block_count + MaxBlockShift'(1);
        end
      end
      CoreBlockLog: begin
        if (signal_power_q == '0) begin
          state_o.cn0 = '0;
        end else if (noise_power_q <= 0) begin
          state_o.cn0 = Cn0Max;
        end
        state_o.noise = (noise_power_q <= 0) ? '0 : PowerWidth'(noise_power_q);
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
