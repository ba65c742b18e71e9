`include "cph_assert.svh"

module cph_aj_in
  import cph_aj_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       adc_strobe_i,
    input  adc_iq_t     [NumBands-1:0] adc_i,
    input  band_cfg_t   [NumBands-1:0] cfg_i,
    input  frame_ctrl_t                frame_ctrl_i,
    input  logic        [NumBands-1:0] post_active_i,
    output logic                       frame_o,
    output index_t                     frame_index_o,
    output logic                       overrun_o,
    output adc_iq_t     [NumBands-1:0] sample_o,
    output logic        [NumBands-1:0] clipped_o,
    output in_stats_t   [NumBands-1:0] stats_o
);

  localparam int unsigned GapWidth = 4;
  localparam logic [GapWidth-1:0] GapMax = '1;
  localparam int unsigned Steps = 9;
  localparam int unsigned Parts = 2 * NumBands;
  localparam int unsigned DiffWidth = DcWidth + 1;
  localparam int unsigned RoundedWidth = AdcWidth + 1;
  localparam int unsigned CleanWidth = AdcWidth + 2;
  localparam int unsigned SquareWidth = 2 * AdcWidth - 1;
  localparam logic signed [AdcWidth-1:0] AdcMax = {1'b0, {(AdcWidth - 1) {1'b1}}};
  localparam logic signed [AdcWidth-1:0] AdcMin = {1'b1, {(AdcWidth - 1) {1'b0}}};
  localparam logic [4:0] DcShiftMin = 5'd8;
  localparam logic [4:0] DcShiftMax = 5'd24;
  localparam int unsigned PowerSumWidth = SquareWidth + 1 + int'(WindowMax);

  function automatic logic is_clipped(logic signed [AdcWidth-1:0] value);
    return (value == AdcMin) || (value == AdcMax);
  endfunction

  // strobe check
  logic [GapWidth-1:0] gap_q;
  logic [GapWidth-1:0] gap_d;
  logic                accept;
  logic                overrun_q;
  logic                frame_q;
  logic [   Steps-1:0] step_q;

  assign accept = adc_strobe_i && (gap_q >= GapWidth'(CyclesPerSample));

  always_comb begin
    gap_d = gap_q;
    if (accept) begin
      gap_d = GapWidth'(1);
    end else if (gap_q != GapMax) begin
      gap_d = gap_q + GapWidth'(1);
    end
  end

  // step_q[s] is high in cycle a + 2 + s of accepted strobe a
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q     <= GapMax;
      overrun_q <= 1'b0;
      frame_q   <= 1'b0;
      step_q    <= '0;
    end else begin
      gap_q     <= gap_d;
      overrun_q <= adc_strobe_i && !accept;
      frame_q   <= accept;
      step_q    <= {step_q[Steps-2:0], frame_q};
    end
  end

  assign frame_o   = frame_q;
  assign overrun_o = overrun_q;

  // frame index
  // The high word of the next index takes its carry one cycle after the low word, which the
  // strobe spacing leaves whole long before the next accept.
  logic   [31:0] next_lo_q;
  logic   [31:0] next_hi_q;
  logic          carry_q;
  index_t        index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_lo_q <= '0;
      next_hi_q <= '0;
      carry_q   <= 1'b0;
      index_q   <= '0;
    end else begin
      carry_q <= 1'b0;
      if (accept) begin
        index_q   <= {next_hi_q, next_lo_q};
        next_lo_q <= next_lo_q + 32'd1;
        carry_q   <= &next_lo_q;
      end
      if (carry_q) begin
        next_hi_q <= next_hi_q + 32'd1;
      end
    end
  end

  assign frame_index_o = index_q;

  // adc port registers
  adc_iq_t [NumBands-1:0] adc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_q <= '0;
    end else if (accept) begin
      adc_q <= adc_i;
    end
  end

  // window end
  logic [4:0] window_shift;
  logic       window_last;
  logic       window_restart;

  assign window_shift = clamp_window(frame_ctrl_i.window_shift);
  assign window_last = frame_ctrl_i.window_last;
  assign window_restart = frame_ctrl_i.window_restart;

  adc_iq_t [NumBands-1:0] clean_q;

  assign sample_o = clean_q;

  // input power
  // One squarer serves the six components in steps 1 to 6, and each band adds its two squares in
  // the following two steps. A window's sum is read and cleared in step 8, before the next frame
  // adds to it.
  logic signed [   AdcWidth-1:0] square_in;
  logic        [SquareWidth-1:0] square_q;

  always_comb begin
    square_in = '0;
    for (int j = 0; j < Parts; j++) begin
      if (step_q[1+j]) begin
        square_in = (j % 2 == 0) ? clean_q[j/2].i : clean_q[j/2].q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_q <= '0;
    end else begin
      square_q <= SquareWidth'(square_in * square_in);
    end
  end

  for (genvar b = 0; b < NumBands; b++) begin : g_band
    logic        [         4:0] dc_shift;
    logic                       dc_en;
    logic                       dc_en_q;
    logic                       dc_clear;
    logic                       dc_hold;
    logic signed [AdcWidth-1:0] raw      [2];
    logic signed [AdcWidth-1:0] clean    [2];

    assign dc_shift = clamp_shift(cfg_i[b].dc_shift, DcShiftMin, DcShiftMax);
    assign dc_en    = cfg_i[b].ctrl.dc_en;
    assign raw[0]   = adc_q[b].i;
    assign raw[1]   = adc_q[b].q;

    // a commit that turns dc removal on or off starts from a cleared estimate
    assign dc_clear = !dc_en || (frame_ctrl_i.commit[b] && (dc_en != dc_en_q));

    // The blanker leaves its post counter of the last frame for every band by step 2, so the
    // estimate updates there rather than in step 1.
    assign dc_hold = cfg_i[b].ctrl.blank_en && post_active_i[b];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dc_en_q <= BandCfgReset.ctrl.dc_en;
      end else if (step_q[0]) begin
        dc_en_q <= dc_en;
      end
    end

    // dc removal
    for (genvar c = 0; c < 2; c++) begin : g_part
      logic signed [     DcWidth-1:0] dc_q;
      logic signed [     DcWidth-1:0] dc_now;
      logic signed [    AdcWidth-1:0] dc_whole;
      logic signed [RoundedWidth-1:0] dc_rounded;
      logic signed [  CleanWidth-1:0] clean_wide;
      logic signed [   DiffWidth-1:0] diff_q;
      logic signed [     DcWidth-1:0] dc_next;

      assign dc_now = dc_clear ? '0 : dc_q;
      assign dc_whole = dc_now[DcWidth-1:DcFrac];
      assign dc_rounded = RoundedWidth'(dc_whole) + RoundedWidth'({1'b0, dc_now[DcFrac-1]});
      assign clean_wide = CleanWidth'(raw[c]) - CleanWidth'(dc_rounded);

      always_comb begin
        clean[c] = AdcWidth'(clean_wide);
        if (clean_wide > CleanWidth'(AdcMax)) begin
          clean[c] = AdcMax;
        end else if (clean_wide < CleanWidth'(AdcMin)) begin
          clean[c] = AdcMin;
        end
      end

      assign dc_next = dc_q + DcWidth'(diff_q >>> dc_shift);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          dc_q   <= '0;
          diff_q <= '0;
        end else begin
          if (step_q[0]) begin
            dc_q   <= dc_now;
            diff_q <= DiffWidth'($signed({raw[c], DcFrac'(0)})) - DiffWidth'(dc_now);
          end
          if (step_q[2] && dc_en && !dc_hold) begin
            dc_q <= dc_next;
          end
        end
      end
    end

    // output sample
    logic clipped_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clean_q[b] <= '0;
        clipped_q  <= 1'b0;
      end else if (step_q[0]) begin
        clean_q[b].i <= clean[0];
        clean_q[b].q <= clean[1];
        clipped_q    <= is_clipped(raw[0]) || is_clipped(raw[1]);
      end
    end

    assign clipped_o[b] = clipped_q;

    // input statistics
    logic                          power_first;
    logic                          power_second;
    logic      [PowerSumWidth-1:0] power_sum_q;
    logic      [PowerSumWidth-1:0] power_next;
    logic      [PowerSumWidth-1:0] power_mean;
    logic      [             31:0] clip_count_q;
    logic      [             31:0] clip_next;
    in_stats_t                     stats_q;

    assign power_first = step_q[2+2*b];
    assign power_second = step_q[3+2*b];
    // a restarted window drops the sums so far
    assign power_next   = ((power_first && window_restart) ? '0 : power_sum_q) + PowerSumWidth'(square_q);
    assign clip_next = (window_restart ? '0 : clip_count_q) + 32'(clipped_q);
    assign power_mean = power_sum_q >> window_shift;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        power_sum_q  <= '0;
        clip_count_q <= '0;
        stats_q      <= '0;
      end else begin
        if (step_q[1]) begin
          clip_count_q <= window_last ? '0 : clip_next;
          if (window_last) begin
            stats_q.clipped <= clip_next;
          end
        end
        if (power_first || power_second) begin
          power_sum_q <= power_next;
        end
        if (step_q[Steps-1] && window_last) begin
          power_sum_q      <= '0;
          stats_q.in_power <= (|power_mean[PowerSumWidth-1:32]) ? '1 : power_mean[31:0];
        end
      end
    end

    assign stats_o[b] = stats_q;

    `CPH_COVER(DcToggled, step_q[0] && frame_ctrl_i.commit[b] && dc_en != dc_en_q)
    `CPH_COVER(DcHeld, step_q[2] && dc_en && dc_hold)
  end

  // checks
  logic [CyclesPerSample-2:0] accept_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= {accept_history_q[CyclesPerSample-3:0], accept};
    end
  end

  `CPH_ASSERT(AcceptSpacing, accept |-> accept_history_q == '0)
  `CPH_ASSERT(AcceptWhenFree, adc_strobe_i && accept_history_q == '0 |-> accept)
  // In the last cycle of reset accept already follows a strobe while the flops stay cleared, so the
  // checks of the next cycle look back only at cycles out of reset.
  `CPH_ASSERT(OverrunOnDrop, $past(rst_ni) |-> overrun_q == $past(adc_strobe_i && !accept))
  `CPH_ASSERT(FrameAfterAccept, $past(rst_ni) |-> frame_q == $past(accept))
  `CPH_ASSERT(IndexWhole, accept |-> !carry_q)
  `CPH_ASSERT(IndexStep, frame_q |-> index_q == $past({next_hi_q, next_lo_q}))
  `CPH_ASSERT_KNOWN(FrameKnown, frame_q)
  `CPH_ASSERT_KNOWN(OverrunKnown, overrun_q)

  `CPH_COVER(StrobeDropped, adc_strobe_i && !accept)
  `CPH_COVER(StrobeAtNine, accept && accept_history_q == '0 && gap_q == GapWidth'(CyclesPerSample))

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i, frame_ctrl_i.load_gain};

endmodule
