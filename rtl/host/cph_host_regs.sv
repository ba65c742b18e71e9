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

    output logic                           cmd_valid_o,
    output chan_cmd_t                      cmd_o,
    input  logic         [NumChannels-1:0] open_i,
    input  logic         [NumChannels-1:0] loop_mode_i,
    output chan_t                          status_sel_o,
    input  chan_status_t                   status_i,
    output logic                           loop_cfg_valid_o,
    output chan_t                          loop_cfg_chan_o,
    output loop_cfg_t                      loop_cfg_o,
    input  loop_status_t [NumChannels-1:0] loop_status_i,
    output logic                           tic_cmd_o,
    output logic                           tic_enable_o,
    output tic_cfg_t                       tic_cfg_o,
    input  logic         [           31:0] tic_count_i,
    input  logic         [           31:0] tic_skipped_i,
    input  logic         [           31:0] mark_count_i,
    input  logic         [           31:0] mark_lost_i,
    output logic                           acq_start_o,
    output logic                           acq_abort_o,
    output acq_cfg_t                       acq_cfg_o,
    input  acq_status_t                    acq_status_i,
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

  typedef enum logic [3:0] {
    FieldState,
    FieldEpoch,
    FieldAppliedEpoch,
    FieldReplaced,
    FieldStartLo,
    FieldStartHi,
    FieldSlewLeft,
    FieldCarrFcw,
    FieldCodeFcw,
    FieldLost,
    FieldNone
  } field_e;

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

  // staging and configuration registers
  logic     [           4:0]       ch_sig_q;
  logic     [          26:0]       ch_code0_q;
  logic     [          26:0]       ch_code1_q;
  logic     [          12:0]       ch_code2_q;
  chip_t                           ch_code_len_q;
  chip_t                           ch_short_len_q;
  logic     [ SecPeriod-1:0]       ch_nh_data_q;
  logic     [ SecPeriod-1:0]       ch_nh_pilot_q;
  logic     [          31:0]       ch_half_spacing_q;
  logic     [          31:0]       ch_carr_fcw_q;
  logic     [          31:0]       ch_code_fcw_q;
  logic     [          31:0]       ch_slew_chips_q;
  logic     [          31:0]       ch_slew_frac_q;
  logic     [           9:0]       ch_coh_q;
  logic     [          31:0]       loop_ctrl_q;
  logic     [ LoopCoefs-1:0][31:0] loop_coef_q;
  logic     [          31:0]       tic_period_q;
  rx_time_t                        tic_start_q;
  logic     [          31:0]       pps_offset_q;
  logic     [          15:0]       pps_offset_frac_q;
  logic     [          31:0]       pps_width_q;
  logic     [          15:0]       pps_tics_q;
  logic     [          11:0]       acq_cfg_q;
  logic     [           9:0]       acq_g2_q;
  logic     [          31:0]       acq_dopp_start_q;
  logic     [          31:0]       acq_dopp_step_q;
  logic     [           6:0]       acq_dopp_count_q;
  logic     [          57:0]       ring_base_q;
  logic     [IndexWidth-1:0]       ring_size_q;
  logic     [IndexWidth-1:0]       ring_rd_q;
  logic     [          31:0]       coal_threshold_q;
  logic     [          31:0]       coal_timeout_q;
  logic     [ NumStatus-1:0]       irq_enable_q;
  logic     [          31:0]       agc_window_q;
  logic     [          15:0]       cmd_err_q;
  logic     [          31:0]       overruns_q;
  logic     [          31:0]       rx_time_hi_q;
  logic     [          31:0]       acq_cap_hi_q;

  // command word and its check
  chan_t                           cmd_chan;
  cmd_err_e                        cmd_check;

  assign cmd_chan = pwdata_i[13:8];

  loop_status_t window_loop;

  always_comb begin
    window_loop = '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (32'(addr[11:6]) == c) begin
        window_loop = loop_status_i[c];
      end
    end
  end

  // read decode
  logic   [31:0] read_data;
  logic          read_mapped;
  logic          window_zero;
  field_e        window_field;
  logic          hist_hit;
  logic   [10:0] hist_offset;
  chan_t         window_chan;

  assign window_chan = addr[11:6];
  assign hist_offset = addr[10:0] - HistBase;

  always_comb begin
    read_data    = '0;
    read_mapped  = 1'b1;
    window_zero  = 1'b0;
    window_field = FieldNone;
    hist_hit     = 1'b0;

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

      RegTicPeriod:     read_data = tic_period_q;
      RegTicStartLo:    read_data = tic_start_q[31:0];
      RegTicStartHi:    read_data = tic_start_q[63:32];
      RegPpsOffset:     read_data = pps_offset_q;
      RegPpsOffsetFrac: read_data[15:0] = pps_offset_frac_q;
      RegPpsWidth:      read_data = pps_width_q;
      RegPpsTics:       read_data[15:0] = pps_tics_q;
      RegTicCount:      read_data = tic_count_i;
      RegTicSkipped:    read_data = tic_skipped_i;
      RegMarkCount:     read_data = mark_count_i;
      RegMarkOverrun:   read_data = mark_lost_i;

      RegAcqCfg:       read_data[11:0] = acq_cfg_q;
      RegAcqG2:        read_data[9:0] = acq_g2_q;
      RegAcqDoppStart: read_data = acq_dopp_start_q;
      RegAcqDoppStep:  read_data = acq_dopp_step_q;
      RegAcqDoppCount: read_data[6:0] = acq_dopp_count_q;
      RegAcqStatus: begin
        read_data[2:0] = {acq_status_i.snapshot_valid, acq_status_i.capturing, acq_status_i.busy};
      end
      RegAcqCapLo:     read_data = acq_status_i.capture_start[31:0];
      RegAcqCapHi:     read_data = acq_cap_hi_q;
      RegAcqCycles:    read_data = acq_status_i.search_cycles;

      RegChSig:         read_data[4:0] = ch_sig_q;
      RegChCode0:       read_data[26:0] = ch_code0_q;
      RegChCode1:       read_data[26:0] = ch_code1_q;
      RegChCode2:       read_data[12:0] = ch_code2_q;
      RegChCodeLen:     read_data[ChipWidth-1:0] = ch_code_len_q;
      RegChShortLen:    read_data[ChipWidth-1:0] = ch_short_len_q;
      RegChNhData:      read_data[SecPeriod-1:0] = ch_nh_data_q;
      RegChNhPilot:     read_data[SecPeriod-1:0] = ch_nh_pilot_q;
      RegChHalfSpacing: read_data = ch_half_spacing_q;
      RegChCarrFcw:     read_data = ch_carr_fcw_q;
      RegChCodeFcw:     read_data = ch_code_fcw_q;
      RegChSlewChips:   read_data = ch_slew_chips_q;
      RegChSlewFrac:    read_data = ch_slew_frac_q;
      RegChCoh:         read_data[9:0] = ch_coh_q;
      RegLoopCtrl:      read_data = loop_ctrl_q;

      RegAgcWindow: read_data = agc_window_q;
      RegAgcStatus: read_data = agc_windows_i;

      default: begin
        read_mapped = 1'b0;
        if ((addr >= RegLoopCoef0) && (addr < RegLoopCoef0 + 16'(4 * LoopCoefs))) begin
          read_mapped = 1'b1;
          read_data   = loop_coef_q[addr[4:2]-3'd1];
        end
        if ((addr[15:11] == '0) && (addr[10:0] >= HistBase) && (addr[10:0] < HistEnd)) begin
          read_mapped = 1'b1;
          hist_hit    = 1'b1;
        end
        if ((addr[15:12] == RegChanBase[15:12]) && (32'(window_chan) < TotalChannels) &&
            (addr[5:0] <= ChLast)) begin
          read_mapped = 1'b1;
          window_zero = 32'(window_chan) >= WindowChannels;
          unique case (addr[5:0])
            ChState:        window_field = FieldState;
            ChEpoch:        window_field = FieldEpoch;
            ChAppliedEpoch: window_field = FieldAppliedEpoch;
            ChReplaced:     window_field = FieldReplaced;
            ChStartLo:      window_field = FieldStartLo;
            ChStartHi:      window_field = FieldStartHi;
            ChSlewLeft:     window_field = FieldSlewLeft;
            ChLoopStatus: begin
              window_field = FieldNone;
              if (!window_zero) begin
                read_data = {
                  5'b00000,
                  window_loop.pilot_inv,
                  window_loop.bit_phase,
                  window_loop.fll_on,
                  window_loop.sec_sync,
                  window_loop.bit_sync,
                  window_loop.code_lock,
                  window_loop.phase_lock,
                  window_loop.cn0
                };
              end
            end
            ChCarrFcw:      window_field = FieldCarrFcw;
            ChCodeFcw:      window_field = FieldCodeFcw;
            ChLost:         window_field = FieldLost;
            default:        window_field = FieldNone;
          endcase
          if (window_zero) begin
            window_field = FieldNone;
          end
        end
      end
    endcase

    // left-out features read as zero
    if (!EnableAcq && (addr[15:8] == 8'h00) && (addr[7:5] == 3'b110)) begin
      read_data = '0;
    end
    if (!EnableAcq && (addr == RegAcqCycles)) begin
      read_data = '0;
    end
    if (!EnableLoops && (addr >= RegLoopCtrl) && (addr < RegLoopCoef0 + 16'(4 * LoopCoefs))) begin
      read_data = '0;
    end
  end

  // the engines and the front end answer one cycle after the select
  assign status_sel_o = window_chan;
  assign hist_band_o  = hist_offset[8:7];
  assign hist_q_o     = hist_offset[6];
  assign hist_bin_o   = hist_offset[5:2];

  logic unused;
  assign unused = ^{hist_offset[10:9], hist_offset[1:0], window_loop.rsvd};

  // The response registers have no reset, so an access whose setup phase falls in reset still
  // captures its response and completes in the first cycle after reset. pslverr comes from a flop
  // to keep the port-to-port path short.
  logic     [31:0] rdata_q;
  logic            pslverr_q;
  cmd_err_e        check_q;
  field_e          field_q;
  logic            hist_read_q;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      rdata_q     <= read_data;
      check_q     <= cmd_check;
      field_q     <= pwrite_i ? FieldNone : window_field;
      hist_read_q <= !pwrite_i && hist_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    pslverr_q <= capture && (!read_mapped || (pwrite_i && (addr == RegCmd) && (cmd_check != ErrNone)));
  end

  // access phase data
  logic [31:0] window_data;

  always_comb begin
    unique case (field_q)
      FieldState: begin
        window_data = {
          16'h0000,
          status_i.gen,
          3'b000,
          status_i.restart,
          status_i.slewing,
          status_i.pending,
          status_i.loop_mode,
          status_i.open
        };
      end
      FieldEpoch:        window_data = status_i.epoch;
      FieldAppliedEpoch: window_data = status_i.applied_epoch;
      FieldReplaced:     window_data = {16'h0000, status_i.replaced};
      FieldStartLo:      window_data = status_i.start[31:0];
      FieldStartHi:      window_data = status_i.start[63:32];
      FieldSlewLeft:     window_data = status_i.slew_left;
      FieldCarrFcw:      window_data = status_i.carr_fcw;
      FieldCodeFcw:      window_data = status_i.code_fcw;
      FieldLost:         window_data = {16'h0000, status_i.lost};
      default:           window_data = rdata_q;
    endcase
    prdata_o = hist_read_q ? hist_count_i : window_data;
  end

  assign pslverr_o = pslverr_q;

  // register writes
  logic cmd_accept;
  logic cmd_reject;

  assign cmd_accept = write_done && (addr == RegCmd) && (check_q == ErrNone);
  assign cmd_reject = write_done && (addr == RegCmd) && (check_q != ErrNone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ch_sig_q          <= '0;
      ch_code0_q        <= '0;
      ch_code1_q        <= '0;
      ch_code2_q        <= '0;
      ch_code_len_q     <= '0;
      ch_short_len_q    <= '0;
      ch_nh_data_q      <= '0;
      ch_nh_pilot_q     <= '0;
      ch_half_spacing_q <= '0;
      ch_carr_fcw_q     <= '0;
      ch_code_fcw_q     <= '0;
      ch_slew_chips_q   <= '0;
      ch_slew_frac_q    <= '0;
      ch_coh_q          <= '0;
      loop_ctrl_q       <= '0;
      loop_coef_q       <= '0;
      tic_period_q      <= '0;
      tic_start_q       <= '0;
      pps_offset_q      <= '0;
      pps_offset_frac_q <= '0;
      pps_width_q       <= '0;
      pps_tics_q        <= '0;
      acq_cfg_q         <= '0;
      acq_g2_q          <= '0;
      acq_dopp_start_q  <= '0;
      acq_dopp_step_q   <= '0;
      acq_dopp_count_q  <= '0;
      ring_base_q       <= '0;
      ring_size_q       <= '0;
      ring_rd_q         <= '0;
      coal_threshold_q  <= '0;
      coal_timeout_q    <= '0;
      irq_enable_q      <= '0;
      agc_window_q      <= '0;
      cmd_err_q         <= '0;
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
          RegTicPeriod:     tic_period_q <= pwdata_i;
          RegTicStartLo:    tic_start_q[31:0] <= pwdata_i;
          RegTicStartHi:    tic_start_q[63:32] <= pwdata_i;
          RegPpsOffset:     pps_offset_q <= pwdata_i;
          RegPpsOffsetFrac: pps_offset_frac_q <= pwdata_i[15:0];
          RegPpsWidth:      pps_width_q <= pwdata_i;
          RegPpsTics:       pps_tics_q <= pwdata_i[15:0];
          RegAcqCfg:        acq_cfg_q <= EnableAcq ? pwdata_i[11:0] : '0;
          RegAcqG2:         acq_g2_q <= EnableAcq ? pwdata_i[9:0] : '0;
          RegAcqDoppStart:  acq_dopp_start_q <= EnableAcq ? pwdata_i : '0;
          RegAcqDoppStep:   acq_dopp_step_q <= EnableAcq ? pwdata_i : '0;
          RegAcqDoppCount:  acq_dopp_count_q <= EnableAcq ? pwdata_i[6:0] : '0;
          RegChSig:         ch_sig_q <= pwdata_i[4:0];
          RegChCode0:       ch_code0_q <= pwdata_i[26:0];
          RegChCode1:       ch_code1_q <= pwdata_i[26:0];
          RegChCode2:       ch_code2_q <= pwdata_i[12:0];
          RegChCodeLen:     ch_code_len_q <= pwdata_i[ChipWidth-1:0];
          RegChShortLen:    ch_short_len_q <= pwdata_i[ChipWidth-1:0];
          RegChNhData:      ch_nh_data_q <= pwdata_i[SecPeriod-1:0];
          RegChNhPilot:     ch_nh_pilot_q <= pwdata_i[SecPeriod-1:0];
          RegChHalfSpacing: ch_half_spacing_q <= pwdata_i;
          RegChCarrFcw:     ch_carr_fcw_q <= pwdata_i;
          RegChCodeFcw:     ch_code_fcw_q <= pwdata_i;
          RegChSlewChips:   ch_slew_chips_q <= pwdata_i;
          RegChSlewFrac:    ch_slew_frac_q <= pwdata_i;
          RegChCoh:         ch_coh_q <= pwdata_i[9:0];
          RegLoopCtrl:      loop_ctrl_q <= EnableLoops ? pwdata_i : '0;
          RegAgcWindow:     agc_window_q <= pwdata_i;
          default: begin
            if (EnableLoops && (addr >= RegLoopCoef0) && (addr < RegLoopCoef0 + 16'(4 * LoopCoefs))) begin
              loop_coef_q[addr[4:2]-3'd1] <= pwdata_i;
            end
          end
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
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .op_i(pwdata_i[3:0]),
      .chan_i(cmd_chan),
      .enable_i(pwdata_i[16]),
      .accept_i(cmd_accept),
      .check_o(cmd_check),
      .ch_sig_i(ch_sig_q),
      .ch_code0_i(ch_code0_q),
      .ch_code1_i(ch_code1_q),
      .ch_code2_i(ch_code2_q),
      .ch_code_len_i(ch_code_len_q),
      .ch_short_len_i(ch_short_len_q),
      .ch_nh_data_i(ch_nh_data_q),
      .ch_nh_pilot_i(ch_nh_pilot_q),
      .ch_half_spacing_i(ch_half_spacing_q),
      .ch_carr_fcw_i(ch_carr_fcw_q),
      .ch_code_fcw_i(ch_code_fcw_q),
      .ch_slew_chips_i(ch_slew_chips_q),
      .ch_slew_frac_i(ch_slew_frac_q),
      .ch_coh_i(ch_coh_q),
      .loop_ctrl_i(loop_ctrl_q[31:1]),
      .loop_coef_i(loop_coef_q),
      .tic_period_i(tic_period_q),
      .tic_start_i(tic_start_q),
      .pps_offset_i(pps_offset_q),
      .pps_offset_frac_i(pps_offset_frac_q),
      .pps_width_i(pps_width_q),
      .pps_tics_i(pps_tics_q),
      .acq_cfg_i(acq_cfg_q),
      .acq_g2_i(acq_g2_q),
      .acq_dopp_start_i(acq_dopp_start_q),
      .acq_dopp_step_i(acq_dopp_step_q),
      .acq_dopp_count_i(acq_dopp_count_q),
      .open_i(open_i),
      .loop_mode_i(loop_mode_i),
      .acq_busy_i(acq_status_i.busy || acq_status_i.capturing),
      .snapshot_valid_i(acq_status_i.snapshot_valid),
      .cmd_valid_o(cmd_valid_o),
      .cmd_o(cmd_o),
      .loop_cfg_valid_o(loop_cfg_valid_o),
      .loop_cfg_chan_o(loop_cfg_chan_o),
      .loop_cfg_o(loop_cfg_o),
      .tic_cmd_o(tic_cmd_o),
      .tic_enable_o(tic_enable_o),
      .tic_cfg_o(tic_cfg_o),
      .acq_start_o(acq_start_o),
      .acq_abort_o(acq_abort_o),
      .acq_cfg_o(acq_cfg_o)
  );

  // wide counters and their latched high words
  logic rx_time_lo_read;
  logic acq_cap_lo_read;

  assign rx_time_lo_read = capture && !pwrite_i && (addr == RegRxTimeLo);
  assign acq_cap_lo_read = capture && !pwrite_i && (addr == RegAcqCapLo);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_time_hi_q <= '0;
      acq_cap_hi_q <= '0;
      overruns_q   <= '0;
    end else begin
      if (rx_time_lo_read) begin
        rx_time_hi_q <= rx_time_i[63:32];
      end
      if (acq_cap_lo_read) begin
        acq_cap_hi_q <= EnableAcq ? acq_status_i.capture_start[63:32] : '0;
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

endmodule
