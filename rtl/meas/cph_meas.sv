`include "cph_assert.svh"

module cph_meas
  import cph_pkg::*;
#(
    parameter int unsigned NumEngines = MaxEngines
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  sample_bus_t                   bus_i,
    output logic                          tic_next_o,
    input  logic                          tic_cmd_i,
    input  logic                          tic_enable_i,
    input  reg_req_t                      reg_i,
    output logic         [          31:0] reg_rdata_o,
    input  snap_wr_t     [NumEngines-1:0] snap_i,
    output chan_t                         loop_status_sel_o,
    input  loop_status_t                  loop_status_i,
    input  logic                          mark_valid_i,
    input  mark_t                         mark_i,
    output logic                          pps_o,
    output logic                          tic_valid_o,
    output rec_meta_t                     tic_meta_o,
    input  logic                          tic_ready_i,
    input  beat_rd_t                      tic_rd_i,
    output logic         [          63:0] tic_beat_o,
    output logic                          mark_valid_o,
    output rec_meta_t                     mark_meta_o,
    input  logic                          mark_ready_i,
    input  beat_rd_t                      mark_rd_i,
    output logic         [          63:0] mark_beat_o,
    output logic                          tic_event_o,
    output logic                          tic_skip_o,
    output logic                          mark_event_o
);

  // the samples themselves are not needed here
  logic unused_samples;
  assign unused_samples = ^bus_i.sample;

  // registers
  tic_cfg_t        tic_cfg;
  logic     [31:0] mark_count;
  logic     [31:0] mark_lost;

  // schedule and pps
  logic            tic;
  logic     [31:0] tic_index;
  logic            pps_place;
  logic     [31:0] residual;

  cph_meas_sched u_sched (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (bus_i.valid),
      .tic_i      (bus_i.tic),
      .rx_time_i  (bus_i.rx_time),
      .cmd_i      (tic_cmd_i),
      .enable_i   (tic_enable_i),
      .cfg_i      (tic_cfg),
      .tic_next_o (tic_next_o),
      .tic_o      (tic),
      .index_o    (tic_index),
      .pps_place_o(pps_place),
      .residual_o (residual),
      .pps_o      (pps_o)
  );

  // skip when the last set is still out
  logic        set_busy;
  logic        set_start;
  logic        skip;
  logic        event_q;
  logic        skip_q;
  logic [31:0] count_q;
  logic [31:0] skipped_q;

  assign skip      = tic && set_busy;
  assign set_start = tic && !set_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q   <= 1'b0;
      skip_q    <= 1'b0;
      count_q   <= '0;
      skipped_q <= '0;
    end else begin
      event_q <= tic;
      skip_q  <= skip;
      if (tic) begin
        count_q <= count_q + 32'd1;
      end
      if (skip) begin
        skipped_q <= skipped_q + 32'd1;
      end
    end
  end

  assign tic_event_o = event_q;
  assign tic_skip_o  = skip_q;

  cph_meas_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reg_i        (reg_i),
      .reg_rdata_o  (reg_rdata_o),
      .cfg_o        (tic_cfg),
      .tic_count_i  (count_q),
      .tic_skipped_i(skipped_q),
      .mark_count_i (mark_count),
      .mark_lost_i  (mark_lost)
  );

  // tic set
  cph_meas_set #(
      .NumEngines(NumEngines)
  ) u_set (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (set_start),
      .rx_time_i   (bus_i.rx_time),
      .index_i     (tic_index),
      .pps_i       (pps_place),
      .residual_i  (residual),
      .skipped_i   (skipped_q),
      .snap_i      (snap_i),
      .status_sel_o(loop_status_sel_o),
      .status_i    (loop_status_i),
      .busy_o      (set_busy),
      .valid_o     (tic_valid_o),
      .meta_o      (tic_meta_o),
      .ready_i     (tic_ready_i),
      .rd_i        (tic_rd_i),
      .beat_o      (tic_beat_o)
  );

  // input time marks
  cph_meas_mark u_mark (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mark_valid_i(mark_valid_i),
      .mark_i      (mark_i),
      .valid_o     (mark_valid_o),
      .meta_o      (mark_meta_o),
      .ready_i     (mark_ready_i),
      .rd_i        (mark_rd_i),
      .beat_o      (mark_beat_o),
      .event_o     (mark_event_o),
      .count_o     (mark_count),
      .lost_o      (mark_lost)
  );

  // assertions
  `CPH_ASSERT(SkipIsTic, skip |-> tic)
  `CPH_ASSERT(EventPulse, tic |=> !tic)
  `CPH_ASSERT_KNOWN(TicValidKnown, tic_valid_o)
  `CPH_ASSERT_KNOWN(MarkValidKnown, mark_valid_o)

  `CPH_COVER(TicSkipped, skip)

endmodule
