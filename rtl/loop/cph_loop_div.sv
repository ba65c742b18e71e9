`include "cph_assert.svh"

module cph_loop_div (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic               round_i,
    input  logic               negate_i,
    input  logic        [47:0] dividend_i,
    input  logic        [31:0] divisor_i,
    output logic               busy_o,
    output logic               done_o,
    output logic signed [15:0] ratio_o
);

  typedef enum logic [1:0] {
    DivIdle,
    DivCheck,
    DivRun,
    DivRound
  } div_state_e;

  localparam logic signed [15:0] RatioMax = 16'sh7FFF;

  div_state_e state_q;
  logic [4:0] count_q;
  logic negate_q;
  logic round_q;
  logic overflow_q;
  logic done_q;
  logic [31:0] rem_q;
  logic [15:0] bits_q;
  logic [16:0] quot_q;
  logic [31:0] divisor_q;

  logic [32:0] rem_shift;
  logic [32:0] rem_diff;
  logic take;

  // One restoring step per cycle. A shifted remainder with its top bit set exceeds any divisor,
  // so bit 32 of the difference is a borrow only when that bit is clear.
  assign rem_shift = {rem_q, bits_q[15]};
  assign rem_diff  = rem_shift - {1'b0, divisor_q};
  assign take      = rem_shift[32] || !rem_diff[32];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= DivIdle;
      count_q    <= '0;
      negate_q   <= 1'b0;
      round_q    <= 1'b0;
      overflow_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        DivIdle: begin
          if (start_i) begin
            state_q    <= DivCheck;
            count_q    <= round_i ? 5'd17 : 5'd16;
            negate_q   <= negate_i;
            round_q    <= round_i;
            overflow_q <= 1'b0;
          end
        end
        DivCheck: begin
          overflow_q <= rem_q >= divisor_q;
          state_q    <= DivRun;
        end
        DivRun: begin
          count_q <= count_q - 5'd1;
          if (count_q == 5'd1) begin
            state_q <= round_q ? DivRound : DivIdle;
            done_q  <= !round_q;
          end
        end
        DivRound: begin
          state_q <= DivIdle;
          done_q  <= 1'b1;
        end
        default: state_q <= DivIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == DivIdle && start_i) begin
      divisor_q <= divisor_i;
      quot_q    <= '0;
      rem_q     <= dividend_i[47:16];
      bits_q    <= dividend_i[15:0];
    end else if (state_q == DivRun) begin
      rem_q  <= take ? rem_diff[31:0] : rem_shift[31:0];
      bits_q <= {bits_q[14:0], 1'b0};
      quot_q <= {quot_q[15:0], take};
    end else if (state_q == DivRound) begin
      quot_q <= (quot_q >> 1) + 17'(quot_q[0]);
    end
  end

  // fractional result saturates to the signed 16-bit range
  logic [15:0] ratio_abs;
  assign ratio_abs = (overflow_q || quot_q[16] || quot_q[15]) ? RatioMax : quot_q[15:0];
  assign ratio_o   = negate_q ? -$signed(ratio_abs) : $signed(ratio_abs);

  assign busy_o    = (state_q != DivIdle);
  assign done_o    = done_q;

  `CPH_ASSERT(DivStartIdle, start_i |-> state_q == DivIdle)
  `CPH_ASSERT(DivRemBound,
              (state_q == DivRun && !overflow_q) |-> rem_q < divisor_q || divisor_q == '0)

endmodule
