module cph_host
  import cph_pkg::*;
#(
    parameter int unsigned NumEngines = MaxEngines,
    parameter bit EnableL2c = 1'b1,
    parameter bit EnableL5 = 1'b1,
    parameter bit EnableAcq = 1'b1,
    parameter bit EnableLoops = 1'b1,
    parameter int unsigned AxiAddrWidth = 40,
    localparam int unsigned NumChannels = NumEngines * NumSlots
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [            31:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [            31:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output logic [             3:0] awid_o,
    output logic [AxiAddrWidth-1:0] awaddr_o,
    output logic [             7:0] awlen_o,
    output logic [             2:0] awsize_o,
    output logic [             1:0] awburst_o,
    output logic                    awlock_o,
    output logic [             3:0] awcache_o,
    output logic [             2:0] awprot_o,
    output logic                    awvalid_o,
    input  logic                    awready_i,
    output logic [            63:0] wdata_o,
    output logic [             7:0] wstrb_o,
    output logic                    wlast_o,
    output logic                    wvalid_o,
    input  logic                    wready_i,
    input  logic [             3:0] bid_i,
    input  logic [             1:0] bresp_i,
    input  logic                    bvalid_i,
    output logic                    bready_o,

    output logic irq_o,

    output reg_req_t                       reg_o,
    input  logic         [           31:0] corr_reg_i,
    input  logic         [           31:0] loop_reg_i,
    input  logic         [           31:0] meas_reg_i,
    input  logic         [           31:0] acq_reg_i,
    output logic                           cmd_valid_o,
    output chan_op_e                       cmd_op_o,
    output chan_t                          cmd_chan_o,
    input  logic         [NumChannels-1:0] open_i,
    input  logic         [NumChannels-1:0] loop_mode_i,
    input  logic         [NumChannels-1:0] pending_i,
    output chan_t                          status_sel_o,
    output status_word_t                   status_word_o,
    input  logic         [           31:0] status_i,
    input  logic         [NumChannels-1:0] rec_pending_i,
    input  logic                           rec_hold_i,
    output chan_t                          rec_sel_o,
    output beat_rd_t                       rec_rd_o,
    input  logic         [           63:0] rec_beat_i,
    output logic                           rec_take_o,
    input  logic                           dump_lost_i,
    output logic                           loop_cfg_valid_o,
    output chan_t                          loop_cfg_chan_o,
    output logic                           loop_cfg_enable_o,
    input  loop_status_t                   loop_status_i,
    output logic                           tic_cmd_o,
    output logic                           tic_enable_o,
    input  logic                           tic_valid_i,
    input  rec_meta_t                      tic_meta_i,
    output beat_rd_t                       tic_rd_o,
    input  logic         [           63:0] tic_beat_i,
    output logic                           tic_ready_o,
    input  logic                           mark_valid_i,
    output beat_rd_t                       mark_rd_o,
    input  logic         [           63:0] mark_beat_i,
    output logic                           mark_ready_o,
    input  logic                           tic_event_i,
    input  logic                           tic_skip_i,
    input  logic                           mark_event_i,
    output logic                           acq_start_o,
    output logic                           acq_abort_o,
    input  logic                           acq_busy_i,
    input  logic                           acq_snapshot_valid_i,
    input  logic                           acq_done_i,
    input  logic                           acq_valid_i,
    output beat_rd_t                       acq_rd_o,
    input  logic         [           63:0] acq_beat_i,
    output logic                           acq_ready_o,
    input  rx_time_t                       rx_time_i,
    input  logic                           overrun_i,
    output logic         [           31:0] agc_window_o,
    output logic         [            1:0] hist_band_o,
    output logic                           hist_q_o,
    output logic         [            3:0] hist_bin_o,
    input  logic         [           31:0] hist_count_i,
    input  logic                           agc_ready_i,
    input  logic         [           31:0] agc_windows_i
);

  localparam int unsigned IndexWidth = 24;

  logic                             ctrl_write;
  logic                             ctrl_enable_write;
  logic                             ctrl_enable;
  logic      [          63:0]       ring_base;
  logic      [IndexWidth-1:0]       ring_size;
  logic      [IndexWidth-1:0]       ring_rd;
  logic                             ring_rd_write;
  logic                             ring_restart;
  logic      [IndexWidth-1:0]       ring_wr;
  logic      [IndexWidth-1:0]       ring_unread;
  logic      [  RecTypes-1:0][31:0] drop_count;
  logic                             ring_error;
  logic                             ring_drop;
  logic      [          31:0]       coal_threshold;
  logic      [          31:0]       coal_timeout;
  logic      [ NumStatus-1:0]       status;
  logic      [ NumStatus-1:0]       status_clear;
  logic      [ NumStatus-1:0]       status_event;
  logic      [ NumStatus-1:0]       irq_enable;
  logic                             cmd_error;
  logic                             offer_valid;
  rec_meta_t                        offer_meta;
  rec_type_e                        offer_type;
  beat_rd_t                         offer_rd;
  logic      [          63:0]       offer_beat;
  logic                             offer_ready;

  cph_host_regs #(
      .NumEngines (NumEngines),
      .EnableL2c  (EnableL2c),
      .EnableL5   (EnableL5),
      .EnableAcq  (EnableAcq),
      .EnableLoops(EnableLoops),
      .IndexWidth (IndexWidth)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .paddr_i             (paddr_i),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .pwdata_i            (pwdata_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .reg_o               (reg_o),
      .corr_reg_i          (corr_reg_i),
      .loop_reg_i          (loop_reg_i),
      .meas_reg_i          (meas_reg_i),
      .acq_reg_i           (acq_reg_i),
      .cmd_valid_o         (cmd_valid_o),
      .cmd_op_o            (cmd_op_o),
      .cmd_chan_o          (cmd_chan_o),
      .open_i              (open_i),
      .loop_mode_i         (loop_mode_i),
      .status_sel_o        (status_sel_o),
      .status_word_o       (status_word_o),
      .status_i            (status_i),
      .loop_cfg_valid_o    (loop_cfg_valid_o),
      .loop_cfg_chan_o     (loop_cfg_chan_o),
      .loop_cfg_enable_o   (loop_cfg_enable_o),
      .loop_status_i       (loop_status_i),
      .tic_cmd_o           (tic_cmd_o),
      .tic_enable_o        (tic_enable_o),
      .acq_start_o         (acq_start_o),
      .acq_abort_o         (acq_abort_o),
      .acq_busy_i          (acq_busy_i),
      .acq_snapshot_valid_i(acq_snapshot_valid_i),
      .rx_time_i           (rx_time_i),
      .overrun_i           (overrun_i),
      .agc_window_o        (agc_window_o),
      .hist_band_o         (hist_band_o),
      .hist_q_o            (hist_q_o),
      .hist_bin_o          (hist_bin_o),
      .hist_count_i        (hist_count_i),
      .agc_windows_i       (agc_windows_i),
      .ctrl_write_o        (ctrl_write),
      .ctrl_enable_o       (ctrl_enable_write),
      .ctrl_enable_i       (ctrl_enable),
      .ring_base_o         (ring_base),
      .ring_size_o         (ring_size),
      .ring_rd_o           (ring_rd),
      .ring_rd_write_o     (ring_rd_write),
      .ring_restart_i      (ring_restart),
      .ring_wr_i           (ring_wr),
      .drop_count_i        (drop_count),
      .coal_threshold_o    (coal_threshold),
      .coal_timeout_o      (coal_timeout),
      .irq_status_i        (status),
      .status_clear_o      (status_clear),
      .irq_enable_o        (irq_enable),
      .cmd_error_o         (cmd_error)
  );

  cph_host_arb #(
      .NumEngines(NumEngines)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tic_valid_i  (tic_valid_i),
      .tic_meta_i   (tic_meta_i),
      .tic_rd_o     (tic_rd_o),
      .tic_beat_i   (tic_beat_i),
      .tic_ready_o  (tic_ready_o),
      .mark_valid_i (mark_valid_i),
      .mark_rd_o    (mark_rd_o),
      .mark_beat_i  (mark_beat_i),
      .mark_ready_o (mark_ready_o),
      .acq_valid_i  (acq_valid_i),
      .acq_rd_o     (acq_rd_o),
      .acq_beat_i   (acq_beat_i),
      .acq_ready_o  (acq_ready_o),
      .rec_pending_i(rec_pending_i),
      .rec_hold_i   (rec_hold_i),
      .rec_sel_o    (rec_sel_o),
      .rec_rd_o     (rec_rd_o),
      .rec_beat_i   (rec_beat_i),
      .rec_take_o   (rec_take_o),
      .offer_valid_o(offer_valid),
      .offer_meta_o (offer_meta),
      .offer_type_o (offer_type),
      .offer_rd_i   (offer_rd),
      .offer_beat_o (offer_beat),
      .offer_ready_i(offer_ready)
  );

  cph_host_ring #(
      .AxiAddrWidth(AxiAddrWidth),
      .IndexWidth  (IndexWidth)
  ) u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rec_valid_i  (offer_valid),
      .rec_meta_i   (offer_meta),
      .rec_type_i   (offer_type),
      .rec_rd_o     (offer_rd),
      .rec_beat_i   (offer_beat),
      .rec_ready_o  (offer_ready),
      .ctrl_write_i (ctrl_write),
      .ctrl_enable_i(ctrl_enable_write),
      .ctrl_enable_o(ctrl_enable),
      .restart_o    (ring_restart),
      .error_flag_i (status[StRingError]),
      .base_i       (ring_base),
      .size_i       (ring_size),
      .rd_i         (ring_rd),
      .rd_write_i   (ring_rd_write),
      .wr_o         (ring_wr),
      .unread_o     (ring_unread),
      .drop_count_o (drop_count),
      .error_o      (ring_error),
      .drop_o       (ring_drop),
      .awid_o       (awid_o),
      .awaddr_o     (awaddr_o),
      .awlen_o      (awlen_o),
      .awsize_o     (awsize_o),
      .awburst_o    (awburst_o),
      .awlock_o     (awlock_o),
      .awcache_o    (awcache_o),
      .awprot_o     (awprot_o),
      .awvalid_o    (awvalid_o),
      .awready_i    (awready_i),
      .wdata_o      (wdata_o),
      .wstrb_o      (wstrb_o),
      .wlast_o      (wlast_o),
      .wvalid_o     (wvalid_o),
      .wready_i     (wready_i),
      .bresp_i      (bresp_i),
      .bvalid_i     (bvalid_i),
      .bready_o     (bready_o)
  );

  // status events
  always_comb begin
    status_event              = '0;
    status_event[StRingError] = ring_error;
    status_event[StRingDrop]  = ring_drop;
    status_event[StCmdError]  = cmd_error;
    status_event[StOverrun]   = overrun_i;
    status_event[StTic]       = tic_event_i;
    status_event[StMark]      = mark_event_i;
    status_event[StAcqDone]   = acq_done_i && EnableAcq;
    status_event[StAgc]       = agc_ready_i;
    status_event[StTicSkip]   = tic_skip_i;
    status_event[StDumpLost]  = dump_lost_i;
  end

  cph_host_irq #(
      .IndexWidth(IndexWidth)
  ) u_irq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .event_i    (status_event),
      .clear_i    (status_clear),
      .enable_i   (irq_enable),
      .unread_i   (ring_unread),
      .rd_write_i (ring_rd_write),
      .threshold_i(coal_threshold),
      .timeout_i  (coal_timeout),
      .status_o   (status),
      .irq_o      (irq_o)
  );

  // Word accesses only, and a single ID, so these inputs carry nothing.
  logic unused;
  assign unused = ^{pstrb_i, pprot_i, bid_i, pending_i};

endmodule
