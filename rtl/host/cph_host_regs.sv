module cph_host_regs
  import cph_pkg::*;
#(
    parameter int unsigned NumEngines = MaxEngines,
    parameter bit EnableL2c = 1'b1,
    parameter bit EnableL5 = 1'b1,
    parameter bit EnableAcq = 1'b1,
    parameter bit EnableLoops = 1'b1,
    parameter int unsigned IndexWidth = 24,
    localparam int unsigned NumChannels = NumEngines * NumSlots
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [            31:0] pwdata_i,
    output logic [            31:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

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
    output chan_t                          status_sel_o,
    output status_word_t                   status_word_o,
    input  logic         [           31:0] status_i,
    output logic                           loop_cfg_valid_o,
    output chan_t                          loop_cfg_chan_o,
    output logic                           loop_cfg_enable_o,
    input  loop_status_t                   loop_status_i,
    output logic                           tic_cmd_o,
    output logic                           tic_enable_o,
    output logic                           acq_start_o,
    output logic                           acq_abort_o,
    input  logic                           acq_busy_i,
    input  logic                           acq_snapshot_valid_i,
    input  rx_time_t                       rx_time_i,
    input  logic                           overrun_i,
    output logic         [           31:0] agc_window_o,
    output logic         [            1:0] hist_band_o,
    output logic                           hist_q_o,
    output logic         [            3:0] hist_bin_o,
    input  logic         [           31:0] hist_count_i,
    input  logic         [           31:0] agc_windows_i,

    output logic                        ctrl_write_o,
    output logic                        ctrl_enable_o,
    input  logic                        ctrl_enable_i,
    output logic [          63:0]       ring_base_o,
    output logic [IndexWidth-1:0]       ring_size_o,
    output logic [IndexWidth-1:0]       ring_rd_o,
    output logic                        ring_rd_write_o,
    input  logic                        ring_restart_i,
    input  logic [IndexWidth-1:0]       ring_wr_i,
    input  logic [  RecTypes-1:0][31:0] drop_count_i,
    output logic [          31:0]       coal_threshold_o,
    output logic [          31:0]       coal_timeout_o,
    input  logic [ NumStatus-1:0]       irq_status_i,
    output logic [ NumStatus-1:0]       status_clear_o,
    output logic [ NumStatus-1:0]       irq_enable_o,
    output logic                        cmd_error_o
);

  `include "cph_assert.svh"

  localparam int unsigned WindowChannels = NumChannels;
  localparam int unsigned TotalChannels = MaxEngines * NumSlots;
  localparam logic [10:0] HistBase = RegAgcHist[10:0];
  localparam logic [10:0] HistEnd = HistBase + 11'(NumBands * 2 * HistBins * 4);
  localparam logic [5:0] ChLast = ChLost;
  localparam logic [15:0] LoopEnd = RegLoopCoef0 + 16'(4 * LoopCoefs);

  // Every remote read is answered in the access phase, so the slave needs no wait state.
  if (LoopStatusLatency != 1 || ChanStatusLatency != 1 || RegReadLatency != 1) begin : g_latency_check
    $error("the status window and the unit registers must answer one cycle after the select");
  end

  typedef enum logic [2:0] {
    SrcLocal,
    SrcHist,
    SrcStatus,
    SrcLoopStatus,
    SrcCorr,
    SrcLoop,
    SrcMeas,
    SrcAcq
  } source_e;

  // apb phases
  logic        capture;
  logic        access_done;
  logic        write_done;
  logic [15:0] addr;

  assign addr        = {paddr_i[15:2], 2'b00};
  assign pready_o    = rst_ni;
  assign capture     = psel_i && !(penable_i && pready_o);
  assign access_done = psel_i && penable_i && pready_o;
  assign write_done  = access_done && pwrite_i;

  // local registers
  logic     [          57:0] ring_base_q;
  logic     [IndexWidth-1:0] ring_size_q;
  logic     [IndexWidth-1:0] ring_rd_q;
  logic     [          31:0] coal_threshold_q;
  logic     [          31:0] coal_timeout_q;
  logic     [ NumStatus-1:0] irq_enable_q;
  logic     [          31:0] agc_window_q;
  logic     [          15:0] cmd_err_q;
  logic     [          31:0] overruns_q;
  logic     [          31:0] rx_time_hi_q;

  // command word and its check
  chan_t                     cmd_chan;
  cmd_err_e                  cmd_check;

  assign cmd_chan = pwdata_i[13:8];

  // read decode
  logic         [31:0] read_data;
  logic                read_mapped;
  source_e             read_source;
  status_word_t        window_word;
  logic         [10:0] hist_offset;
  chan_t               window_chan;

  assign window_chan = addr[11:6];
  assign window_word = status_index(addr[5:0]);
  assign hist_offset = addr[10:0] - HistBase;

  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    read_source = SrcLocal;

    unique case (addr)
      RegId: begin
        read_data = {
          IdMagic, 4'(NumEngines), EnableLoops, EnableAcq, EnableL5, EnableL2c, IdVersion
        };
      end
      RegCtrl:          read_data[0] = ctrl_enable_i;
      RegStatus:        read_data[NumStatus-1:0] = irq_status_i;
      RegIrqEnable:     read_data[NumStatus-1:0] = irq_enable_q;
      RegCmd:           read_data = '0;
      RegCmdErr:        read_data[15:0] = cmd_err_q;
      RegRxTimeLo:      read_data = rx_time_i[31:0];
      RegRxTimeHi:      read_data = rx_time_hi_q;
      RegRingBaseLo:    read_data = {ring_base_q[25:0], 6'b000000};
      RegRingBaseHi:    read_data = ring_base_q[57:26];
      RegRingSize:      read_data[IndexWidth-1:0] = ring_size_q;
      RegRingWr:        read_data[IndexWidth-1:0] = ring_wr_i;
      RegRingRd:        read_data[IndexWidth-1:0] = ring_rd_q;
      RegCoalThreshold: read_data = coal_threshold_q;
      RegCoalTimeout:   read_data = coal_timeout_q;
      RegDropDump:      read_data = drop_count_i[0];
      RegDropMeas:      read_data = drop_count_i[1];
      RegDropAcq:       read_data = drop_count_i[2];
      RegDropMark:      read_data = drop_count_i[3];
      RegOverruns:      read_data = overruns_q;

      RegTicPeriod, RegTicStartLo, RegTicStartHi, RegPpsOffset, RegPpsOffsetFrac, RegPpsWidth,
          RegPpsTics, RegTicCount, RegTicSkipped, RegMarkCount, RegMarkOverrun: begin
        read_source = SrcMeas;
      end

      RegAcqCfg, RegAcqG2, RegAcqDoppStart, RegAcqDoppStep, RegAcqDoppCount, RegAcqStatus,
          RegAcqCapLo, RegAcqCapHi, RegAcqCycles: begin
        read_source = EnableAcq ? SrcAcq : SrcLocal;
      end

      RegChSig, RegChCode0, RegChCode1, RegChCode2, RegChCodeLen, RegChShortLen, RegChNhData,
          RegChNhPilot, RegChHalfSpacing, RegChCarrFcw, RegChCodeFcw, RegChSlewChips,
          RegChSlewFrac, RegChCoh: begin
        read_source = SrcCorr;
      end

      RegAgcWindow: read_data = agc_window_q;
      RegAgcStatus: read_data = agc_windows_i;

      default: begin
        read_mapped = 1'b0;
        if ((addr >= RegLoopCtrl) && (addr < LoopEnd)) begin
          read_mapped = 1'b1;
          read_source = EnableLoops ? SrcLoop : SrcLocal;
        end
        if ((addr[15:11] == '0) && (addr[10:0] >= HistBase) && (addr[10:0] < HistEnd)) begin
          read_mapped = 1'b1;
          read_source = SrcHist;
        end
        if ((addr[15:12] == RegChanBase[15:12]) && (32'(window_chan) < TotalChannels) &&
            (addr[5:0] <= ChLast)) begin
          read_mapped = 1'b1;
          if (32'(window_chan) < WindowChannels) begin
            read_source = (addr[5:0] == ChLoopStatus) ? SrcLoopStatus : SrcStatus;
          end
        end
      end
    endcase
  end

  // The engines, the loops, the front end and the unit registers answer one cycle after the
  // select, which is held through the access phase.
  logic unit_hit;

  assign unit_hit      = read_source inside {SrcCorr, SrcLoop, SrcMeas, SrcAcq};
  assign reg_o.write   = write_done && unit_hit;
  assign reg_o.read    = capture && !pwrite_i && unit_hit;
  assign reg_o.addr    = reg_word(addr);
  assign reg_o.wdata   = pwdata_i;
  assign status_sel_o  = window_chan;
  assign status_word_o = window_word;
  assign hist_band_o   = hist_offset[8:7];
  assign hist_q_o      = hist_offset[6];
  assign hist_bin_o    = hist_offset[5:2];

  logic unused;
  assign unused = ^{hist_offset[10:9], hist_offset[1:0], loop_status_i.rsvd};

  // The response registers have no reset, so an access whose setup phase falls in reset still
  // captures its response and completes in the first cycle after reset. pslverr comes from a flop
  // to keep the port-to-port path short.
  logic     [31:0] rdata_q;
  logic            pslverr_q;
  cmd_err_e        check_q;
  source_e         source_q;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      rdata_q  <= read_data;
      check_q  <= cmd_check;
      source_q <= pwrite_i ? SrcLocal : read_source;
    end
  end

  always_ff @(posedge clk_i) begin
    pslverr_q <= capture && (!read_mapped || (pwrite_i && (addr == RegCmd) && (cmd_check != ErrNone)));
  end

  // access phase data
  always_comb begin
    unique case (source_q)
      SrcHist:   prdata_o = hist_count_i;
      SrcStatus: prdata_o = status_i;
      SrcLoopStatus: begin
        prdata_o = {
          5'b00000,
          loop_status_i.pilot_inv,
          loop_status_i.bit_phase,
          loop_status_i.fll_on,
          loop_status_i.sec_sync,
          loop_status_i.bit_sync,
          loop_status_i.code_lock,
          loop_status_i.phase_lock,
          loop_status_i.cn0
        };
      end
      SrcCorr:   prdata_o = corr_reg_i;
      SrcLoop:   prdata_o = loop_reg_i;
      SrcMeas:   prdata_o = meas_reg_i;
      SrcAcq:    prdata_o = acq_reg_i;
      default:   prdata_o = rdata_q;
    endcase
  end

  assign pslverr_o = pslverr_q;

  // register writes
  logic cmd_accept;
  logic cmd_reject;

  assign cmd_accept = write_done && (addr == RegCmd) && (check_q == ErrNone);
  assign cmd_reject = write_done && (addr == RegCmd) && (check_q != ErrNone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q      <= '0;
      ring_size_q      <= '0;
      ring_rd_q        <= '0;
      coal_threshold_q <= '0;
      coal_timeout_q   <= '0;
      irq_enable_q     <= '0;
      agc_window_q     <= '0;
      cmd_err_q        <= '0;
    end else begin
      if (write_done) begin
        unique case (addr)
          RegIrqEnable:     irq_enable_q <= pwdata_i[NumStatus-1:0];
          RegCmdErr:        cmd_err_q <= '0;
          RegRingBaseLo:    ring_base_q[25:0] <= pwdata_i[31:6];
          RegRingBaseHi:    ring_base_q[57:26] <= pwdata_i;
          RegRingSize:      ring_size_q <= pwdata_i[IndexWidth-1:0];
          RegRingRd:        ring_rd_q <= pwdata_i[IndexWidth-1:0];
          RegCoalThreshold: coal_threshold_q <= pwdata_i;
          RegCoalTimeout:   coal_timeout_q <= pwdata_i;
          RegAgcWindow:     agc_window_q <= pwdata_i;
          default:          ;
        endcase
      end
      if (cmd_reject) begin
        cmd_err_q <= {2'b00, cmd_chan, pwdata_i[3:0], check_q};
      end
      if (ring_restart_i) begin
        ring_rd_q <= '0;
      end
    end
  end

  // commands, presented in the cycle after the access
  cph_host_cmd #(
      .NumEngines (NumEngines),
      .EnableL2c  (EnableL2c),
      .EnableL5   (EnableL5),
      .EnableAcq  (EnableAcq),
      .EnableLoops(EnableLoops)
  ) u_cmd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .op_i            (pwdata_i[3:0]),
      .chan_i          (cmd_chan),
      .enable_i        (pwdata_i[16]),
      .accept_i        (cmd_accept),
      .check_o         (cmd_check),
      .stage_write_i   (write_done),
      .stage_addr_i    (addr),
      .stage_data_i    (pwdata_i),
      .open_i          (open_i),
      .loop_mode_i     (loop_mode_i),
      .acq_busy_i      (acq_busy_i),
      .snapshot_valid_i(acq_snapshot_valid_i),
      .cmd_valid_o     (cmd_valid_o),
      .cmd_op_o        (cmd_op_o),
      .cmd_chan_o      (cmd_chan_o),
      .loop_cfg_valid_o(loop_cfg_valid_o),
      .loop_cfg_chan_o (loop_cfg_chan_o),
      .loop_enable_o   (loop_cfg_enable_o),
      .tic_cmd_o       (tic_cmd_o),
      .tic_enable_o    (tic_enable_o),
      .acq_start_o     (acq_start_o),
      .acq_abort_o     (acq_abort_o)
  );

  // wide counters and the latched high word of receiver time
  logic rx_time_lo_read;

  assign rx_time_lo_read = capture && !pwrite_i && (addr == RegRxTimeLo);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_time_hi_q <= '0;
      overruns_q   <= '0;
    end else begin
      if (rx_time_lo_read) begin
        rx_time_hi_q <= rx_time_i[63:32];
      end
      if (overrun_i) begin
        overruns_q <= overruns_q + 32'd1;
      end
    end
  end

  // outputs
  assign agc_window_o     = agc_window_q;
  assign ctrl_write_o     = write_done && (addr == RegCtrl);
  assign ctrl_enable_o    = pwdata_i[0];
  assign ring_base_o      = {ring_base_q, 6'b000000};
  assign ring_size_o      = ring_size_q;
  assign ring_rd_o        = ring_rd_q;
  assign ring_rd_write_o  = write_done && (addr == RegRingRd);
  assign coal_threshold_o = coal_threshold_q;
  assign coal_timeout_o   = coal_timeout_q;
  assign status_clear_o   = (write_done && (addr == RegStatus)) ? pwdata_i[NumStatus-1:0] : '0;
  assign irq_enable_o     = irq_enable_q;
  assign cmd_error_o      = cmd_reject;

  // apb protocol
  `CPH_ASSUME(ApbEnableAfterSetup, (psel_i && penable_i) |-> $past(psel_i))
  `CPH_ASSUME(ApbStableAddr, (psel_i && penable_i) |-> $stable(paddr_i) && $stable(pwrite_i))
  `CPH_ASSERT(ApbNoErrorIdle, !access_done |-> !pslverr_o)
  `CPH_ASSERT_KNOWN(ReadyKnown, pready_o)
  `CPH_ASSERT(UnitReadOrWrite, !(reg_o.read && reg_o.write))

endmodule
