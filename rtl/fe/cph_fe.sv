`include "cph_assert.svh"

module cph_fe
  import cph_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               sample_strobe_i,
    input  logic        [ 7:0] sample_l1_i,
    input  logic        [ 7:0] sample_l2_i,
    input  logic        [ 7:0] sample_l5_i,
    input  logic               time_mark_i,
    input  logic               tic_next_i,
    output sample_bus_t        bus_o,
    output logic               overrun_o,
    output logic               mark_valid_o,
    output mark_t              mark_o,
    input  logic        [31:0] agc_window_i,
    input  logic        [ 1:0] hist_band_i,
    input  logic               hist_q_i,
    input  logic        [ 3:0] hist_bin_i,
    output logic        [31:0] hist_count_o,
    output logic               agc_ready_o,
    output logic        [31:0] agc_windows_o
);

  localparam int unsigned AgeWidth = 8;
  localparam logic [AgeWidth-1:0] AgeMax = '1;

  typedef struct packed {
    rx_time_t rx_time;
    logic [AgeWidth-1:0] age;
  } stamp_t;

  // strobe spacing
  logic [AgeWidth-1:0] since_q;
  logic [AgeWidth-1:0] since_d;
  logic accept;
  logic overrun_q;

  assign accept = sample_strobe_i && (since_q >= AgeWidth'(CyclesPerSample));

  always_comb begin
    since_d = since_q;
    if (accept) begin
      since_d = AgeWidth'(1);
    end else if (since_q != AgeMax) begin
      since_d = since_q + AgeWidth'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q   <= AgeMax;
      overrun_q <= 1'b0;
    end else begin
      since_q   <= since_d;
      overrun_q <= sample_strobe_i && !accept;
    end
  end

  assign overrun_o = overrun_q;

  // sample counter
  // The high word is incremented one cycle after the low word to keep the carry chain at 32 bits.
  // The strobe spacing guarantees the count is whole again before the next accept.
  logic     [31:0] count_lo_q;
  logic     [31:0] count_hi_q;
  logic            carry_q;
  rx_time_t        count;

  assign count = {count_hi_q, count_lo_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_lo_q <= '0;
      count_hi_q <= '0;
      carry_q    <= 1'b0;
    end else begin
      if (accept) begin
        count_lo_q <= count_lo_q + 32'd1;
        carry_q    <= &count_lo_q;
      end else begin
        carry_q <= 1'b0;
      end
      if (carry_q) begin
        count_hi_q <= count_hi_q + 32'd1;
      end
    end
  end

  // sample bus
  sample_bus_t bus_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_q <= '0;
    end else begin
      bus_q.valid <= accept;
      if (accept) begin
        bus_q.tic            <= tic_next_i;
        bus_q.rx_time        <= count;
        bus_q.sample[BandL1] <= sample_l1_i;
        bus_q.sample[BandL2] <= sample_l2_i;
        bus_q.sample[BandL5] <= sample_l5_i;
      end
    end
  end

  assign bus_o = bus_q;

  // time mark synchronizer
  logic                  mark_sync;
  logic [SyncStages-1:0] warm_q;
  logic                  mark_live;
  logic                  level_q;
  logic                  mark_edge;

  cph_sync #(
      .Width (1),
      .Stages(SyncStages)
  ) u_mark_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (time_mark_i),
      .q_o   (mark_sync)
  );

  // The synchronizer output holds reset values for its first SyncStages cycles, and the previous
  // level starts high, so a mark held high through reset is not taken as an edge.
  assign mark_live = warm_q[SyncStages-1];
  assign mark_edge = mark_live && mark_sync && !level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q  <= '0;
      level_q <= 1'b1;
    end else begin
      warm_q  <= {warm_q[SyncStages-2:0], 1'b1};
      level_q <= mark_live ? mark_sync : 1'b1;
    end
  end

  // mark time stamp
  // The stamp of every cycle is delayed by the synchronizer depth, so at the detected edge the
  // oldest entry belongs to the cycle in which the first synchronizer flop sampled the mark.
  stamp_t                  stamp_now;
  stamp_t [SyncStages-1:0] stamp_q;
  logic                    mark_valid_q;
  mark_t                   mark_q;

  always_comb begin
    stamp_now.rx_time = accept ? count : bus_q.rx_time;
    stamp_now.age     = accept ? '0 : since_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q      <= '0;
      mark_valid_q <= 1'b0;
      mark_q       <= '0;
    end else begin
      stamp_q      <= {stamp_q[SyncStages-2:0], stamp_now};
      mark_valid_q <= mark_edge;
      if (mark_edge) begin
        mark_q.rx_time <= stamp_q[SyncStages-1].rx_time;
        mark_q.cycle   <= stamp_q[SyncStages-1].age;
      end
    end
  end

  assign mark_valid_o = mark_valid_q;
  assign mark_o       = mark_q;

  // histograms
  cph_fe_hist u_hist (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (bus_q.valid),
      .sample_i (bus_q.sample),
      .window_i (agc_window_i),
      .band_i   (hist_band_i),
      .q_i      (hist_q_i),
      .bin_i    (hist_bin_i),
      .count_o  (hist_count_o),
      .ready_o  (agc_ready_o),
      .windows_o(agc_windows_o)
  );

  // assertions
  `CPH_ASSERT(StrobeSpacing, bus_q.valid |-> !accept)
  `CPH_ASSERT(CountWhole, accept |-> !carry_q)
  `CPH_ASSERT(BusPulse, bus_q.valid |=> !bus_q.valid)
  `CPH_ASSERT(OverrunOnlyOnStrobe, overrun_q |-> $past(sample_strobe_i))
  `CPH_ASSERT(MarkPulse, mark_valid_q |=> !mark_valid_q)
  `CPH_ASSERT_KNOWN(BusValidKnown, bus_q.valid)
  `CPH_ASSERT_KNOWN(MarkValidKnown, mark_valid_q)

  `CPH_COVER(StrobeOverrun, sample_strobe_i && !accept)
  `CPH_COVER(MarkCaptured, mark_edge)

endmodule
