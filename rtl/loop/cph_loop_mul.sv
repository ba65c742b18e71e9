`include "cph_assert.svh"

module cph_loop_mul #(
    parameter int unsigned TagWidth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic signed [        15:0] a_i,
    input  logic signed [        15:0] b_i,
    input  logic        [         5:0] shift_i,
    input  logic        [TagWidth-1:0] tag_i,
    output logic                       valid_o,
    output logic signed [        31:0] product_o,
    output logic        [TagWidth-1:0] tag_o
);

  logic [1:0] valid_q;
  logic [1:0][TagWidth-1:0] tag_q;
  logic [5:0] shift_q;

  logic signed [31:0] full_q;
  logic signed [32:0] rounded;
  logic signed [32:0] half;
  logic signed [31:0] product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
      shift_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
      tag_q   <= {tag_q[0], tag_i};
      // a product of two 16-bit operands rounds to zero at any shift from 32 on
      shift_q <= (shift_i > 6'd32) ? 6'd32 : shift_i;
    end
  end

  // operands arrive from flops, so the product is the first stage
  always_ff @(posedge clk_i) begin
    full_q    <= a_i * b_i;
    product_q <= 32'(rounded >>> shift_q);
  end

  assign half = (shift_q == 6'd0) ? 33'sd0 : (33'sd1 <<< (shift_q - 6'd1));
  assign rounded = 33'(full_q) + half;

  assign valid_o = valid_q[1];
  assign tag_o = tag_q[1];
  assign product_o = product_q;

  `CPH_ASSERT_KNOWN(MulValidKnown, valid_o)

endmodule
