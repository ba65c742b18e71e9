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
  localparam logic [31:0] HalfSpacingMin = 32'h0CCC_CCCD;
  localparam logic [31:0] HalfSpacingMax = 32'h8000_0000;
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

  // command fields
  op_e                             cmd_op;
  chan_t                           cmd_chan;
  logic                            cmd_enable;
  sig_e                            stage_sig;
  band_e                           stage_band;
  coh_e                            stage_coh;
  logic     [           1:0]       acq_coh;
  logic     [           2:0]       acq_ncoh;
  logic     [           5:0]       acq_length;

  assign cmd_op     = op_e'(pwdata_i[3:0]);
  assign cmd_chan   = pwdata_i[13:8];
  assign cmd_enable = pwdata_i[16];
  assign stage_sig  = sig_e'(ch_sig_q[1:0]);
  assign stage_band = band_e'(ch_sig_q[3:2]);
  assign stage_coh  = coh_e'(ch_coh_q[2:0]);
  assign acq_coh    = acq_cfg_q[7:6];
  assign acq_ncoh   = acq_cfg_q[10:8];
  assign acq_length = {3'b000, acq_ncoh} << acq_coh;

  // A command presented to the engines this cycle is not yet in open_i,
  // loop_mode_i or the acquisition status, so it is forwarded here to check
  // a command written back to back against it.
  logic                         chan_valid;
  logic                         chan_open;
  logic                         chan_loop_mode;
  logic                         acq_busy;
  chan_cmd_t                    cmd_q;
  logic                         cmd_valid_q;
  logic                         acq_start_q;

  logic      [2**ChanWidth-1:0] open_any;
  logic      [2**ChanWidth-1:0] loop_mode_any;

  assign open_any      = (2 ** ChanWidth)'(open_i);
  assign loop_mode_any = (2 ** ChanWidth)'(loop_mode_i);

  always_comb begin
    chan_valid     = 32'(cmd_chan) < NumChannels;
    chan_open      = open_any[cmd_chan];
    chan_loop_mode = loop_mode_any[cmd_chan];
    if (cmd_valid_q && (cmd_q.chan == cmd_chan)) begin
      unique case (cmd_q.op)
        ChanOpen: begin
          chan_open      = 1'b1;
          chan_loop_mode = 1'b0;
        end
        ChanClose: begin
          chan_open      = 1'b0;
          chan_loop_mode = 1'b0;
        end
        ChanLoopsOn:  chan_loop_mode = 1'b1;
        ChanLoopsOff: chan_loop_mode = 1'b0;
        default:      ;
      endcase
    end
    acq_busy = acq_status_i.busy || acq_status_i.capturing || acq_start_q;
  end

  // command check, first failing rule in code order
  cmd_err_e cmd_check;

  always_comb begin
    logic is_chan_op;
    logic opcode_bad;
    logic closed_bad;
    logic loop_bad;
    logic build_bad;
    logic busy_bad;
    logic argument_bad;

    is_chan_op = cmd_op inside {OpOpen, OpClose, OpSteer, OpLoops};
    opcode_bad = (cmd_op == OpNop) || (pwdata_i[3:0] > 4'd7);
    closed_bad = (cmd_op inside {OpSteer, OpLoops}) && !chan_open;
    loop_bad = (cmd_op == OpSteer) && chan_loop_mode;

    build_bad = 1'b0;
    busy_bad = 1'b0;
    argument_bad = 1'b0;
    unique case (cmd_op)
      OpOpen: begin
        build_bad = ((stage_sig == SigL2c) && !EnableL2c) || ((stage_sig == SigL5) && !EnableL5);
        argument_bad = (ch_sig_q[1:0] > 2'd2) || (ch_sig_q[3:2] > 2'd2) ||
                       (ch_half_spacing_q < HalfSpacingMin) || (ch_half_spacing_q > HalfSpacingMax);
      end
      OpSteer: begin
        argument_bad = (ch_coh_q[3] && !coh_legal(ch_coh_q[2:0])) ||
            (ch_coh_q[9] && 32'(ch_coh_q[8:4]) >= SecPeriod);
      end
      OpLoops: begin
        build_bad = !EnableLoops;
      end
      OpAcq: begin
        build_bad = !EnableAcq;
        busy_bad = acq_busy;
        argument_bad = (acq_cfg_q[1:0] > 2'd2) || (acq_dopp_count_q == '0) ||
                       (acq_length > 6'd4) || (!acq_cfg_q[11] && !acq_status_i.snapshot_valid);
      end
      OpAcqAbort: begin
        build_bad = !EnableAcq;
      end
      default: ;
    endcase

    if (opcode_bad) begin
      cmd_check = ErrOpcode;
    end else if (is_chan_op && !chan_valid) begin
      cmd_check = ErrChannel;
    end else if (closed_bad) begin
      cmd_check = ErrClosed;
    end else if (loop_bad) begin
      cmd_check = ErrLoopMode;
    end else if (build_bad) begin
      cmd_check = ErrBuild;
    end else if (busy_bad) begin
      cmd_check = ErrBusy;
    end else if (argument_bad) begin
      cmd_check = ErrArgument;
    end else begin
      cmd_check = ErrNone;
    end
  end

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
                  6'b000000,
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
    end
  end

  // commands, presented in the cycle after the access
  logic      loop_cfg_valid_q;
  chan_t     loop_cfg_chan_q;
  loop_cfg_t loop_cfg_q;
  logic      tic_cmd_q;
  logic      tic_enable_q;
  tic_cfg_t  tic_cfg_q;
  logic      acq_abort_q;
  acq_cfg_t  acq_cfg_out_q;
  chan_cmd_t cmd_d;

  always_comb begin
    cmd_d                   = '0;
    cmd_d.chan              = cmd_chan;
    cmd_d.cfg.enable        = (cmd_op == OpOpen);
    cmd_d.cfg.sig           = stage_sig;
    cmd_d.cfg.band          = stage_band;
    cmd_d.cfg.rec_en        = ch_sig_q[4];
    cmd_d.cfg.code0         = ch_code0_q;
    cmd_d.cfg.code1         = ch_code1_q;
    cmd_d.cfg.code2         = ch_code2_q;
    cmd_d.cfg.code_len      = ch_code_len_q;
    cmd_d.cfg.short_len     = ch_short_len_q;
    cmd_d.cfg.nh_data       = ch_nh_data_q;
    cmd_d.cfg.nh_pilot      = ch_nh_pilot_q;
    cmd_d.cfg.half_spacing  = ch_half_spacing_q;
    cmd_d.update.valid      = (cmd_op == OpSteer);
    cmd_d.update.from_loop  = 1'b0;
    cmd_d.update.carr_fcw   = ch_carr_fcw_q;
    cmd_d.update.code_fcw   = ch_code_fcw_q;
    cmd_d.update.slew_chips = ch_slew_chips_q;
    cmd_d.update.slew_frac  = ch_slew_frac_q;
    cmd_d.update.coh_valid  = ch_coh_q[3];
    cmd_d.update.coh        = stage_coh;
    cmd_d.update.sec_phase  = ch_coh_q[8:4];
    cmd_d.update.sec_valid  = ch_coh_q[9];
    unique case (cmd_op)
      OpOpen:  cmd_d.op = ChanOpen;
      OpClose: cmd_d.op = ChanClose;
      OpSteer: cmd_d.op = ChanSteer;
      OpLoops: cmd_d.op = cmd_enable ? ChanLoopsOn : ChanLoopsOff;
      default: cmd_d.op = ChanNop;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q      <= 1'b0;
      cmd_q            <= '0;
      loop_cfg_valid_q <= 1'b0;
      loop_cfg_chan_q  <= '0;
      loop_cfg_q       <= '0;
      tic_cmd_q        <= 1'b0;
      tic_enable_q     <= 1'b0;
      tic_cfg_q        <= '0;
      acq_start_q      <= 1'b0;
      acq_abort_q      <= 1'b0;
      acq_cfg_out_q    <= '0;
    end else begin
      cmd_valid_q      <= 1'b0;
      loop_cfg_valid_q <= 1'b0;
      tic_cmd_q        <= 1'b0;
      acq_start_q      <= 1'b0;
      acq_abort_q      <= 1'b0;
      if (cmd_accept) begin
        unique case (cmd_op)
          OpOpen, OpClose, OpSteer: begin
            cmd_valid_q <= 1'b1;
            cmd_q       <= cmd_d;
          end
          OpLoops: begin
            cmd_valid_q      <= 1'b1;
            cmd_q            <= cmd_d;
            loop_cfg_valid_q <= 1'b1;
            loop_cfg_chan_q  <= cmd_chan;
            loop_cfg_q.ctrl  <= {loop_ctrl_q[31:1], cmd_enable};
            loop_cfg_q.coef  <= loop_coef_q;
          end
          OpTic: begin
            tic_cmd_q                 <= 1'b1;
            tic_enable_q              <= cmd_enable;
            tic_cfg_q.period          <= tic_period_q;
            tic_cfg_q.start           <= tic_start_q;
            tic_cfg_q.pps_offset      <= pps_offset_q;
            tic_cfg_q.pps_offset_frac <= pps_offset_frac_q;
            tic_cfg_q.pps_width       <= pps_width_q;
            tic_cfg_q.pps_tics        <= pps_tics_q;
          end
          OpAcq: begin
            acq_start_q              <= 1'b1;
            acq_cfg_out_q.band       <= band_e'(acq_cfg_q[1:0]);
            acq_cfg_out_q.shift      <= acq_cfg_q[5:2];
            acq_cfg_out_q.coh        <= acq_cfg_q[7:6];
            acq_cfg_out_q.ncoh       <= acq_cfg_q[10:8];
            acq_cfg_out_q.capture    <= acq_cfg_q[11];
            acq_cfg_out_q.g2_init    <= acq_g2_q;
            acq_cfg_out_q.dopp_start <= acq_dopp_start_q;
            acq_cfg_out_q.dopp_step  <= acq_dopp_step_q;
            acq_cfg_out_q.dopp_count <= acq_dopp_count_q;
          end
          OpAcqAbort: begin
            acq_abort_q <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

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
  assign cmd_valid_o      = cmd_valid_q;
  assign cmd_o            = cmd_q;
  assign loop_cfg_valid_o = loop_cfg_valid_q;
  assign loop_cfg_chan_o  = loop_cfg_chan_q;
  assign loop_cfg_o       = loop_cfg_q;
  assign tic_cmd_o        = tic_cmd_q;
  assign tic_enable_o     = tic_enable_q;
  assign tic_cfg_o        = tic_cfg_q;
  assign acq_start_o      = acq_start_q;
  assign acq_abort_o      = acq_abort_q;
  assign acq_cfg_o        = acq_cfg_out_q;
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
  `CPH_ASSERT(CmdOnePulse, cmd_valid_o |=> !cmd_valid_o || $past(cmd_accept))
  `CPH_ASSERT(CmdChannelInRange, cmd_valid_o |-> (32'(cmd_o.chan) < NumChannels))
  `CPH_ASSERT(LoopCfgWithCmd, loop_cfg_valid_o |-> cmd_valid_o)
  `CPH_ASSERT(AcqStartBuilt, acq_start_o |-> EnableAcq)
  `CPH_ASSERT(LoopsBuilt, loop_cfg_valid_o |-> EnableLoops)
  `CPH_ASSERT_KNOWN(ReadyKnown, pready_o)

endmodule
