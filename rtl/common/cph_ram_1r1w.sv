module cph_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i
);

  // The platform has no two-port macro with timing views, so a large array is cut by width into
  // flop slices of at most 4,096 bits each. A read of the address written in the same cycle
  // returns the old data.
  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned SliceWidth = (Width * Depth <= FlopLimit) ? Width : FlopLimit / Depth;
  localparam int unsigned Slices = (Width + SliceWidth - 1) / SliceWidth;

  logic [Slices*SliceWidth-1:0] wide_wdata;
  // the padding of the last slice is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Slices*SliceWidth-1:0] wide_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wide_wdata = (Slices * SliceWidth)'(wdata_i);

  for (genvar s = 0; s < Slices; s++) begin : g_slice
    logic [SliceWidth-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wide_wdata[s*SliceWidth+:SliceWidth];
      end
      if (re_i) begin
        wide_rdata[s*SliceWidth+:SliceWidth] <= mem_q[raddr_i];
      end
    end
  end

  assign rdata_o = Width'(wide_rdata);

endmodule
