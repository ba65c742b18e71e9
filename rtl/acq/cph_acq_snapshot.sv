`include "cph_assert.svh"

module cph_acq_snapshot #(
    parameter int unsigned AddrWidth = 12,
    parameter int unsigned BankDepth = 2048
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [         31:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [         31:0] rdata_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);

  logic [AddrWidth-1:0] addr;
  logic bank;
  logic bank_q;
  logic [Banks-1:0][31:0] rdata;

  assign addr = we_i ? waddr_i : raddr_i;
  assign bank = addr[BankAddrWidth];

  for (genvar index = 0; index < Banks; index++) begin : gen_bank
    cph_ram_sp #(
        .Width(32),
        .Depth(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   ((we_i || re_i) && bank == 1'(index)),
        .we_i   (we_i),
        .addr_i (addr[BankAddrWidth-1:0]),
        .wdata_i(wdata_i),
        .rdata_o(rdata[index])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
    end else if (re_i) begin
      bank_q <= bank;
    end
  end

  assign rdata_o = rdata[bank_q];

  `CPH_ASSERT(ReadNotWrite, !(we_i && re_i))
  `CPH_ASSERT(AddrInBanks, (we_i || re_i) |-> {1'b0, addr} < (AddrWidth + 1)'(Banks * BankDepth))

endmodule
