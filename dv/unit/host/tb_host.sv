module tb_host
  import cph_pkg::*;
#(
    parameter int unsigned NumEngines = MaxEngines,
    parameter bit EnableL2c = 1'b1,
    parameter bit EnableL5 = 1'b1,
    parameter bit EnableAcq = 1'b1,
    parameter bit EnableLoops = 1'b1,
    parameter int unsigned AxiAddrWidth = 40
) (
    input logic clk,
    input logic rst_n,

    input  logic [ApbAddrWidth-1:0] s_apb_paddr,
    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [            31:0] s_apb_pwdata,
    input  logic [             3:0] s_apb_pstrb,
    input  logic [             2:0] s_apb_pprot,
    output logic [            31:0] s_apb_prdata,
    output logic                    s_apb_pready,
    output logic                    s_apb_pslverr,

    output logic [             3:0] m_axi_awid,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [            63:0] m_axi_wdata,
    output logic [             7:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [             3:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,

    output logic irq,

    output logic                         cmd_valid,
    output logic [$bits(chan_cmd_t)-1:0] cmd,
    output logic                         loop_cfg_valid,
    output logic [        ChanWidth-1:0] loop_cfg_chan,
    output logic [$bits(loop_cfg_t)-1:0] loop_cfg,
    output logic                         tic_cmd,
    output logic                         tic_enable,
    output logic [ $bits(tic_cfg_t)-1:0] tic_cfg,
    output logic                         acq_start,
    output logic                         acq_abort,
    output logic [ $bits(acq_cfg_t)-1:0] acq_cfg,
    output logic [                 31:0] agc_window,

    input  logic                           dump_valid,
    input  logic [          ChanWidth-1:0] dump_chan,
    input  logic [$bits(mbox_entry_t)-1:0] dump_entry,
    output logic [NumEngines*NumSlots-1:0] rec_pending,
    output logic                           rec_take,
    output logic [          ChanWidth-1:0] rec_sel,

    input  logic                           tic_valid,
    output logic                           tic_ready,
    input  logic [$bits(rec_stream_t)-1:0] tic_rec,
    input  logic                           mark_valid,
    output logic                           mark_ready,
    input  logic [$bits(rec_stream_t)-1:0] mark_rec,
    input  logic                           acq_valid,
    output logic                           acq_ready,
    input  logic [$bits(rec_stream_t)-1:0] acq_rec,

    input logic                           dump_lost,
    input logic                           tic_event,
    input logic                           tic_skip,
    input logic                           mark_event,
    input logic                           acq_done,
    input logic                           agc_ready,
    input logic                           overrun,
    input logic [                   31:0] tic_count,
    input logic [                   31:0] tic_skipped,
    input logic [                   31:0] mark_count,
    input logic [                   31:0] mark_lost,
    input logic [                   31:0] agc_windows,
    input logic [$bits(acq_status_t)-1:0] acq_status,
    input logic [                   63:0] rx_time
);

  localparam int unsigned NumChannels = NumEngines * NumSlots;

  // unit registers, the same blocks that the engines, loops, measurements and acquisition hold
  reg_req_t           unit_reg;
  logic        [31:0] corr_reg;
  logic        [31:0] loop_reg;
  logic        [31:0] meas_reg;
  logic        [31:0] acq_reg;
  logic               host_cmd_valid;
  chan_op_e           host_cmd_op;
  chan_t              host_cmd_chan;
  logic               loop_enable;
  chan_cmd_t          cmd_struct;
  loop_cfg_t          unit_loop_cfg;
  tic_cfg_t           unit_tic_cfg;
  acq_cfg_t           unit_acq_cfg;
  acq_status_t        acq_status_struct;

  assign acq_status_struct = acq_status_t'(acq_status);

  cph_corr_regs u_corr_regs (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .reg_i      (unit_reg),
      .reg_rdata_o(corr_reg),
      .cmd_valid_i(host_cmd_valid),
      .cmd_op_i   (host_cmd_op),
      .cmd_chan_i (host_cmd_chan),
      .cmd_valid_o(cmd_valid),
      .cmd_o      (cmd_struct)
  );

  cph_loop_regs u_loop_regs (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .reg_i      (unit_reg),
      .reg_rdata_o(loop_reg),
      .enable_i   (loop_enable),
      .cfg_o      (unit_loop_cfg)
  );

  cph_meas_regs u_meas_regs (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .reg_i        (unit_reg),
      .reg_rdata_o  (meas_reg),
      .cfg_o        (unit_tic_cfg),
      .tic_count_i  (tic_count),
      .tic_skipped_i(tic_skipped),
      .mark_count_i (mark_count),
      .mark_lost_i  (mark_lost)
  );

  cph_acq_regs u_acq_regs (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .reg_i      (unit_reg),
      .reg_rdata_o(acq_reg),
      .cfg_o      (unit_acq_cfg),
      .status_i   (acq_status_struct)
  );

  // command stand-in: open and loop mode change at the end of the cycle after the access
  logic [NumChannels-1:0] open_q;
  logic [NumChannels-1:0] loop_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      loop_mode_q <= '0;
    end else if (cmd_valid) begin
      unique case (cmd_struct.op)
        ChanOpen: begin
          open_q[cmd_struct.chan]      <= 1'b1;
          loop_mode_q[cmd_struct.chan] <= 1'b0;
        end
        ChanClose: begin
          open_q[cmd_struct.chan]      <= 1'b0;
          loop_mode_q[cmd_struct.chan] <= 1'b0;
        end
        ChanLoopsOn:  loop_mode_q[cmd_struct.chan] <= 1'b1;
        ChanLoopsOff: loop_mode_q[cmd_struct.chan] <= 1'b0;
        default:      ;
      endcase
    end
  end

  // status stand-in, registered like the engines, with values derived from the channel
  chan_t        status_sel;
  status_word_t status_word;
  status_word_t status_word_q;
  chan_status_t status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q      <= '0;
      status_word_q <= '0;
    end else begin
      status_word_q          <= status_word;
      status_q.open          <= status_sel[0];
      status_q.loop_mode     <= status_sel[1];
      status_q.pending       <= status_sel[2];
      status_q.slewing       <= status_sel[3];
      status_q.restart       <= status_sel[4];
      status_q.gen           <= 8'(status_sel) + 8'd1;
      status_q.epoch         <= 32'h0000_1000 + 32'(status_sel);
      status_q.applied_epoch <= 32'h0000_2000 + 32'(status_sel);
      status_q.replaced      <= 16'h0030 + 16'(status_sel);
      status_q.lost          <= 16'h0040 + 16'(status_sel);
      status_q.start         <= {32'hA000_0000 + 32'(status_sel), 32'hB000_0000 + 32'(status_sel)};
      status_q.slew_left     <= -32'(status_sel);
      status_q.carr_fcw      <= 32'hC000_0000 + 32'(status_sel);
      status_q.code_fcw      <= 32'hD000_0000 + 32'(status_sel);
    end
  end

  // loop status stand-in, one cycle behind the same select like the loops
  loop_status_t loop_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_status_q <= '0;
    end else begin
      loop_status_q.cn0        <= 16'h0100 + 16'(status_sel);
      loop_status_q.phase_lock <= status_sel[0];
      loop_status_q.code_lock  <= status_sel[1];
      loop_status_q.bit_sync   <= status_sel[2];
      loop_status_q.sec_sync   <= status_sel[3];
      loop_status_q.fll_on     <= status_sel[4];
      loop_status_q.bit_phase  <= 5'(status_sel);
      loop_status_q.pilot_inv  <= status_sel[5];
      loop_status_q.rsvd       <= '1;
    end
  end

  // histogram stand-in, one cycle behind the select
  logic [ 1:0] hist_band;
  logic        hist_q;
  logic [ 3:0] hist_bin;
  logic [31:0] hist_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_count_q <= '0;
    end else begin
      hist_count_q <= {16'h4A00, 8'(hist_band), 4'(hist_q), hist_bin};
    end
  end

  // Mailbox stand-in. The record is copied at its first beat read, which the test sees as the take,
  // so a dump in that cycle or during the read leaves the copy alone. A take without a read is a
  // dropped record. A dump during the read keeps the flag set after the record is taken.
  mbox_entry_t                            mailbox_q    [NumChannels];
  logic        [   NumChannels-1:0]       pending_q;
  beat_rd_t                               dump_rd;
  logic        [              63:0]       dump_beat;
  logic                                   dump_ready;
  logic                                   claim_q;
  logic                                   claim_dump_q;
  record_t                                claim_rec_q;
  record_t                                dump_rec;
  logic        [RecReadLatency-1:0][63:0] dump_beat_q;

  function automatic record_t record_of(mbox_entry_t entry, chan_t chan);
    record_t  rec;
    rec_hdr_t hdr;
    hdr       = '0;
    hdr.word  = entry.hdr.epoch;
    hdr.flags = entry.hdr.flags;
    hdr.chan  = chan;
    hdr.rtype = RecDump;
    rec[0]    = hdr;
    rec[1]    = entry.hdr.rx_time;
    for (int k = 0; k < NumSums; k++) begin
      rec[2+k] = entry.sums[k];
    end
    return rec;
  endfunction

  assign dump_rec = claim_q ? claim_rec_q : record_of(mailbox_q[rec_sel], rec_sel);
  assign rec_take = !claim_q && (dump_rd.valid || dump_ready);

  always_ff @(posedge clk) begin
    if (dump_valid) begin
      mailbox_q[dump_chan] <= mbox_entry_t'(dump_entry);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= '0;
      claim_q      <= 1'b0;
      claim_dump_q <= 1'b0;
      dump_beat_q  <= '0;
    end else begin
      if (dump_rd.valid && !claim_q && !dump_ready) begin
        claim_q      <= 1'b1;
        claim_dump_q <= 1'b0;
        claim_rec_q  <= dump_rec;
      end else if (dump_ready) begin
        claim_q <= 1'b0;
      end
      if (dump_valid && (claim_q || dump_rd.valid) && dump_chan == rec_sel && !dump_ready) begin
        claim_dump_q <= 1'b1;
      end
      if (dump_ready && !(claim_q && claim_dump_q)) begin
        pending_q[rec_sel] <= 1'b0;
      end
      if (dump_valid) begin
        pending_q[dump_chan] <= 1'b1;
      end
      if (dump_rd.valid) begin
        dump_beat_q[0] <= dump_rec[dump_rd.beat];
      end
      for (int k = 1; k < RecReadLatency; k++) begin
        dump_beat_q[k] <= dump_beat_q[k-1];
      end
    end
  end

  assign rec_pending = pending_q;
  assign dump_beat   = dump_beat_q[RecReadLatency-1];

  // record sources
  rec_meta_t        tic_meta;
  rec_meta_t        mark_meta;
  rec_meta_t        acq_meta;
  beat_rd_t         tic_rd;
  beat_rd_t         mark_rd;
  beat_rd_t         acq_rd;
  logic      [63:0] tic_beat;
  logic      [63:0] mark_beat;
  logic      [63:0] acq_beat;

  tb_beat_source u_tic_source (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tic_valid),
      .rec  (rec_stream_t'(tic_rec)),
      .rd   (tic_rd),
      .meta (tic_meta),
      .beat (tic_beat)
  );

  tb_beat_source u_mark_source (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mark_valid),
      .rec  (rec_stream_t'(mark_rec)),
      .rd   (mark_rd),
      .meta (mark_meta),
      .beat (mark_beat)
  );

  tb_beat_source u_acq_source (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(acq_valid),
      .rec  (rec_stream_t'(acq_rec)),
      .rd   (acq_rd),
      .meta (acq_meta),
      .beat (acq_beat)
  );

  // the host takes single records from the mark and acquisition sources
  logic unused_meta;
  assign unused_meta = ^{mark_meta, acq_meta};


  cph_host #(
      .NumEngines  (NumEngines),
      .EnableL2c   (EnableL2c),
      .EnableL5    (EnableL5),
      .EnableAcq   (EnableAcq),
      .EnableLoops (EnableLoops),
      .AxiAddrWidth(AxiAddrWidth)
  ) u_host (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .paddr_i             (s_apb_paddr),
      .psel_i              (s_apb_psel),
      .penable_i           (s_apb_penable),
      .pwrite_i            (s_apb_pwrite),
      .pwdata_i            (s_apb_pwdata),
      .pstrb_i             (s_apb_pstrb),
      .pprot_i             (s_apb_pprot),
      .prdata_o            (s_apb_prdata),
      .pready_o            (s_apb_pready),
      .pslverr_o           (s_apb_pslverr),
      .awid_o              (m_axi_awid),
      .awaddr_o            (m_axi_awaddr),
      .awlen_o             (m_axi_awlen),
      .awsize_o            (m_axi_awsize),
      .awburst_o           (m_axi_awburst),
      .awlock_o            (m_axi_awlock),
      .awcache_o           (m_axi_awcache),
      .awprot_o            (m_axi_awprot),
      .awvalid_o           (m_axi_awvalid),
      .awready_i           (m_axi_awready),
      .wdata_o             (m_axi_wdata),
      .wstrb_o             (m_axi_wstrb),
      .wlast_o             (m_axi_wlast),
      .wvalid_o            (m_axi_wvalid),
      .wready_i            (m_axi_wready),
      .bid_i               (m_axi_bid),
      .bresp_i             (m_axi_bresp),
      .bvalid_i            (m_axi_bvalid),
      .bready_o            (m_axi_bready),
      .irq_o               (irq),
      .reg_o               (unit_reg),
      .corr_reg_i          (corr_reg),
      .loop_reg_i          (loop_reg),
      .meas_reg_i          (meas_reg),
      .acq_reg_i           (acq_reg),
      .cmd_valid_o         (host_cmd_valid),
      .cmd_op_o            (host_cmd_op),
      .cmd_chan_o          (host_cmd_chan),
      .open_i              (open_q),
      .loop_mode_i         (loop_mode_q),
      .pending_i           ('0),
      .status_sel_o        (status_sel),
      .status_word_o       (status_word),
      .status_i            (chan_status_word(status_q, status_word_q)),
      .rec_pending_i       (pending_q),
      .rec_hold_i          (1'b0),
      .rec_sel_o           (rec_sel),
      .rec_rd_o            (dump_rd),
      .rec_beat_i          (dump_beat),
      .rec_take_o          (dump_ready),
      .dump_lost_i         (dump_lost),
      .loop_cfg_valid_o    (loop_cfg_valid),
      .loop_cfg_chan_o     (loop_cfg_chan),
      .loop_cfg_enable_o   (loop_enable),
      .loop_status_i       (loop_status_q),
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
      .acq_busy_i          (acq_status_struct.busy || acq_status_struct.capturing),
      .acq_snapshot_valid_i(acq_status_struct.snapshot_valid),
      .acq_done_i          (acq_done),
      .acq_valid_i         (acq_valid),
      .acq_rd_o            (acq_rd),
      .acq_beat_i          (acq_beat),
      .acq_ready_o         (acq_ready),
      .rx_time_i           (rx_time),
      .overrun_i           (overrun),
      .agc_window_o        (agc_window),
      .hist_band_o         (hist_band),
      .hist_q_o            (hist_q),
      .hist_bin_o          (hist_bin),
      .hist_count_i        (hist_count_q),
      .agc_ready_i         (agc_ready),
      .agc_windows_i       (agc_windows)
  );

  assign cmd      = cmd_struct;
  assign loop_cfg = unit_loop_cfg;
  assign tic_cfg  = unit_tic_cfg;
  assign acq_cfg  = unit_acq_cfg;

endmodule
