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

    input logic        stage_write_i,
    input logic [15:0] stage_addr_i,
    input logic [31:0] stage_data_i,

    input  logic     [NumChannels-1:0] open_i,
    input  logic     [NumChannels-1:0] loop_mode_i,
    input  logic                       acq_busy_i,
    input  logic                       snapshot_valid_i,
    output logic                       cmd_valid_o,
    output chan_op_e                   cmd_op_o,
    output chan_t                      cmd_chan_o,
    output logic                       loop_cfg_valid_o,
    output chan_t                      loop_cfg_chan_o,
    output logic                       loop_enable_o,
    output logic                       tic_cmd_o,
    output logic                       tic_enable_o,
    output logic                       acq_start_o,
    output logic                       acq_abort_o
);

  localparam logic [31:0] HalfSpacingMin = 32'h0CCC_CCCD;
  localparam logic [31:0] HalfSpacingMax = 32'h8000_0000;

  // The staged settings live in the units, so the checks keep what they need of each write.
  logic [3:0] sig_band_q;
  logic       spacing_bad_q;
  logic       steer_bad_q;
  logic       acq_cfg_bad_q;
  logic       acq_capture_q;
  logic       dopp_zero_q;

  logic [1:0] stage_acq_coh;
  logic [2:0] stage_acq_ncoh;
  logic [5:0] stage_acq_length;

  assign stage_acq_coh    = stage_data_i[7:6];
  assign stage_acq_ncoh   = stage_data_i[10:8];
  assign stage_acq_length = {3'b000, stage_acq_ncoh} << stage_acq_coh;

  // reset values follow the settings, which reset to zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_band_q    <= '0;
      spacing_bad_q <= 1'b1;
      steer_bad_q   <= 1'b0;
      acq_cfg_bad_q <= 1'b0;
      acq_capture_q <= 1'b0;
      dopp_zero_q   <= 1'b1;
    end else if (stage_write_i) begin
      unique case (stage_addr_i)
        RegChSig: sig_band_q <= stage_data_i[3:0];
        RegChHalfSpacing: begin
          spacing_bad_q <= (stage_data_i < HalfSpacingMin) || (stage_data_i > HalfSpacingMax);
        end
        RegChCoh: begin
          steer_bad_q <= (stage_data_i[3] && !coh_legal(stage_data_i[2:0])) ||
              (stage_data_i[9] && 32'(stage_data_i[8:4]) >= SecPeriod);
        end
        RegAcqCfg: begin
          acq_cfg_bad_q <= (stage_data_i[1:0] > 2'd2) || (stage_acq_length > 6'd4);
          acq_capture_q <= stage_data_i[11];
        end
        RegAcqDoppCount: dopp_zero_q <= stage_data_i[6:0] == '0;
        default: ;
      endcase
    end
  end

  // command fields
  op_e   cmd_op;
  chan_t cmd_chan;
  logic  cmd_enable;
  sig_e  stage_sig;

  assign cmd_op     = op_e'(op_i);
  assign cmd_chan   = chan_i;
  assign cmd_enable = enable_i;
  assign stage_sig  = sig_e'(sig_band_q[1:0]);

  // A command presented to the engines this cycle is not yet in open_i,
  // loop_mode_i or the acquisition status, so it is forwarded here to check
  // a command written back to back against it.
  logic                        chan_valid;
  logic                        chan_open;
  logic                        chan_loop_mode;
  logic                        acq_busy;
  chan_op_e                    cmd_op_q;
  chan_t                       cmd_chan_q;
  logic                        cmd_valid_q;
  logic                        acq_start_q;

  logic     [2**ChanWidth-1:0] open_any;
  logic     [2**ChanWidth-1:0] loop_mode_any;

  assign open_any      = (2 ** ChanWidth)'(open_i);
  assign loop_mode_any = (2 ** ChanWidth)'(loop_mode_i);

  always_comb begin
    chan_valid     = 32'(cmd_chan) < NumChannels;
    chan_open      = open_any[cmd_chan];
    chan_loop_mode = loop_mode_any[cmd_chan];
    if (cmd_valid_q && (cmd_chan_q == cmd_chan)) begin
      unique case (cmd_op_q)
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
        argument_bad = (sig_band_q[1:0] > 2'd2) || (sig_band_q[3:2] > 2'd2) || spacing_bad_q;
      end
      OpSteer: begin
        argument_bad = steer_bad_q;
      end
      OpLoops: begin
        build_bad = !EnableLoops;
      end
      OpAcq: begin
        build_bad = !EnableAcq;
        busy_bad = acq_busy;
        argument_bad = acq_cfg_bad_q || dopp_zero_q || (!acq_capture_q && !snapshot_valid_i);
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
  logic     loop_cfg_valid_q;
  chan_t    loop_cfg_chan_q;
  logic     loop_enable_q;
  logic     tic_cmd_q;
  logic     tic_enable_q;
  logic     acq_abort_q;
  chan_op_e cmd_op_d;

  always_comb begin
    unique case (cmd_op)
      OpOpen:  cmd_op_d = ChanOpen;
      OpClose: cmd_op_d = ChanClose;
      OpSteer: cmd_op_d = ChanSteer;
      OpLoops: cmd_op_d = cmd_enable ? ChanLoopsOn : ChanLoopsOff;
      default: cmd_op_d = ChanNop;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q      <= 1'b0;
      cmd_op_q         <= ChanNop;
      cmd_chan_q       <= '0;
      loop_cfg_valid_q <= 1'b0;
      loop_cfg_chan_q  <= '0;
      loop_enable_q    <= 1'b0;
      tic_cmd_q        <= 1'b0;
      tic_enable_q     <= 1'b0;
      acq_start_q      <= 1'b0;
      acq_abort_q      <= 1'b0;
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
            cmd_op_q    <= cmd_op_d;
            cmd_chan_q  <= cmd_chan;
          end
          OpLoops: begin
            cmd_valid_q      <= 1'b1;
            cmd_op_q         <= cmd_op_d;
            cmd_chan_q       <= cmd_chan;
            loop_cfg_valid_q <= 1'b1;
            loop_cfg_chan_q  <= cmd_chan;
            loop_enable_q    <= cmd_enable;
          end
          OpTic: begin
            tic_cmd_q    <= 1'b1;
            tic_enable_q <= cmd_enable;
          end
          OpAcq: begin
            acq_start_q <= 1'b1;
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
  assign cmd_op_o         = cmd_op_q;
  assign cmd_chan_o       = cmd_chan_q;
  assign loop_cfg_valid_o = loop_cfg_valid_q;
  assign loop_cfg_chan_o  = loop_cfg_chan_q;
  assign loop_enable_o    = loop_enable_q;
  assign tic_cmd_o        = tic_cmd_q;
  assign tic_enable_o     = tic_enable_q;
  assign acq_start_o      = acq_start_q;
  assign acq_abort_o      = acq_abort_q;

  `CPH_ASSERT(CmdOnePulse, cmd_valid_o |=> !cmd_valid_o || $past(accept_i))
  `CPH_ASSERT(CmdChannelInRange, cmd_valid_o |-> (32'(cmd_chan_o) < NumChannels))
  `CPH_ASSERT(LoopCfgWithCmd, loop_cfg_valid_o |-> cmd_valid_o)
  `CPH_ASSERT(AcqStartBuilt, acq_start_o |-> EnableAcq)
  `CPH_ASSERT(LoopsBuilt, loop_cfg_valid_o |-> EnableLoops)
  `CPH_ASSERT(NoStageWriteWithCmd, cmd_valid_o || tic_cmd_o || acq_start_o |-> !stage_write_i)

endmodule
