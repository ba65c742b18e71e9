`include "cph_assert.svh"

module cph_aj_quant
  import cph_aj_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       frame_i,
    input  frame_ctrl_t                                frame_ctrl_i,
    input  band_cfg_t    [NumBands-1:0]                cfg_i,
    input  notch_out_t   [NumBands-1:0]                in_i,
    output logic                                       sample_strobe_o,
    output out_iq_t      [NumBands-1:0]                sample_o,
    output index_t                                     out_count_o,
    output logic         [NumBands-1:0][GainWidth-1:0] gain_o,
    output quant_stats_t [NumBands-1:0]                stats_o
);

  localparam int unsigned Steps = 9;
  localparam int unsigned Parts = 2 * NumBands;
  // the output register loads in cycle a + 5, so the strobe shows in a + 6
  localparam int unsigned OutStep = OutDelay - 3;
  localparam int unsigned ShiftBase = 10;
  localparam int unsigned GainShiftMax = 15;
  localparam int unsigned ProductWidth = NotchWidth + GainWidth;
  localparam int unsigned MagWidth = OutWidth + 1;
  localparam int unsigned WindowMaxLog = 15;
  localparam int unsigned SampleCountWidth = WindowMaxLog + 1;
  localparam int unsigned ComponentCountWidth = WindowMaxLog + 2;
  localparam int unsigned CompareWidth = ComponentCountWidth + 4;
  localparam int unsigned SquareWidth = 2 * NotchWidth - 1;
  localparam int unsigned OutPowerWidth = 2 * OutWidth;
  localparam int unsigned OutSumWidth = 32;
  localparam logic [3:0] GainWindowMin = 4'd7;
  localparam int unsigned NotchSumWidth = SquareWidth + 1 + int'(WindowMax);
  localparam logic [4:0] NotchMeanShift = 5'd6;
  localparam logic signed [OutWidth-1:0] OutMax = {1'b0, {(OutWidth - 1) {1'b1}}};
  localparam logic signed [OutWidth-1:0] OutMin = {1'b1, {(OutWidth - 1) {1'b0}}};

  function automatic logic [MagWidth-1:0] magnitude(logic signed [OutWidth-1:0] value);
    return value[OutWidth-1] ? -MagWidth'(value) : MagWidth'(value);
  endfunction

  // step_q[s] is high in cycle a + 2 + s of accepted strobe a
  logic [Steps-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[Steps-2:0], frame_i};
    end
  end

  // output strobe and count
  // The next count is formed over two cycles ahead of the strobe, so the 64-bit count changes in
  // one step with the strobe.
  logic          strobe_q;
  index_t        count_q;
  logic   [31:0] count_lo_q;
  logic   [31:0] count_hi_q;
  logic          count_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q      <= 1'b0;
      count_q       <= '0;
      count_lo_q    <= '0;
      count_hi_q    <= '0;
      count_carry_q <= 1'b0;
    end else begin
      strobe_q <= step_q[OutStep];
      if (step_q[0]) begin
        {count_carry_q, count_lo_q} <= {1'b0, count_q[31:0]} + 33'd1;
      end
      if (step_q[1]) begin
        count_hi_q <= count_q[63:32] + 32'(count_carry_q);
      end
      if (step_q[OutStep]) begin
        count_q <= {count_hi_q, count_lo_q};
      end
    end
  end

  assign sample_strobe_o = strobe_q;
  assign out_count_o     = count_q;

  // window end
  logic [4:0] window_shift;
  logic       window_last;
  logic       window_restart;

  assign window_shift = clamp_window(frame_ctrl_i.window_shift);
  assign window_last = frame_ctrl_i.window_last;
  assign window_restart = frame_ctrl_i.window_restart;

  // input register
  notch_out_t [NumBands-1:0] in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else if (step_q[0]) begin
      in_q <= in_i;
    end
  end

  // notch power
  // One squarer serves the six components in steps 1 to 6, and each band adds its two squares in
  // the following two steps. A window's sum is read and cleared in step 8, before the next frame
  // adds to it.
  logic signed [ NotchWidth-1:0] square_in;
  logic        [SquareWidth-1:0] square_q;

  always_comb begin
    square_in = '0;
    for (int j = 0; j < Parts; j++) begin
      if (step_q[1+j]) begin
        square_in = (j % 2 == 0) ? in_q[j/2].sample.i : in_q[j/2].sample.q;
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

  // gain
  // One multiplier pair scales band b in step b and the rounding of band b follows in step b + 1.
  // Band 0 is scaled straight from the input port, with the gain that a commit loads in the same
  // step, so all three bands reach the output register in step 3.
  logic        [    NumBands-1:0][GainWidth-1:0] gain_q;
  logic        [    NumBands-1:0]                load;
  notch_iq_t                                     scale_in;
  logic        [   GainWidth-1:0]                scale_gain;
  logic        [   GainWidth-1:0]                mantissa;
  logic        [             4:0]                shift_q;
  logic signed [ProductWidth-1:0]                product_q   [2];
  logic                                          round_blank;
  out_iq_t                                       rounded;
  out_iq_t     [    NumBands-2:0]                early_q;
  out_iq_t     [    NumBands-1:0]                sample_q;

  always_comb begin
    scale_in   = in_i[0].sample;
    scale_gain = load[0] ? cfg_i[0].gain : gain_q[0];
    for (int b = 1; b < NumBands; b++) begin
      if (step_q[b]) begin
        scale_in   = in_q[b].sample;
        scale_gain = gain_q[b];
      end
    end
  end

  assign mantissa = GainMantissa[scale_gain[3:0]];

  always_comb begin
    round_blank = 1'b0;
    for (int b = 0; b < NumBands; b++) begin
      if (step_q[b+1]) begin
        round_blank = in_q[b].blank;
      end
    end
  end

  // rnd(p, s) is formed as ((p >>> (s - 1)) + 1) >>> 1
  for (genvar c = 0; c < 2; c++) begin : g_part
    logic signed [ProductWidth-1:0] half;
    logic signed [  ProductWidth:0] whole;
    logic signed [    OutWidth-1:0] limited;

    assign half  = product_q[c] >>> (shift_q - 5'd1);
    assign whole = ((ProductWidth + 1)'(half) + (ProductWidth + 1)'(1)) >>> 1;

    always_comb begin
      limited = OutWidth'(whole);
      if (whole > (ProductWidth + 1)'(OutMax)) begin
        limited = OutMax;
      end else if (whole < (ProductWidth + 1)'(OutMin)) begin
        limited = OutMin;
      end
    end

    `CPH_COVER(OutputLimited,
               |step_q[NumBands:1] && !round_blank && whole > (ProductWidth + 1)'(OutMax))

    if (c == 0) begin : g_i
      assign rounded.i = round_blank ? '0 : limited;
    end else begin : g_q
      assign rounded.q = round_blank ? '0 : limited;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '{default: '0};
      shift_q   <= '0;
      early_q   <= '0;
      sample_q  <= '0;
    end else begin
      if (|step_q[NumBands-1:0]) begin
        product_q[0] <= ProductWidth'(scale_in.i * $signed({1'b0, mantissa}));
        product_q[1] <= ProductWidth'(scale_in.q * $signed({1'b0, mantissa}));
        shift_q      <= 5'(ShiftBase + GainShiftMax) - 5'(scale_gain[GainWidth-1:4]);
      end
      for (int b = 0; b < NumBands - 1; b++) begin
        if (step_q[b+1]) begin
          early_q[b] <= rounded;
        end
      end
      if (step_q[OutStep]) begin
        sample_q <= {rounded, early_q};
      end
    end
  end

  assign sample_o = sample_q;
  assign gain_o   = gain_q;

  for (genvar b = 0; b < NumBands; b++) begin : g_band
    band_cfg_t       cfg;
    logic      [3:0] gain_window;
    logic            blank;

    assign cfg = cfg_i[b];
    assign gain_window = (cfg.gain_window < GainWindowMin) ? GainWindowMin : cfg.gain_window;
    assign blank = in_q[b].blank;

    // commit
    logic loop_en_q;
    logic clear;

    assign load[b] = frame_ctrl_i.commit[b] && frame_ctrl_i.load_gain[b];
    assign clear   = load[b] || (frame_ctrl_i.commit[b] && cfg.ctrl.gain_loop && !loop_en_q);

    // gain loop
    logic [           MagWidth-1:0] threshold;
    logic [                    1:0] over;
    logic [   SampleCountWidth-1:0] samples_q;
    logic [ComponentCountWidth-1:0] components_q;
    logic [       CompareWidth-1:0] target;
    logic [       CompareWidth-1:0] scaled_count;
    logic [       CompareWidth-1:0] upper;
    logic [       CompareWidth-1:0] lower;
    logic                           window_full;
    logic                           gain_step;

    assign threshold = MagWidth'(cfg.mag_threshold);
    assign over[0] = magnitude(sample_q[b].i) >= threshold;
    assign over[1] = magnitude(sample_q[b].q) >= threshold;

    assign target = CompareWidth'(cfg.target) << (gain_window - GainWindowMin);
    assign scaled_count = CompareWidth'(components_q) << 3;
    assign upper = (target << 3) + target;
    assign lower = (target << 3) - target;
    assign window_full = samples_q >= (SampleCountWidth'(1) << gain_window);
    assign gain_step = step_q[5] && cfg.ctrl.gain_loop && !blank && window_full;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        loop_en_q    <= BandCfgReset.ctrl.gain_loop;
        gain_q[b]    <= BandCfgReset.gain;
        samples_q    <= '0;
        components_q <= '0;
      end else begin
        if (step_q[0]) begin
          loop_en_q <= cfg.ctrl.gain_loop;
          if (load[b]) begin
            gain_q[b] <= cfg.gain;
          end
          if (clear) begin
            samples_q    <= '0;
            components_q <= '0;
          end
        end

        if (step_q[4]) begin
          if (!cfg.ctrl.gain_loop) begin
            samples_q    <= '0;
            components_q <= '0;
          end else if (!blank) begin
            samples_q <= samples_q + SampleCountWidth'(1);
            components_q <= components_q + ComponentCountWidth'(over[0]) +
                ComponentCountWidth'(over[1]);
          end
        end

        if (gain_step) begin
          samples_q    <= '0;
          components_q <= '0;
          if (scaled_count > upper) begin
            if (gain_q[b] != '0) begin
              gain_q[b] <= gain_q[b] - GainWidth'(1);
            end
          end else if (scaled_count < lower) begin
            if (gain_q[b] != '1) begin
              gain_q[b] <= gain_q[b] + GainWidth'(1);
            end
          end
        end
      end
    end

    // statistics
    logic                             notch_first;
    logic                             notch_second;
    logic         [NotchSumWidth-1:0] notch_sum_q;
    logic         [NotchSumWidth-1:0] notch_next;
    logic         [NotchSumWidth-1:0] notch_mean;
    logic         [OutPowerWidth-1:0] out_power;
    logic         [  OutSumWidth-1:0] out_sum_q;
    logic         [  OutSumWidth-1:0] out_next;
    quant_stats_t                     stats_q;

    assign notch_first = step_q[2+2*b];
    assign notch_second = step_q[3+2*b];
    assign notch_next = ((notch_first && window_restart) ? '0 : notch_sum_q) +
        (blank ? '0 : NotchSumWidth'(square_q));
    assign notch_mean = notch_sum_q >> (window_shift + NotchMeanShift);
    assign out_power    = OutPowerWidth'(sample_q[b].i * sample_q[b].i) +
        OutPowerWidth'(sample_q[b].q * sample_q[b].q);
    assign out_next = (window_restart ? '0 : out_sum_q) + OutSumWidth'(out_power);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        notch_sum_q <= '0;
        out_sum_q   <= '0;
        stats_q     <= '0;
      end else begin
        if (notch_first || notch_second) begin
          notch_sum_q <= notch_next;
        end
        if (step_q[4]) begin
          out_sum_q <= out_next;
        end
        if (step_q[5] && window_last) begin
          out_sum_q         <= '0;
          stats_q.out_power <= out_sum_q >> (window_shift - WindowMin);
        end
        if (step_q[6] && window_last) begin
          stats_q.gain <= gain_q[b];
        end
        if (step_q[Steps-1] && window_last) begin
          notch_sum_q         <= '0;
          stats_q.notch_power <= (|notch_mean[NotchSumWidth-1:32]) ? '1 : notch_mean[31:0];
        end
      end
    end

    assign stats_o[b] = stats_q;

    `CPH_ASSERT(SampleCountBound, samples_q <= (SampleCountWidth'(1) << WindowMaxLog))

    `CPH_COVER(GainLoaded, step_q[0] && load[b])
    `CPH_COVER(GainDown, gain_step && scaled_count > upper)
    `CPH_COVER(GainUp, gain_step && scaled_count < lower)

    logic unused_cfg;
    assign unused_cfg = ^cfg;
  end

  // checks
  logic [CyclesPerSample-2:0] frame_history_q;
  logic [CyclesPerSample-2:0] strobe_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_history_q  <= '0;
      strobe_history_q <= '0;
    end else begin
      frame_history_q  <= {frame_history_q[CyclesPerSample-3:0], frame_i};
      strobe_history_q <= {strobe_history_q[CyclesPerSample-3:0], strobe_q};
    end
  end

  `CPH_ASSERT(FrameSpacing, frame_i |-> frame_history_q == '0)
  `CPH_ASSERT(StrobeSpacing, strobe_q |-> strobe_history_q == '0)
  `CPH_ASSERT(StrobeAfterFrame, frame_i |-> ##(OutDelay-1) strobe_q)
  `CPH_ASSERT(StrobeFromFrame, strobe_q |-> $past(frame_i, OutDelay - 1))
  `CPH_ASSERT_KNOWN(StrobeKnown, strobe_q)

endmodule
