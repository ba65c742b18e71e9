module tb_meas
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
    input  tic_cfg_t                      tic_cfg_i,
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
    output logic                          mark_event_o,
    output logic         [          31:0] tic_count_o,
    output logic         [          31:0] tic_skipped_o,
    output logic         [          31:0] mark_count_o,
    output logic         [          31:0] mark_lost_o
);

  cph_meas #(
      .NumEngines(NumEngines)
  ) u_meas (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bus_i            (bus_i),
      .tic_next_o       (tic_next_o),
      .tic_cmd_i        (tic_cmd_i),
      .tic_enable_i     (tic_enable_i),
      .reg_i            ('0),
      .reg_rdata_o      (),
      .snap_i           (snap_i),
      .loop_status_sel_o(loop_status_sel_o),
      .loop_status_i    (loop_status_i),
      .mark_valid_i     (mark_valid_i),
      .mark_i           (mark_i),
      .pps_o            (pps_o),
      .tic_valid_o      (tic_valid_o),
      .tic_meta_o       (tic_meta_o),
      .tic_ready_i      (tic_ready_i),
      .tic_rd_i         (tic_rd_i),
      .tic_beat_o       (tic_beat_o),
      .mark_valid_o     (mark_valid_o),
      .mark_meta_o      (mark_meta_o),
      .mark_ready_i     (mark_ready_i),
      .mark_rd_i        (mark_rd_i),
      .mark_beat_o      (mark_beat_o),
      .tic_event_o      (tic_event_o),
      .tic_skip_o       (tic_skip_o),
      .mark_event_o     (mark_event_o)
  );

  // The TIC settings go straight in with the command, because the tests command TICs in the first
  // cycles after reset, and the counters are read as a whole rather than through the registers.
  // The force is repeated on every change because a continuous force does not follow inputs that
  // the simulator interface drives.
  always @(tic_cfg_i) begin
    force u_meas.tic_cfg = tic_cfg_i;
  end

  assign tic_count_o   = u_meas.count_q;
  assign tic_skipped_o = u_meas.skipped_q;
  assign mark_count_o  = u_meas.mark_count;
  assign mark_lost_o   = u_meas.mark_lost;

endmodule
