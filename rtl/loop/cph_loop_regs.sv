`include "cph_assert.svh"

module cph_loop_regs
  import cph_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  reg_req_t         reg_i,
    output logic      [31:0] reg_rdata_o,
    input  logic             enable_i,
    output loop_cfg_t        cfg_o
);

  localparam reg_addr_t CoefFirst = reg_word(RegLoopCoef0);
  localparam reg_addr_t CoefLast = CoefFirst + reg_addr_t'(LoopCoefs - 1);

  logic [                 31:0]       ctrl_q;
  logic [        LoopCoefs-1:0][31:0] coef_q;
  logic                               coef_hit;
  logic [$clog2(LoopCoefs)-1:0]       coef_index;

  assign coef_hit   = (reg_i.addr >= CoefFirst) && (reg_i.addr <= CoefLast);
  assign coef_index = $clog2(LoopCoefs)'(reg_i.addr - CoefFirst);

  // staged settings, taken into the channel's state on a LOOPS command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      coef_q <= '0;
    end else if (reg_i.write) begin
      if (reg_i.addr == reg_word(RegLoopCtrl)) begin
        ctrl_q <= reg_i.wdata;
      end
      if (coef_hit) begin
        coef_q[coef_index] <= reg_i.wdata;
      end
    end
  end

  // read back
  logic [31:0] read_data;
  logic [31:0] rdata_q;

  always_comb begin
    read_data = '0;
    if (reg_i.addr == reg_word(RegLoopCtrl)) begin
      read_data = ctrl_q;
    end
    if (coef_hit) begin
      read_data = coef_q[coef_index];
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_i.read) begin
      rdata_q <= read_data;
    end
  end

  assign reg_rdata_o = rdata_q;
  assign cfg_o.ctrl  = {ctrl_q[31:1], enable_i};
  assign cfg_o.coef  = coef_q;

  `CPH_ASSERT(ReadOrWrite, !(reg_i.read && reg_i.write))

endmodule
