`include "cph_assert.svh"

module cph_aj_blank
  import cph_aj_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        frame_i,
    input  frame_ctrl_t                 frame_ctrl_i,
    input  band_cfg_t    [NumBands-1:0] cfg_i,
    input  adc_iq_t      [NumBands-1:0] sample_i,
    input  logic         [NumBands-1:0] clipped_i,
    output blank_out_t   [NumBands-1:0] out_o,
    output logic         [NumBands-1:0] continuous_o,
    output blank_stats_t [NumBands-1:0] stats_o
);

  localparam int unsigned Steps = 4;
  localparam int unsigned LineDepth = MaxPre + 1;
  localparam int unsigned MagWidth = AdcWidth;
  localparam int unsigned FactorWidth = 8;
  localparam int unsigned FactorFrac = 4;
  localparam int unsigned ProductWidth = FloorWidth + FactorWidth;
  localparam int unsigned FloorDiffWidth = FloorWidth + 1;
  localparam int unsigned HoldoffWidth = $clog2(PulseHoldoff) + 1;
  localparam logic [RunWidth-1:0] MaxRunMin = RunWidth'(2);

  typedef struct packed {
    adc_iq_t sample;
    logic hit;
  } line_entry_t;

  function automatic logic [MagWidth-1:0] magnitude(logic signed [AdcWidth-1:0] value);
    return value[AdcWidth-1] ? MagWidth'(-value) : MagWidth'(value);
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

  logic window_last;
  logic window_restart;

  assign window_last = frame_ctrl_i.window_last;
  assign window_restart = frame_ctrl_i.window_restart;

  for (genvar b = 0; b < NumBands; b++) begin : g_band
    band_cfg_t                cfg;
    logic      [RunWidth-1:0] max_run;
    logic      [         3:0] pre;

    assign cfg     = cfg_i[b];
    assign max_run = (cfg.max_run < MaxRunMin) ? MaxRunMin : cfg.max_run;
    assign pre     = (cfg.pre > 4'(MaxPre)) ? 4'(MaxPre) : cfg.pre;

    // commit
    logic enabled_q;
    logic turned_on;

    assign turned_on = frame_ctrl_i.commit[b] && cfg.ctrl.blank_en && !enabled_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enabled_q <= BandCfgReset.ctrl.blank_en;
      end else if (step_q[0]) begin
        enabled_q <= cfg.ctrl.blank_en;
      end
    end

    // envelope
    logic    [MagWidth-1:0] mag_i;
    logic    [MagWidth-1:0] mag_q;
    logic    [EnvWidth-1:0] envelope;
    logic    [EnvWidth-1:0] envelope_q;
    adc_iq_t                sample_q;
    logic                   clipped_q;

    assign mag_i = magnitude(sample_i[b].i);
    assign mag_q = magnitude(sample_i[b].q);
    assign envelope = (mag_i > mag_q) ? mag_i + (mag_q >> 1) : mag_q + (mag_i >> 1);

    // entry state
    logic        [  FloorWidth-1:0] floor_q;
    logic        [ProductWidth-1:0] product_q;
    logic        [    RunWidth-1:0] run_q;
    logic        [ ExtendWidth-1:0] post_entry_q;
    logic        [HoldoffWidth-1:0] holdoff_q;
    logic        [            31:0] pulse_count_q;
    line_entry_t [   LineDepth-1:0] line_q;

    logic                           over;
    logic                           raw;
    logic        [      RunWidth:0] run_plus;
    logic        [    RunWidth-1:0] run_next;
    logic                           hit;
    logic                           reseed;
    logic                           frozen;
    logic                           pulse_start;

    always_comb begin
      if (cfg.ctrl.fixed_mode) begin
        over = envelope_q > cfg.fixed_threshold;
      end else begin
        over = ProductWidth'({envelope_q, (FloorFrac + FactorFrac)'(0)}) > product_q;
      end
      raw      = cfg.ctrl.blank_en && (over || (cfg.ctrl.clip_blank && clipped_q));
      run_plus = {1'b0, run_q} + (RunWidth + 1)'(1);
      hit      = raw && (run_plus < {1'b0, max_run});
      reseed   = raw && (run_plus == {1'b0, max_run});
      run_next = '0;
      if (raw) begin
        run_next = hit ? RunWidth'(run_plus) : max_run;
      end
      frozen      = hit || (post_entry_q != '0);
      pulse_start = hit && (holdoff_q == '0);
    end

    // entry pipeline
    logic                             reseed_q;
    logic                             frozen_q;
    logic                             pulse_start_q;
    logic signed [FloorDiffWidth-1:0] floor_diff_q;
    logic        [    FloorWidth-1:0] floor_next;
    logic        [    FloorWidth-1:0] floor_seed;
    logic        [              31:0] pulse_next;
    logic                             continuous_q;

    assign floor_seed = {envelope_q, FloorFrac'(0)};
    assign floor_next = floor_q + FloorWidth'(floor_diff_q >>> cfg.floor_shift);
    assign pulse_next = (window_restart ? '0 : pulse_count_q) + 32'(pulse_start_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sample_q      <= '0;
        clipped_q     <= 1'b0;
        envelope_q    <= '0;
        floor_q       <= FloorFullScale;
        product_q     <= '0;
        run_q         <= '0;
        post_entry_q  <= '0;
        holdoff_q     <= '0;
        pulse_count_q <= '0;
        line_q        <= '0;
        reseed_q      <= 1'b0;
        frozen_q      <= 1'b0;
        pulse_start_q <= 1'b0;
        floor_diff_q  <= '0;
        continuous_q  <= 1'b0;
      end else begin
        continuous_q <= 1'b0;

        if (step_q[0]) begin
          sample_q   <= sample_i[b];
          clipped_q  <= clipped_i[b];
          envelope_q <= envelope;
          if (turned_on) begin
            floor_q      <= FloorFullScale;
            run_q        <= '0;
            post_entry_q <= '0;
            holdoff_q    <= '0;
          end
        end

        if (step_q[1]) begin
          product_q <= floor_q * cfg.factor;
        end

        if (step_q[2]) begin
          reseed_q      <= reseed;
          frozen_q      <= frozen;
          pulse_start_q <= pulse_start;
          floor_diff_q  <= $signed({1'b0, floor_seed}) - $signed({1'b0, floor_q});
          line_q        <= {line_q[LineDepth-2:0], sample_q, hit};
          if (cfg.ctrl.blank_en) begin
            run_q <= run_next;
            if (hit) begin
              post_entry_q <= cfg.post;
              holdoff_q    <= HoldoffWidth'(PulseHoldoff);
            end else begin
              if (post_entry_q != '0) begin
                post_entry_q <= post_entry_q - ExtendWidth'(1);
              end
              if (holdoff_q != '0) begin
                holdoff_q <= holdoff_q - HoldoffWidth'(1);
              end
            end
          end
        end

        if (step_q[3]) begin
          continuous_q  <= reseed_q;
          pulse_count_q <= window_last ? '0 : pulse_next;
          if (reseed_q) begin
            floor_q <= floor_seed;
          end else if (cfg.ctrl.blank_en && !cfg.ctrl.fixed_mode && !frozen_q) begin
            floor_q <= floor_next;
          end
        end
      end
    end

    assign continuous_o[b] = continuous_q;

    // decision
    logic       [  LineDepth-1:0] ahead;
    logic                         blank;
    logic       [ExtendWidth-1:0] post_decision_q;
    blank_out_t                   out_q;
    logic       [           31:0] blanked_count_q;
    logic       [           31:0] blanked_next;

    // line_q[j] holds sample m + LineDepth - 1 - j of decision sample m
    for (genvar j = 0; j < LineDepth - 1; j++) begin : g_ahead
      assign ahead[j] = line_q[j].hit && (4'(LineDepth - 1 - j) <= pre);
    end
    assign ahead[LineDepth-1] = line_q[LineDepth-1].hit;

    assign blank              = (post_decision_q != '0) || (|ahead);
    assign blanked_next       = (window_restart ? '0 : blanked_count_q) + 32'(out_q.blank);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        post_decision_q <= '0;
        out_q           <= '0;
        blanked_count_q <= '0;
      end else begin
        if (step_q[0]) begin
          out_q.sample <= line_q[LineDepth-1].sample;
          out_q.blank  <= blank;
          if (line_q[LineDepth-1].hit) begin
            post_decision_q <= cfg.post;
          end else if (post_decision_q != '0) begin
            post_decision_q <= post_decision_q - ExtendWidth'(1);
          end
        end
        if (step_q[1]) begin
          blanked_count_q <= window_last ? '0 : blanked_next;
        end
      end
    end

    assign out_o[b] = out_q;

    // statistics
    blank_stats_t stats_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stats_q <= '0;
      end else begin
        if (step_q[1] && window_last) begin
          stats_q.blanked <= blanked_next;
        end
        if (step_q[3] && window_last) begin
          stats_q.pulses <= pulse_next;
        end
      end
    end

    assign stats_o[b] = stats_q;

    `CPH_ASSERT(HoldoffBound, holdoff_q <= HoldoffWidth'(PulseHoldoff))
    `CPH_ASSERT(ContinuousPulse, continuous_q |=> !continuous_q)
    `CPH_ASSERT(HitOnlyEnabled, step_q[2] && hit |-> cfg.ctrl.blank_en)

    `CPH_COVER(RunReseeded, step_q[2] && reseed)
    `CPH_COVER(PulseStarted, step_q[2] && pulse_start)
    `CPH_COVER(BlankerTurnedOn, step_q[0] && turned_on)
    `CPH_COVER(FullLookAhead, step_q[0] && pre == 4'(MaxPre) && line_q[0].hit)

    logic unused_cfg;
    assign unused_cfg = ^cfg;
  end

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

  logic unused_ctrl;
  assign unused_ctrl = ^{frame_ctrl_i.load_gain, frame_ctrl_i.window_shift};

endmodule
