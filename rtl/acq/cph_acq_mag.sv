`include "cph_assert.svh"

module cph_acq_mag #(
    parameter int unsigned AccWidth   = 20,
    parameter int unsigned IndexWidth = 8,
    parameter int unsigned MagShift   = 6,
    parameter int unsigned CellWidth  = 32
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         valid_i,
    input  logic        [IndexWidth-1:0] index_i,
    input  logic                         first_i,
    input  logic                         last_i,
    input  logic signed [  AccWidth-1:0] in_i_i,
    input  logic signed [  AccWidth-1:0] in_q_i,
    output logic                         valid_o,
    output logic        [IndexWidth-1:0] index_o,
    output logic                         first_o,
    output logic                         last_o,
    output logic        [ CellWidth-1:0] mag_o
);

  localparam int unsigned Stages = 4;
  localparam int unsigned LowWidth = AccWidth / 2;
  localparam int unsigned HighWidth = AccWidth - LowWidth;
  localparam int unsigned SquareWidth = 2 * AccWidth;
  localparam int unsigned SumWidth = SquareWidth + 1;

  typedef struct packed {
    logic [IndexWidth-1:0] index;
    logic first;
    logic last;
  } tag_t;

  logic [Stages-1:0] valid_q;
  tag_t [Stages-1:0] tag_q;

  logic [AccWidth-1:0] abs_i_q;
  logic [AccWidth-1:0] abs_q_q;
  logic [AccWidth+HighWidth-1:0] high_i_q;
  logic [AccWidth+HighWidth-1:0] high_q_q;
  logic [AccWidth+LowWidth-1:0] low_i_q;
  logic [AccWidth+LowWidth-1:0] low_q_q;
  logic [SquareWidth-1:0] square_i_q;
  logic [SquareWidth-1:0] square_q_q;
  logic [SumWidth-1:0] sum_q;
  logic [SumWidth-1:0] scaled;

  // tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q <= flush_i ? '0 : {valid_q[Stages-2:0], valid_i};
      tag_q   <= {tag_q[Stages-2:0], tag_t'{index: index_i, first: first_i, last: last_i}};
    end
  end

  // each square is split into two partial products to keep one multiply per stage
  always_ff @(posedge clk_i) begin
    abs_i_q <= in_i_i[AccWidth-1] ? unsigned'(-in_i_i) : unsigned'(in_i_i);
    abs_q_q <= in_q_i[AccWidth-1] ? unsigned'(-in_q_i) : unsigned'(in_q_i);

    high_i_q <= abs_i_q * abs_i_q[AccWidth-1:LowWidth];
    high_q_q <= abs_q_q * abs_q_q[AccWidth-1:LowWidth];
    low_i_q <= abs_i_q * abs_i_q[LowWidth-1:0];
    low_q_q <= abs_q_q * abs_q_q[LowWidth-1:0];

    square_i_q <= (SquareWidth'(high_i_q) << LowWidth) + SquareWidth'(low_i_q);
    square_q_q <= (SquareWidth'(high_q_q) << LowWidth) + SquareWidth'(low_q_q);

    sum_q <= SumWidth'(square_i_q) + SumWidth'(square_q_q);
  end

  assign scaled  = sum_q >> MagShift;

  assign valid_o = valid_q[Stages-1];
  assign index_o = tag_q[Stages-1].index;
  assign first_o = tag_q[Stages-1].first;
  assign last_o  = tag_q[Stages-1].last;
  assign mag_o   = CellWidth'(scaled);

  // coherent sums stay below 2^19, so the scaled power fits the cell width
  `CPH_ASSERT(MagFits, valid_o |-> (scaled >> CellWidth) == '0)

endmodule
