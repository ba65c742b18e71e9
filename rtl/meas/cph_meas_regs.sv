`include "cph_assert.svh"

module cph_meas_regs
  import cph_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  reg_req_t        reg_i,
    output logic     [31:0] reg_rdata_o,
    output tic_cfg_t        cfg_o,
    input  logic     [31:0] tic_count_i,
    input  logic     [31:0] tic_skipped_i,
    input  logic     [31:0] mark_count_i,
    input  logic     [31:0] mark_lost_i
);

  tic_cfg_t cfg_q;

  // staged settings, taken by the scheduler on a TIC command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (reg_i.write) begin
      unique case (reg_i.addr)
        reg_word(RegTicPeriod):     cfg_q.period <= reg_i.wdata;
        reg_word(RegTicStartLo):    cfg_q.start[31:0] <= reg_i.wdata;
        reg_word(RegTicStartHi):    cfg_q.start[63:32] <= reg_i.wdata;
        reg_word(RegPpsOffset):     cfg_q.pps_offset <= reg_i.wdata;
        reg_word(RegPpsOffsetFrac): cfg_q.pps_offset_frac <= reg_i.wdata[15:0];
        reg_word(RegPpsWidth):      cfg_q.pps_width <= reg_i.wdata;
        reg_word(RegPpsTics):       cfg_q.pps_tics <= reg_i.wdata[15:0];
        default:                    ;
      endcase
    end
  end

  // read back
  logic [31:0] read_data;
  logic [31:0] rdata_q;

  always_comb begin
    read_data = '0;
    unique case (reg_i.addr)
      reg_word(RegTicPeriod):     read_data = cfg_q.period;
      reg_word(RegTicStartLo):    read_data = cfg_q.start[31:0];
      reg_word(RegTicStartHi):    read_data = cfg_q.start[63:32];
      reg_word(RegPpsOffset):     read_data = cfg_q.pps_offset;
      reg_word(RegPpsOffsetFrac): read_data[15:0] = cfg_q.pps_offset_frac;
      reg_word(RegPpsWidth):      read_data = cfg_q.pps_width;
      reg_word(RegPpsTics):       read_data[15:0] = cfg_q.pps_tics;
      reg_word(RegTicCount):      read_data = tic_count_i;
      reg_word(RegTicSkipped):    read_data = tic_skipped_i;
      reg_word(RegMarkCount):     read_data = mark_count_i;
      reg_word(RegMarkOverrun):   read_data = mark_lost_i;
      default:                    ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (reg_i.read) begin
      rdata_q <= read_data;
    end
  end

  assign reg_rdata_o = rdata_q;
  assign cfg_o       = cfg_q;

  `CPH_ASSERT(ReadOrWrite, !(reg_i.read && reg_i.write))

endmodule
