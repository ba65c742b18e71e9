`include "cph_assert.svh"

module cph_acq_bank #(
    parameter int unsigned Correlators = 256,
    parameter int unsigned AccWidth = 20,
    parameter int unsigned XWidth = 6
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic                       first_i,
    input  logic                       load_i,
    input  logic signed [  XWidth-1:0] x_i_i,
    input  logic signed [  XWidth-1:0] x_q_i,
    input  logic                       chip_i,
    input  logic                       fill_i,
    input  logic                       fill_chip_i,
    input  logic                       dump_i,
    input  logic                       shift_i,
    output logic signed [AccWidth-1:0] out_i_o,
    output logic signed [AccWidth-1:0] out_q_o
);

  logic [Correlators:0] line;
  logic [Correlators:0] shadow;
  logic signed [Correlators:0][AccWidth-1:0] chain_i;
  logic signed [Correlators:0][AccWidth-1:0] chain_q;
  logic signed [XWidth-1:0] x_i_neg;
  logic signed [XWidth-1:0] x_q_neg;
  logic unused_tail;

  // the wiped sample is at most 24 in magnitude, so the negation cannot overflow
  assign x_i_neg = -x_i_i;
  assign x_q_neg = -x_q_i;

  assign line[0] = chip_i;
  assign shadow[0] = fill_chip_i;
  assign chain_i[Correlators] = '0;
  assign chain_q[Correlators] = '0;

  for (genvar index = 0; index < Correlators; index++) begin : gen_cell
    cph_acq_cell #(
        .AccWidth(AccWidth),
        .XWidth  (XWidth)
    ) u_cell (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_i),
        .first_i  (first_i),
        .load_i   (load_i),
        .x_i_i    (x_i_i),
        .x_q_i    (x_q_i),
        .x_i_neg_i(x_i_neg),
        .x_q_neg_i(x_q_neg),
        .line_i   (line[index]),
        .line_o   (line[index+1]),
        .fill_i   (fill_i),
        .shadow_i (shadow[index]),
        .shadow_o (shadow[index+1]),
        .dump_i   (dump_i),
        .shift_i  (shift_i),
        .chain_i_i(chain_i[index+1]),
        .chain_q_i(chain_q[index+1]),
        .chain_i_o(chain_i[index]),
        .chain_q_o(chain_q[index])
    );
  end

  assign unused_tail = line[Correlators] ^ shadow[Correlators];
  assign out_i_o = chain_i[0];
  assign out_q_o = chain_q[0];

  `CPH_ASSERT(DumpNotShift, !(dump_i && shift_i))
  `CPH_ASSERT(LoadWithValid, load_i |-> valid_i)
  `CPH_ASSERT(FillNotLoad, !(fill_i && load_i))

endmodule
