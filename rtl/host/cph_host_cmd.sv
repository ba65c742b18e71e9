`include "cph_assert.svh"

module cph_host_cmd
  import cph_pkg::*;
#(
    parameter int unsigned NumEngines = MaxEngines,
    parameter bit EnableL2c = 1'b1,
    parameter bit EnableL5 = 1'b1,
    parameter bit EnableAcq = 1'b1,
    parameter bit EnableLoops = 1'b1,
    localparam int unsigned NumChannels = NumEngines * NumSlots
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     [3:0] op_i,
    input  chan_t          chan_i,
    input  logic           enable_i,
    input  logic           accept_i,
    output cmd_err_e       check_o,

    input logic     [          4:0]       ch_sig_i,
    input logic     [         26:0]       ch_code0_i,
    input logic     [         26:0]       ch_code1_i,
    input logic     [         12:0]       ch_code2_i,
    input chip_t                          ch_code_len_i,
    input chip_t                          ch_short_len_i,
    input logic     [SecPeriod-1:0]       ch_nh_data_i,
    input logic     [SecPeriod-1:0]       ch_nh_pilot_i,
    input logic     [         31:0]       ch_half_spacing_i,
    input logic     [         31:0]       ch_carr_fcw_i,
    input logic     [         31:0]       ch_code_fcw_i,
    input logic     [         31:0]       ch_slew_chips_i,
    input logic     [         31:0]       ch_slew_frac_i,
    input logic     [          9:0]       ch_coh_i,
    input logic     [         31:1]       loop_ctrl_i,
    input logic     [LoopCoefs-1:0][31:0] loop_coef_i,
    input logic     [         31:0]       tic_period_i,
    input rx_time_t                       tic_start_i,
    input logic     [         31:0]       pps_offset_i,
    input logic     [         15:0]       pps_offset_frac_i,
    input logic     [         31:0]       pps_width_i,
    input logic     [         15:0]       pps_tics_i,
    input logic     [         11:0]       acq_cfg_i,
    input logic     [          9:0]       acq_g2_i,
    input logic     [         31:0]       acq_dopp_start_i,
    input logic     [         31:0]       acq_dopp_step_i,
    input logic     [          6:0]       acq_dopp_count_i,

    input  logic      [NumChannels-1:0] open_i,
    input  logic      [NumChannels-1:0] loop_mode_i,
    input  logic                        acq_busy_i,
    input  logic                        snapshot_valid_i,
    output logic                        cmd_valid_o,
    output chan_cmd_t                   cmd_o,
    output logic                        loop_cfg_valid_o,
    output chan_t                       loop_cfg_chan_o,
    output loop_cfg_t                   loop_cfg_o,
    output logic                        tic_cmd_o,
    output logic                        tic_enable_o,
    output tic_cfg_t                    tic_cfg_o,
    output logic                        acq_start_o,
    output logic                        acq_abort_o,
    output acq_cfg_t                    acq_cfg_o
);

  localparam logic [31:0] HalfSpacingMin = 32'h0CCC_CCCD;
  localparam logic [31:0] HalfSpacingMax = 32'h8000_0000;

  // command fields
  op_e         cmd_op;
  chan_t       cmd_chan;
  logic        cmd_enable;
  sig_e        stage_sig;
  band_e       stage_band;
  coh_e        stage_coh;
  logic  [1:0] acq_coh;
  logic  [2:0] acq_ncoh;
  logic  [5:0] acq_length;

  assign cmd_op     = op_e'(op_i);
  assign cmd_chan   = chan_i;
  assign cmd_enable = enable_i;
  assign stage_sig  = sig_e'(ch_sig_i[1:0]);
  assign stage_band = band_e'(ch_sig_i[3:2]);
  assign stage_coh  = coh_e'(ch_coh_i[2:0]);
  assign acq_coh    = acq_cfg_i[7:6];
  assign acq_ncoh   = acq_cfg_i[10:8];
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
    acq_busy = acq_busy_i || acq_start_q;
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
    opcode_bad = (cmd_op == OpNop) || (op_i > 4'd7);
    closed_bad = (cmd_op inside {OpSteer, OpLoops}) && !chan_open;
    loop_bad = (cmd_op == OpSteer) && chan_loop_mode;

    build_bad = 1'b0;
    busy_bad = 1'b0;
    argument_bad = 1'b0;
    unique case (cmd_op)
      OpOpen: begin
        build_bad = ((stage_sig == SigL2c) && !EnableL2c) || ((stage_sig == SigL5) && !EnableL5);
        argument_bad = (ch_sig_i[1:0] > 2'd2) || (ch_sig_i[3:2] > 2'd2) ||
                       (ch_half_spacing_i < HalfSpacingMin) || (ch_half_spacing_i > HalfSpacingMax);
      end
      OpSteer: begin
        argument_bad = (ch_coh_i[3] && !coh_legal(ch_coh_i[2:0])) ||
            (ch_coh_i[9] && 32'(ch_coh_i[8:4]) >= SecPeriod);
      end
      OpLoops: begin
        build_bad = !EnableLoops;
      end
      OpAcq: begin
        build_bad = !EnableAcq;
        busy_bad = acq_busy;
        argument_bad = (acq_cfg_i[1:0] > 2'd2) || (acq_dopp_count_i == '0) ||
                       (acq_length > 6'd4) || (!acq_cfg_i[11] && !snapshot_valid_i);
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
    cmd_d.cfg.rec_en        = ch_sig_i[4];
    cmd_d.cfg.code0         = ch_code0_i;
    cmd_d.cfg.code1         = ch_code1_i;
    cmd_d.cfg.code2         = ch_code2_i;
    cmd_d.cfg.code_len      = ch_code_len_i;
    cmd_d.cfg.short_len     = ch_short_len_i;
    cmd_d.cfg.nh_data       = ch_nh_data_i;
    cmd_d.cfg.nh_pilot      = ch_nh_pilot_i;
    cmd_d.cfg.half_spacing  = ch_half_spacing_i;
    cmd_d.update.valid      = (cmd_op == OpSteer);
    cmd_d.update.from_loop  = 1'b0;
    cmd_d.update.carr_fcw   = ch_carr_fcw_i;
    cmd_d.update.code_fcw   = ch_code_fcw_i;
    cmd_d.update.slew_chips = ch_slew_chips_i;
    cmd_d.update.slew_frac  = ch_slew_frac_i;
    cmd_d.update.coh_valid  = ch_coh_i[3];
    cmd_d.update.coh        = stage_coh;
    cmd_d.update.sec_phase  = ch_coh_i[8:4];
    cmd_d.update.sec_valid  = ch_coh_i[9];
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
      if (accept_i) begin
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
            loop_cfg_q.ctrl  <= {loop_ctrl_i, cmd_enable};
            loop_cfg_q.coef  <= loop_coef_i;
          end
          OpTic: begin
            tic_cmd_q                 <= 1'b1;
            tic_enable_q              <= cmd_enable;
            tic_cfg_q.period          <= tic_period_i;
            tic_cfg_q.start           <= tic_start_i;
            tic_cfg_q.pps_offset      <= pps_offset_i;
            tic_cfg_q.pps_offset_frac <= pps_offset_frac_i;
            tic_cfg_q.pps_width       <= pps_width_i;
            tic_cfg_q.pps_tics        <= pps_tics_i;
          end
          OpAcq: begin
            acq_start_q              <= 1'b1;
            acq_cfg_out_q.band       <= band_e'(acq_cfg_i[1:0]);
            acq_cfg_out_q.shift      <= acq_cfg_i[5:2];
            acq_cfg_out_q.coh        <= acq_cfg_i[7:6];
            acq_cfg_out_q.ncoh       <= acq_cfg_i[10:8];
            acq_cfg_out_q.capture    <= acq_cfg_i[11];
            acq_cfg_out_q.g2_init    <= acq_g2_i;
            acq_cfg_out_q.dopp_start <= acq_dopp_start_i;
            acq_cfg_out_q.dopp_step  <= acq_dopp_step_i;
            acq_cfg_out_q.dopp_count <= acq_dopp_count_i;
          end
          OpAcqAbort: begin
            acq_abort_q <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  assign check_o          = cmd_check;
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

  `CPH_ASSERT(CmdOnePulse, cmd_valid_o |=> !cmd_valid_o || $past(accept_i))
  `CPH_ASSERT(CmdChannelInRange, cmd_valid_o |-> (32'(cmd_o.chan) < NumChannels))
  `CPH_ASSERT(LoopCfgWithCmd, loop_cfg_valid_o |-> cmd_valid_o)
  `CPH_ASSERT(AcqStartBuilt, acq_start_o |-> EnableAcq)
  `CPH_ASSERT(LoopsBuilt, loop_cfg_valid_o |-> EnableLoops)

endmodule
