module cph_ram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

`ifdef CPH_ASAP7_MACROS
  localparam int unsigned FlopLimit = 4096;

  if (Width * Depth > FlopLimit) begin : g_macro
    // tiles of the platform macros that have timing views, picked by depth
    localparam int unsigned TileDepth = (Depth <= 128) ? 128 : (Depth <= 256) ? 256 : 2048;
    localparam int unsigned TileWidth = (Depth <= 128) ? 64 : (Depth <= 256) ? 256 : 39;
    localparam int unsigned TileAddr = $clog2(TileDepth);
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic [Columns*TileWidth-1:0] wide_wdata;
    logic [Rows-1:0][Columns*TileWidth-1:0] wide_rdata;
    logic [TileAddr-1:0] tile_addr;
    logic [RowBits-1:0] row;
    logic [RowBits-1:0] row_q;

    assign wide_wdata = (Columns * TileWidth)'(wdata_i);
    assign tile_addr  = TileAddr'(addr_i);
    if (Rows > 1) begin : g_rows
      assign row = RowBits'(addr_i >> TileAddr);
    end else begin : g_one_row
      assign row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_col
        if (TileDepth == 128) begin : g_128
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (en_i && row == RowBits'(r)),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wide_wdata[c*TileWidth+:TileWidth]),
              .rd_out (wide_rdata[r][c*TileWidth+:TileWidth])
          );
        end else if (TileDepth == 256) begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (en_i && row == RowBits'(r)),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wide_wdata[c*TileWidth+:TileWidth]),
              .rd_out (wide_rdata[r][c*TileWidth+:TileWidth])
          );
        end else begin : g_2048
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (en_i && row == RowBits'(r)),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wide_wdata[c*TileWidth+:TileWidth]),
              .rd_out (wide_rdata[r][c*TileWidth+:TileWidth])
          );
        end
      end
    end

    assign rdata_o = Width'(wide_rdata[row_q]);
  end else begin : g_flops
    // behavioral model, one-cycle read, no reset of contents
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end
`else

  // behavioral model, one-cycle read, no reset of contents
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`endif

endmodule
