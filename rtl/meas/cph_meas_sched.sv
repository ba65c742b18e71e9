`include "cph_assert.svh"

module cph_meas_sched
  import cph_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            valid_i,
    input  logic            tic_i,
    input  rx_time_t        rx_time_i,
    input  logic            cmd_i,
    input  logic            enable_i,
    input  tic_cfg_t        cfg_i,
    output logic            tic_next_o,
    output logic            tic_o,
    output logic     [31:0] index_o,
    output logic            pps_place_o,
    output logic     [31:0] residual_o,
    output logic            pps_o
);

  localparam int unsigned OffsetWidth = 48;
  localparam int unsigned SplitWidth = 26;
  localparam int unsigned EdgeWidth = OffsetWidth + 4;
  localparam int unsigned CyclesWidth = EdgeWidth - 16;
  localparam int unsigned FlagStage = 2;
  localparam int unsigned StepStage = 3;

  // The rise lands in cycle T + PpsLatency + round(E): the countdown is loaded in the bus valid
  // cycle T + 1, reaches zero round(E) cycles later, and the fire flop and the output flop add two.
  if (PpsLatency != 4) begin : g_latency_check
    $error("cph_meas_sched implements a PPS latency of exactly 4 cycles");
  end

  logic tic_now;
  assign tic_now = valid_i && tic_i;

  // command pipeline
  // A command in cycle C loads the compare at once, the flag FlagStage cycles later and the step
  // StepStage cycles later. Each part then changes over when it first serves a strobe in C + 3 or
  // later, and a strobe before that is decided and stepped by the old schedule.
  logic [StepStage-1:0]       cmd_q;
  logic [StepStage-1:0]       enable_q;
  logic [StepStage-1:0][15:0] cmd_tics_q;
  logic [StepStage-1:0][31:0] cmd_width_q;
  logic                       cmd_in_flight;

  assign cmd_in_flight = |cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q       <= '0;
      enable_q    <= '0;
      cmd_tics_q  <= '0;
      cmd_width_q <= '0;
    end else begin
      cmd_q       <= {cmd_q[StepStage-2:0], cmd_i};
      enable_q    <= {enable_q[StepStage-2:0], enable_i};
      cmd_tics_q  <= {cmd_tics_q[StepStage-2:0], cfg_i.pps_tics};
      cmd_width_q <= {cmd_width_q[StepStage-2:0], cfg_i.pps_width};
    end
  end

  // compare side
  // The PPS offset is loaded with the compare because the edge pipeline delays it by StepStage
  // cycles. A TIC of the old schedule leaves a newer compare alone.
  logic [31:0] period_q;
  logic [31:0] pps_offset_q;
  logic [15:0] pps_frac_q;
  logic [31:0] next_lo_q;
  logic [31:0] next_hi_q;
  logic        next_carry_q;
  logic        next_hi_pending_q;
  logic [32:0] next_lo_sum;
  logic        step_compare;

  assign next_lo_sum  = {1'b0, rx_time_i[31:0]} + {1'b0, period_q};
  assign step_compare = tic_now && !cmd_in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q          <= '0;
      pps_offset_q      <= '0;
      pps_frac_q        <= '0;
      next_lo_q         <= '0;
      next_hi_q         <= '0;
      next_carry_q      <= 1'b0;
      next_hi_pending_q <= 1'b0;
    end else begin
      next_hi_pending_q <= 1'b0;
      if (step_compare && (period_q != '0)) begin
        next_lo_q         <= next_lo_sum[31:0];
        next_carry_q      <= next_lo_sum[32];
        next_hi_pending_q <= 1'b1;
      end
      if (next_hi_pending_q) begin
        next_hi_q <= rx_time_i[63:32] + {31'd0, next_carry_q};
      end

      // a command in the same cycle wins over the step above
      if (cmd_i) begin
        next_hi_pending_q <= 1'b0;
        if (enable_i) begin
          period_q     <= cfg_i.period;
          pps_offset_q <= cfg_i.pps_offset;
          pps_frac_q   <= cfg_i.pps_offset_frac;
          next_lo_q    <= cfg_i.start[31:0];
          next_hi_q    <= cfg_i.start[63:32];
        end
      end
    end
  end

  // flag side
  logic armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else begin
      if (step_compare && (period_q == '0)) begin
        armed_q <= 1'b0;
      end
      if (cmd_q[FlagStage-1]) begin
        armed_q <= enable_q[FlagStage-1];
      end
    end
  end

  // step side
  logic [15:0] pps_tics_q;
  logic [31:0] pps_width_q;
  logic [31:0] index_q;
  logic [15:0] pps_phase_q;
  logic        pps_place;

  assign pps_place = (pps_tics_q != '0) && (pps_phase_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_tics_q  <= '0;
      pps_width_q <= '0;
      index_q     <= '0;
      pps_phase_q <= '0;
    end else begin
      if (tic_now) begin
        index_q <= index_q + 32'd1;
        if (pps_tics_q != '0) begin
          pps_phase_q <= (pps_phase_q + 16'd1 == pps_tics_q) ? '0 : pps_phase_q + 16'd1;
        end
      end
      if (cmd_q[StepStage-1] && enable_q[StepStage-1]) begin
        pps_tics_q  <= cmd_tics_q[StepStage-1];
        pps_width_q <= cmd_width_q[StepStage-1];
        index_q     <= '0;
        pps_phase_q <= '0;
      end
    end
  end

  // next sample time
  logic            seen_q;
  logic     [32:0] rx_lo_q;
  logic     [31:0] rx_hi_q;
  rx_time_t        next_rx_q;
  logic            hi_gt_q;
  logic            hi_eq_q;
  logic            lo_ge_q;
  logic            due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q    <= 1'b0;
      rx_lo_q   <= '0;
      rx_hi_q   <= '0;
      next_rx_q <= '0;
      hi_gt_q   <= 1'b0;
      hi_eq_q   <= 1'b0;
      lo_ge_q   <= 1'b0;
      due_q     <= 1'b0;
    end else begin
      seen_q <= seen_q || valid_i;
      if (seen_q || valid_i) begin
        rx_lo_q <= {1'b0, rx_time_i[31:0]} + 33'd1;
        rx_hi_q <= rx_time_i[63:32];
      end
      next_rx_q <= {rx_hi_q + {31'd0, rx_lo_q[32]}, rx_lo_q[31:0]};
      hi_gt_q   <= next_rx_q[63:32] > next_hi_q;
      hi_eq_q   <= next_rx_q[63:32] == next_hi_q;
      lo_ge_q   <= next_rx_q[31:0] >= next_lo_q;
      due_q     <= hi_gt_q || (hi_eq_q && lo_ge_q);
    end
  end

  assign tic_next_o  = armed_q && due_q;
  assign tic_o       = tic_now;
  assign index_o     = index_q;
  assign pps_place_o = pps_place;

  // edge offset in cycles
  // E = 9 * offset in units of 2^-16 cycle, rounded half up, in two 26-bit halves.
  logic [OffsetWidth-1:0] offset;
  logic [   SplitWidth:0] lo_sum_q;
  logic [ SplitWidth-1:0] hi_a_q;
  logic [ SplitWidth-1:0] hi_b_q;
  logic [   SplitWidth:0] lo_round_q;
  logic [ SplitWidth-1:0] hi_sum_q;
  logic [ SplitWidth-1:0] hi_edge_q;
  logic [ SplitWidth-1:0] lo_edge_q;
  logic [CyclesWidth-1:0] edge_cycles;
  logic [           15:0] residual;

  assign offset = {pps_offset_q, pps_frac_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_sum_q   <= '0;
      hi_a_q     <= '0;
      hi_b_q     <= '0;
      lo_round_q <= '0;
      hi_sum_q   <= '0;
      hi_edge_q  <= '0;
      lo_edge_q  <= '0;
    end else begin
      lo_sum_q   <= {1'b0, offset[SplitWidth-4:0], 3'b000} + {1'b0, offset[SplitWidth-1:0]};
      hi_a_q     <= {1'b0, offset[OffsetWidth-1:SplitWidth-3]};
      hi_b_q     <= {4'd0, offset[OffsetWidth-1:SplitWidth]};
      lo_round_q <= {1'b0, lo_sum_q[SplitWidth-1:0]} + (SplitWidth + 1)'(1 << 15);
      hi_sum_q   <= hi_a_q + hi_b_q + {{(SplitWidth - 1) {1'b0}}, lo_sum_q[SplitWidth]};
      hi_edge_q  <= hi_sum_q + {{(SplitWidth - 1) {1'b0}}, lo_round_q[SplitWidth]};
      lo_edge_q  <= lo_round_q[SplitWidth-1:0];
    end
  end

  assign edge_cycles = {hi_edge_q, lo_edge_q[SplitWidth-1:16]};
  assign residual    = {~lo_edge_q[15], lo_edge_q[14:0]};
  assign residual_o  = {{16{residual[15]}}, residual};

  // pps countdown and pulse
  logic                   active_q;
  logic [CyclesWidth-1:0] countdown_q;
  logic                   fire;
  logic                   fire_q;
  logic [           31:0] width_q;
  logic [           31:0] width_left_q;
  logic                   pps_q;

  assign fire = active_q && (countdown_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      countdown_q  <= '0;
      fire_q       <= 1'b0;
      width_q      <= '0;
      width_left_q <= '0;
      pps_q        <= 1'b0;
    end else begin
      fire_q <= fire;

      if (tic_now && pps_place) begin
        active_q    <= 1'b1;
        countdown_q <= edge_cycles;
        width_q     <= pps_width_q;
      end else if (fire) begin
        active_q <= 1'b0;
      end else if (active_q) begin
        countdown_q <= countdown_q - CyclesWidth'(1);
      end

      if (fire_q) begin
        pps_q        <= 1'b1;
        width_left_q <= width_q;
      end else if (pps_q) begin
        if (width_left_q <= 32'd1) begin
          pps_q <= 1'b0;
        end else begin
          width_left_q <= width_left_q - 32'd1;
        end
      end
    end
  end

  assign pps_o = pps_q;

  // assertions
  `CPH_ASSERT(TicOnlyWhenArmed, tic_now |-> $past(armed_q))
  `CPH_ASSERT(OldTicKeepsCompare, tic_now && cmd_in_flight && !cmd_i |=> $stable(next_lo_q))
  `CPH_ASSERT(HighHalfInTime, next_hi_pending_q |-> !tic_now)
  `CPH_ASSERT(FirePulse, fire |=> !fire)
  `CPH_ASSERT_KNOWN(TicNextKnown, tic_next_o)
  `CPH_ASSERT_KNOWN(PpsKnown, pps_q)

  `CPH_COVER(PpsPlaced, tic_now && pps_place)
  `CPH_COVER(OldScheduleTic, tic_now && cmd_in_flight)

endmodule
