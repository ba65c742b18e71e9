module cph_top
  import cph_pkg::*;
#(
    parameter bit          EnableL2c      = 1'b1,
    parameter bit          EnableL5       = 1'b1,
    parameter bit          EnableAcq      = 1'b1,
    parameter bit          EnableLoops    = 1'b1,
    parameter int unsigned NumEngines     = MaxEngines,
    parameter int unsigned AcqCorrelators = 256,
    parameter int unsigned AxiAddrWidth   = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       sample_strobe_i,
    input logic [7:0] sample_l1_i,
    input logic [7:0] sample_l2_i,
    input logic [7:0] sample_l5_i,

    input  logic time_mark_i,
    output logic pps_o,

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

    output logic [             3:0] arid_o,
    output logic [AxiAddrWidth-1:0] araddr_o,
    output logic [             7:0] arlen_o,
    output logic [             2:0] arsize_o,
    output logic [             1:0] arburst_o,
    output logic                    arlock_o,
    output logic [             3:0] arcache_o,
    output logic [             2:0] arprot_o,
    output logic                    arvalid_o,
    input  logic                    arready_i,
    input  logic [             3:0] rid_i,
    input  logic [            63:0] rdata_i,
    input  logic [             1:0] rresp_i,
    input  logic                    rlast_i,
    input  logic                    rvalid_i,
    output logic                    rready_o,

    output logic irq_o
);

  localparam int unsigned NumChannels = NumEngines * NumSlots;

  logic                           rst_n;

  // front end and time
  sample_bus_t                    bus;
  logic                           tic_next;
  logic                           overrun;
  logic                           fe_mark_valid;
  mark_t                          fe_mark;
  logic         [           31:0] agc_window;
  logic         [            1:0] hist_band;
  logic                           hist_q;
  logic         [            3:0] hist_bin;
  logic         [           31:0] hist_count;
  logic                           agc_ready;
  logic         [           31:0] agc_windows;

  // unit registers
  reg_req_t                       unit_reg;
  logic         [           31:0] corr_reg;
  logic         [           31:0] loop_reg;
  logic         [           31:0] meas_reg;
  logic         [           31:0] acq_reg;

  // engines
  logic                           cmd_valid;
  chan_op_e                       cmd_op;
  chan_t                          cmd_chan;
  loop_post_t                     loop_post;
  logic         [NumChannels-1:0] chan_open;
  logic         [NumChannels-1:0] chan_loop_mode;
  logic         [NumChannels-1:0] chan_pending;
  gen_t         [NumChannels-1:0] chan_gen;
  chan_t                          status_sel;
  status_word_t                   status_word;
  logic         [           31:0] chan_status;
  logic         [NumChannels-1:0] rec_pending;
  chan_t                          rec_sel;
  beat_rd_t                       rec_rd;
  logic         [           63:0] rec_beat;
  logic                           rec_take;
  logic                           rec_hold;
  logic         [ NumEngines-1:0] loop_dump_valid;
  slot_t        [ NumEngines-1:0] loop_dump_slot;
  logic         [NumChannels-1:0] loop_pending;
  chan_t                          loop_sel;
  logic                           loop_take;
  logic                           loop_ready;
  mbox_loop_t                     loop_entry;
  snap_wr_t     [ NumEngines-1:0] snap;
  logic                           dump_lost;

  // loops
  logic                           loop_cfg_valid;
  chan_t                          loop_cfg_chan;
  logic                           loop_cfg_enable;
  loop_status_t                   host_status;
  chan_t                          meas_status_sel;
  loop_status_t                   meas_status;

  // measurements
  logic                           tic_cmd;
  logic                           tic_enable;
  logic                           tic_valid;
  rec_meta_t                      tic_meta;
  logic                           tic_ready;
  beat_rd_t                       tic_rd;
  logic         [           63:0] tic_beat;
  logic                           mark_valid;
  rec_meta_t                      mark_meta;
  logic                           mark_ready;
  beat_rd_t                       mark_rd;
  logic         [           63:0] mark_beat;
  logic                           tic_event;
  logic                           tic_skip;
  logic                           mark_event;

  // acquisition
  logic                           acq_start;
  logic                           acq_abort;
  logic                           acq_busy;
  logic                           acq_snapshot_valid;
  logic                           acq_done;
  logic                           acq_valid;
  rec_meta_t                      acq_meta;
  beat_rd_t                       acq_rd;
  logic         [           63:0] acq_beat;
  logic                           acq_ready;

  cph_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  cph_fe u_fe (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .sample_strobe_i(sample_strobe_i),
      .sample_l1_i    (sample_l1_i),
      .sample_l2_i    (sample_l2_i),
      .sample_l5_i    (sample_l5_i),
      .time_mark_i    (time_mark_i),
      .tic_next_i     (tic_next),
      .bus_o          (bus),
      .overrun_o      (overrun),
      .mark_valid_o   (fe_mark_valid),
      .mark_o         (fe_mark),
      .agc_window_i   (agc_window),
      .hist_band_i    (hist_band),
      .hist_q_i       (hist_q),
      .hist_bin_i     (hist_bin),
      .hist_count_o   (hist_count),
      .agc_ready_o    (agc_ready),
      .agc_windows_o  (agc_windows)
  );

  cph_corr #(
      .NumEngines(NumEngines),
      .EnableL2c (EnableL2c),
      .EnableL5  (EnableL5)
  ) u_corr (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .bus_i            (bus),
      .reg_i            (unit_reg),
      .reg_rdata_o      (corr_reg),
      .cmd_valid_i      (cmd_valid),
      .cmd_op_i         (cmd_op),
      .cmd_chan_i       (cmd_chan),
      .loop_post_i      (loop_post),
      .open_o           (chan_open),
      .loop_mode_o      (chan_loop_mode),
      .pending_o        (chan_pending),
      .gen_o            (chan_gen),
      .status_sel_i     (status_sel),
      .status_word_i    (status_word),
      .status_o         (chan_status),
      .rec_pending_o    (rec_pending),
      .rec_sel_i        (rec_sel),
      .rec_rd_i         (rec_rd),
      .rec_take_i       (rec_take),
      .rec_beat_o       (rec_beat),
      .rec_hold_o       (rec_hold),
      .loop_dump_valid_o(loop_dump_valid),
      .loop_dump_slot_o (loop_dump_slot),
      .loop_pending_o   (loop_pending),
      .loop_sel_i       (loop_sel),
      .loop_take_i      (loop_take),
      .loop_ready_o     (loop_ready),
      .loop_entry_o     (loop_entry),
      .snap_o           (snap),
      .dump_lost_o      (dump_lost)
  );

  // hardware loops
  if (EnableLoops) begin : g_loops
    cph_loop #(
        .NumEngines(NumEngines)
    ) u_loop (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .dump_valid_i(loop_dump_valid),
        .dump_slot_i (loop_dump_slot),
        .take_ready_i(loop_ready),
        .take_sel_o  (loop_sel),
        .take_o      (loop_take),
        .entry_i     (loop_entry),
        .gen_i       (chan_gen),
        .cfg_valid_i (loop_cfg_valid),
        .cfg_chan_i  (loop_cfg_chan),
        .cfg_enable_i(loop_cfg_enable),
        .reg_i       (unit_reg),
        .reg_rdata_o (loop_reg),
        .post_o      (loop_post),
        .status_sel_i({meas_status_sel, status_sel}),
        .status_o    ({meas_status, host_status})
    );
  end else begin : g_no_loops
    assign loop_sel    = '0;
    assign loop_take   = 1'b0;
    assign loop_post   = '0;
    assign host_status = '0;
    assign meas_status = '0;
    assign loop_reg    = '0;
  end

  cph_meas #(
      .NumEngines(NumEngines)
  ) u_meas (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .bus_i            (bus),
      .tic_next_o       (tic_next),
      .tic_cmd_i        (tic_cmd),
      .tic_enable_i     (tic_enable),
      .reg_i            (unit_reg),
      .reg_rdata_o      (meas_reg),
      .snap_i           (snap),
      .loop_status_sel_o(meas_status_sel),
      .loop_status_i    (meas_status),
      .mark_valid_i     (fe_mark_valid),
      .mark_i           (fe_mark),
      .pps_o            (pps_o),
      .tic_valid_o      (tic_valid),
      .tic_meta_o       (tic_meta),
      .tic_ready_i      (tic_ready),
      .tic_rd_i         (tic_rd),
      .tic_beat_o       (tic_beat),
      .mark_valid_o     (mark_valid),
      .mark_meta_o      (mark_meta),
      .mark_ready_i     (mark_ready),
      .mark_rd_i        (mark_rd),
      .mark_beat_o      (mark_beat),
      .tic_event_o      (tic_event),
      .tic_skip_o       (tic_skip),
      .mark_event_o     (mark_event)
  );

  // acquisition
  if (EnableAcq) begin : g_acq
    cph_acq #(
        .AcqCorrelators(AcqCorrelators)
    ) u_acq (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .bus_i           (bus),
        .start_i         (acq_start),
        .abort_i         (acq_abort),
        .reg_i           (unit_reg),
        .reg_rdata_o     (acq_reg),
        .busy_o          (acq_busy),
        .snapshot_valid_o(acq_snapshot_valid),
        .done_o          (acq_done),
        .rec_valid_o     (acq_valid),
        .rec_meta_o      (acq_meta),
        .rec_rd_i        (acq_rd),
        .rec_beat_o      (acq_beat),
        .rec_ready_i     (acq_ready)
    );
  end else begin : g_no_acq
    assign acq_reg            = '0;
    assign acq_busy           = 1'b0;
    assign acq_snapshot_valid = 1'b0;
    assign acq_done           = 1'b0;
    assign acq_valid          = 1'b0;
    assign acq_meta           = '0;
    assign acq_beat           = '0;
  end

  cph_host #(
      .NumEngines  (NumEngines),
      .EnableL2c   (EnableL2c),
      .EnableL5    (EnableL5),
      .EnableAcq   (EnableAcq),
      .EnableLoops (EnableLoops),
      .AxiAddrWidth(AxiAddrWidth)
  ) u_host (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .paddr_i             (paddr_i),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .awid_o              (awid_o),
      .awaddr_o            (awaddr_o),
      .awlen_o             (awlen_o),
      .awsize_o            (awsize_o),
      .awburst_o           (awburst_o),
      .awlock_o            (awlock_o),
      .awcache_o           (awcache_o),
      .awprot_o            (awprot_o),
      .awvalid_o           (awvalid_o),
      .awready_i           (awready_i),
      .wdata_o             (wdata_o),
      .wstrb_o             (wstrb_o),
      .wlast_o             (wlast_o),
      .wvalid_o            (wvalid_o),
      .wready_i            (wready_i),
      .bid_i               (bid_i),
      .bresp_i             (bresp_i),
      .bvalid_i            (bvalid_i),
      .bready_o            (bready_o),
      .irq_o               (irq_o),
      .reg_o               (unit_reg),
      .corr_reg_i          (corr_reg),
      .loop_reg_i          (loop_reg),
      .meas_reg_i          (meas_reg),
      .acq_reg_i           (acq_reg),
      .cmd_valid_o         (cmd_valid),
      .cmd_op_o            (cmd_op),
      .cmd_chan_o          (cmd_chan),
      .open_i              (chan_open),
      .loop_mode_i         (chan_loop_mode),
      .pending_i           (chan_pending),
      .status_sel_o        (status_sel),
      .status_word_o       (status_word),
      .status_i            (chan_status),
      .rec_pending_i       (rec_pending),
      .rec_hold_i          (rec_hold),
      .rec_sel_o           (rec_sel),
      .rec_rd_o            (rec_rd),
      .rec_beat_i          (rec_beat),
      .rec_take_o          (rec_take),
      .dump_lost_i         (dump_lost),
      .loop_cfg_valid_o    (loop_cfg_valid),
      .loop_cfg_chan_o     (loop_cfg_chan),
      .loop_cfg_enable_o   (loop_cfg_enable),
      .loop_status_i       (host_status),
      .tic_cmd_o           (tic_cmd),
      .tic_enable_o        (tic_enable),
      .tic_valid_i         (tic_valid),
      .tic_meta_i          (tic_meta),
      .tic_rd_o            (tic_rd),
      .tic_beat_i          (tic_beat),
      .tic_ready_o         (tic_ready),
      .mark_valid_i        (mark_valid),
      .mark_rd_o           (mark_rd),
      .mark_beat_i         (mark_beat),
      .mark_ready_o        (mark_ready),
      .tic_event_i         (tic_event),
      .tic_skip_i          (tic_skip),
      .mark_event_i        (mark_event),
      .acq_start_o         (acq_start),
      .acq_abort_o         (acq_abort),
      .acq_busy_i          (acq_busy),
      .acq_snapshot_valid_i(acq_snapshot_valid),
      .acq_done_i          (acq_done),
      .acq_valid_i         (acq_valid),
      .acq_rd_o            (acq_rd),
      .acq_beat_i          (acq_beat),
      .acq_ready_o         (acq_ready),
      .rx_time_i           (bus.rx_time),
      .overrun_i           (overrun),
      .agc_window_o        (agc_window),
      .hist_band_o         (hist_band),
      .hist_q_o            (hist_q),
      .hist_bin_o          (hist_bin),
      .hist_count_i        (hist_count),
      .agc_ready_i         (agc_ready),
      .agc_windows_i       (agc_windows)
  );

  // read channels unused
  logic unused_read;
  assign unused_read = ^{arready_i, rid_i, rdata_i, rresp_i, rlast_i, rvalid_i, loop_pending};

  // time-mark and acquisition records are single, so the host takes no meta from their sources
  logic unused_meta;
  assign unused_meta = ^{mark_meta, acq_meta};

  assign arid_o    = '0;
  assign araddr_o  = '0;
  assign arlen_o   = '0;
  assign arsize_o  = '0;
  assign arburst_o = '0;
  assign arlock_o  = 1'b0;
  assign arcache_o = '0;
  assign arprot_o  = '0;
  assign arvalid_o = 1'b0;
  assign rready_o  = 1'b0;

endmodule
