`include "cph_assert.svh"

module cph_loop_cordic (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic signed [15:0] x_i,
    input  logic signed [15:0] y_i,
    output logic               busy_o,
    output logic               done_o,
    output logic        [15:0] angle_o,
    output logic        [17:0] magnitude_o
);

  localparam int unsigned Iterations = 16;
  localparam int unsigned Width = 22;
  localparam int unsigned Guard = 2;
  localparam int unsigned AngleWidth = 20;

  // atan(2^-i) in units of 2^-20 cycle
  localparam logic [Iterations-1:0][AngleWidth-1:0] AtanTable = {
    20'd5,
    20'd10,
    20'd20,
    20'd41,
    20'd81,
    20'd163,
    20'd326,
    20'd652,
    20'd1304,
    20'd2607,
    20'd5213,
    20'd10417,
    20'd20753,
    20'd40884,
    20'd77376,
    20'd131072
  };

  logic busy_q;
  logic done_q;
  logic [3:0] step_q;
  logic signed [Width-1:0] x_q;
  logic signed [Width-1:0] y_q;
  logic [AngleWidth-1:0] z_q;

  logic signed [Width-1:0] x_in;
  logic signed [Width-1:0] y_in;
  logic signed [Width-1:0] x_shift;
  logic signed [Width-1:0] y_shift;

  assign x_in = Width'(x_i) <<< Guard;
  assign y_in = Width'(y_i) <<< Guard;
  assign x_shift = x_q >>> step_q;
  assign y_shift = y_q >>> step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        step_q <= step_q + 4'd1;
        if (step_q == 4'(Iterations - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // left half plane is rotated by half a cycle first
  always_ff @(posedge clk_i) begin
    if (start_i && !busy_q) begin
      if (x_i < 0) begin
        x_q <= -x_in;
        y_q <= -y_in;
        z_q <= AngleWidth'(1) << (AngleWidth - 1);
      end else begin
        x_q <= x_in;
        y_q <= y_in;
        z_q <= '0;
      end
    end else if (busy_q) begin
      if (y_q >= 0) begin
        x_q <= x_q + y_shift;
        y_q <= y_q - x_shift;
        z_q <= z_q + AtanTable[step_q];
      end else begin
        x_q <= x_q - y_shift;
        y_q <= y_q + x_shift;
        z_q <= z_q - AtanTable[step_q];
      end
    end
  end


  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign angle_o     = 16'((z_q + (AngleWidth'(1) << (AngleWidth - 17))) >> (AngleWidth - 16));
  assign magnitude_o = 18'(x_q >>> Guard);

  `CPH_ASSERT(CordicStartIdle, start_i |-> !busy_q)
  `CPH_ASSERT(CordicMagPositive, done_o |-> x_q >= 0)

endmodule
