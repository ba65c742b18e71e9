module cph_acq_cell #(
    parameter int unsigned AccWidth = 20,
    parameter int unsigned XWidth   = 6
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic                       first_i,
    input  logic                       load_i,
    input  logic signed [  XWidth-1:0] x_i_i,
    input  logic signed [  XWidth-1:0] x_q_i,
    input  logic signed [  XWidth-1:0] x_i_neg_i,
    input  logic signed [  XWidth-1:0] x_q_neg_i,
    input  logic                       line_i,
    output logic                       line_o,
    input  logic                       fill_i,
    input  logic                       shadow_i,
    output logic                       shadow_o,
    input  logic                       dump_i,
    input  logic                       shift_i,
    input  logic signed [AccWidth-1:0] chain_i_i,
    input  logic signed [AccWidth-1:0] chain_q_i,
    output logic signed [AccWidth-1:0] chain_i_o,
    output logic signed [AccWidth-1:0] chain_q_o
);

  logic live_q;
  logic shadow_q;
  logic replica;
  logic signed [AccWidth-1:0] acc_i_q;
  logic signed [AccWidth-1:0] acc_q_q;
  logic signed [AccWidth-1:0] dump_i_q;
  logic signed [AccWidth-1:0] dump_q_q;
  logic signed [AccWidth-1:0] base_i;
  logic signed [AccWidth-1:0] base_q;
  logic signed [XWidth-1:0] addend_i;
  logic signed [XWidth-1:0] addend_q;

  // code bit 1 is a -1 chip
  assign replica  = load_i ? shadow_q : live_q;
  assign addend_i = replica ? x_i_neg_i : x_i_i;
  assign addend_q = replica ? x_q_neg_i : x_q_i;
  assign base_i   = first_i ? '0 : acc_i_q;
  assign base_q   = first_i ? '0 : acc_q_q;

  // replica delay line and its prefill shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= 1'b0;
      shadow_q <= 1'b0;
    end else begin
      if (valid_i) begin
        live_q <= line_i;
      end
      if (fill_i) begin
        shadow_q <= shadow_i;
      end
    end
  end

  // coherent sums and dump chain, left without reset because the sequencer tracks their validity
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      acc_i_q <= base_i + AccWidth'(addend_i);
      acc_q_q <= base_q + AccWidth'(addend_q);
    end
    if (dump_i) begin
      dump_i_q <= acc_i_q;
      dump_q_q <= acc_q_q;
    end else if (shift_i) begin
      dump_i_q <= chain_i_i;
      dump_q_q <= chain_q_i;
    end
  end

  assign line_o = replica;
  assign shadow_o = shadow_q;
  assign chain_i_o = dump_i_q;
  assign chain_q_o = dump_q_q;

endmodule
