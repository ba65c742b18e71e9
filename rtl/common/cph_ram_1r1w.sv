`include "cph_assert.svh"

module cph_ram_1r1w #(
    parameter int unsigned Width      = 32,
    parameter int unsigned Depth      = 64,
    parameter bit          WriteFirst = 1'b0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i
);

  // A read returns the word held before any write of the same cycle, or with WriteFirst the word
  // written. rdata_o keeps the last read word while re_i is low. Contents are not reset, and
  // rst_ni only disables the checks.
  logic [Width-1:0] array_rdata;

`ifdef CPH_ASAP7_MACROS
  // register file tiles, the shallowest that holds the depth, stacked in rows past 128 words
  localparam int unsigned TileDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int unsigned TileWidth = (Depth <= 32) ? 46 : 64;
  localparam int unsigned TileAddr = $clog2(TileDepth);
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;

  logic [Columns*TileWidth-1:0] wide_wdata;
  // the padding of the last column is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Rows-1:0][Columns*TileWidth-1:0] wide_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TileAddr-1:0] tile_raddr;
  logic [TileAddr-1:0] tile_waddr;
  logic [RowBits-1:0] read_row;
  logic [RowBits-1:0] write_row;
  logic [RowBits-1:0] read_row_q;

  assign wide_wdata = (Columns * TileWidth)'(wdata_i);
  assign tile_raddr = TileAddr'(raddr_i);
  assign tile_waddr = TileAddr'(waddr_i);

  if (Rows > 1) begin : g_rows
    assign read_row  = RowBits'(raddr_i >> TileAddr);
    assign write_row = RowBits'(waddr_i >> TileAddr);

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end
  end else begin : g_one_row
    assign read_row   = '0;
    assign write_row  = '0;
    assign read_row_q = '0;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic read_en;
    logic write_en;

    assign read_en  = re_i && read_row == RowBits'(r);
    assign write_en = we_i && write_row == RowBits'(r);

    for (genvar c = 0; c < Columns; c++) begin : g_col
      if (TileDepth == 32) begin : g_32
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (read_en),
            .raddr_in (tile_raddr),
            .rdata_out(wide_rdata[r][c*TileWidth+:TileWidth]),
            .wclk     (clk_i),
            .wen_in   (write_en),
            .waddr_in (tile_waddr),
            .wdata_in (wide_wdata[c*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end else if (TileDepth == 64) begin : g_64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (read_en),
            .raddr_in (tile_raddr),
            .rdata_out(wide_rdata[r][c*TileWidth+:TileWidth]),
            .wclk     (clk_i),
            .wen_in   (write_en),
            .waddr_in (tile_waddr),
            .wdata_in (wide_wdata[c*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end else begin : g_128
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (read_en),
            .raddr_in (tile_raddr),
            .rdata_out(wide_rdata[r][c*TileWidth+:TileWidth]),
            .wclk     (clk_i),
            .wen_in   (write_en),
            .waddr_in (tile_waddr),
            .wdata_in (wide_wdata[c*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end
    end
  end

  assign array_rdata = Width'(wide_rdata[read_row_q]);
`else

  // behavioral model
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      array_rdata <= mem_q[raddr_i];
    end
  end

`endif

  // write-first forwarding around the array
  if (WriteFirst) begin : g_forward
    logic             forward_q;
    logic [Width-1:0] forward_data_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        forward_q <= we_i && waddr_i == raddr_i;
      end
      if (re_i && we_i && waddr_i == raddr_i) begin
        forward_data_q <= wdata_i;
      end
    end

    assign rdata_o = forward_q ? forward_data_q : array_rdata;
  end else begin : g_no_forward
    assign rdata_o = array_rdata;
  end

`ifndef SYNTHESIS
  // reference of the read rule, which compares only words written since reset
  logic [Width-1:0] expect_mem       [Depth];
  logic [Depth-1:0] expect_written_q;
  logic [Width-1:0] expect_rdata_q;
  logic             expect_known_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_written_q <= '0;
      expect_known_q   <= 1'b0;
    end else begin
      if (we_i) begin
        expect_mem[waddr_i]       <= wdata_i;
        expect_written_q[waddr_i] <= 1'b1;
      end
      if (re_i && WriteFirst && we_i && waddr_i == raddr_i) begin
        expect_rdata_q <= wdata_i;
        expect_known_q <= 1'b1;
      end else if (re_i) begin
        expect_rdata_q <= expect_mem[raddr_i];
        expect_known_q <= expect_written_q[raddr_i];
      end
    end
  end
`endif

  `CPH_ASSERT_KNOWN(read_enable_known, re_i)
  `CPH_ASSERT_KNOWN(write_enable_known, we_i)
  `CPH_ASSERT(read_in_range, re_i |-> 32'(raddr_i) < Depth)
  `CPH_ASSERT(write_in_range, we_i |-> 32'(waddr_i) < Depth)
  // every read, also one in the cycle of a write of its address, follows the rule above
  `CPH_ASSERT(read_rule, expect_known_q |-> rdata_o == expect_rdata_q)
  `CPH_COVER(read_during_write, re_i && we_i && raddr_i == waddr_i)

endmodule
