`include "cph_assert.svh"

module cph_acq_noncoh #(
    parameter int unsigned Correlators = 256,
    parameter int unsigned CellWidth   = 32
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           valid_i,
    input  logic [$clog2(Correlators)-1:0] index_i,
    input  logic                           first_i,
    input  logic                           last_i,
    input  logic [          CellWidth-1:0] mag_i,
    output logic                           valid_o,
    output logic [$clog2(Correlators)-1:0] index_o,
    output logic [          CellWidth-1:0] value_o
);

  localparam int unsigned IndexWidth = $clog2(Correlators);

  logic read_valid_q;
  logic read_first_q;
  logic read_last_q;
  logic [IndexWidth-1:0] read_index_q;
  logic [CellWidth-1:0] read_mag_q;
  logic hold_valid_q;
  logic hold_last_q;
  logic [IndexWidth-1:0] hold_index_q;
  logic [CellWidth-1:0] hold_mag_q;
  logic sum_valid_q;
  logic sum_last_q;
  logic [IndexWidth-1:0] sum_index_q;
  logic [CellWidth-1:0] old_q;
  logic [CellWidth-1:0] sum_q;
  logic sum_carry_q;
  logic [CellWidth-1:0] rdata;
  logic ram_en;
  logic ram_we;
  logic [IndexWidth-1:0] ram_addr;

  // cells arrive at most every other cycle, so reads fall on the arrival
  // cycle and write-backs three cycles later never meet on the one port
  assign ram_we   = sum_valid_q && !sum_last_q;
  assign ram_en   = (valid_i && !first_i) || ram_we;
  assign ram_addr = ram_we ? sum_index_q : index_i;

  cph_ram_sp #(
      .Width(CellWidth),
      .Depth(Correlators)
  ) u_cells (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(sum_q),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      hold_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= valid_i && !flush_i;
      hold_valid_q <= read_valid_q && !flush_i;
      sum_valid_q  <= hold_valid_q && !flush_i;
    end
  end

  // read-modify-write
  always_ff @(posedge clk_i) begin
    read_index_q <= index_i;
    read_first_q <= first_i;
    read_last_q <= last_i;
    read_mag_q <= mag_i;

    old_q <= read_first_q ? '0 : rdata;
    hold_index_q <= read_index_q;
    hold_last_q <= read_last_q;
    hold_mag_q <= read_mag_q;

    {sum_carry_q, sum_q} <= {1'b0, old_q} + {1'b0, hold_mag_q};
    sum_index_q <= hold_index_q;
    sum_last_q <= hold_last_q;
  end

  assign valid_o = sum_valid_q && sum_last_q;
  assign index_o = sum_index_q;
  assign value_o = sum_q;

  `CPH_ASSERT(PortFree, !(valid_i && !first_i && ram_we))
  `CPH_ASSERT(ArrivalSpacing, read_valid_q |-> !valid_i)
  `CPH_ASSERT(ReadFollowsArrival, read_valid_q |-> $past(valid_i))
  `CPH_ASSERT(NoCellOverflow, sum_valid_q |-> !sum_carry_q)

endmodule
