`include "cph_assert.svh"

module cph_acq_capture #(
    parameter int unsigned SnapWords = 4000,
    parameter int unsigned AddrWidth = 12
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             valid_i,
    input  cph_pkg::sample_t                 sample_i,
    input  logic                             start_i,
    input  logic                             flush_i,
    input  logic             [          3:0] shift_i,
    output logic                             we_o,
    output logic             [AddrWidth-1:0] addr_o,
    output logic             [         31:0] wdata_o,
    output logic                             first_o,
    output logic                             done_o
);

  localparam int unsigned Decimation = 10;
  localparam int unsigned SumWidth = 8;
  localparam int unsigned Lanes = 4;
  localparam logic signed [SumWidth-1:0] SatMax = 8'sd7;
  localparam logic signed [SumWidth-1:0] SatMin = -8'sd8;

  logic active_q;
  logic started_q;
  logic [3:0] phase_q;
  logic signed [SumWidth-1:0] sum_i_q;
  logic signed [SumWidth-1:0] sum_q_q;
  logic decimated_q;
  logic signed [SumWidth-1:0] dec_i_q;
  logic signed [SumWidth-1:0] dec_q_q;
  logic [1:0] lane_q;
  logic [31:0] word_q;
  logic write_q;
  logic [AddrWidth-1:0] addr_q;
  logic signed [SumWidth-1:0] next_i;
  logic signed [SumWidth-1:0] next_q;
  logic signed [SumWidth-1:0] shifted_i;
  logic signed [SumWidth-1:0] shifted_q;
  logic [7:0] packed_sample;
  logic last_word;

  function automatic logic signed [3:0] saturate(logic signed [SumWidth-1:0] value);
    if (value > SatMax) begin
      return 4'sd7;
    end else if (value < SatMin) begin
      return -4'sd8;
    end
    return value[3:0];
  endfunction

  assign next_i = ((phase_q == '0) ? '0 : sum_i_q) + SumWidth'(sample_i.i);
  assign next_q = ((phase_q == '0) ? '0 : sum_q_q) + SumWidth'(sample_i.q);

  // requantize
  assign shifted_i = dec_i_q >>> shift_i;
  assign shifted_q = dec_q_q >>> shift_i;
  assign packed_sample = {saturate(shifted_i), saturate(shifted_q)};
  assign last_word = addr_q == AddrWidth'(SnapWords - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      started_q <= 1'b0;
      phase_q <= '0;
      decimated_q <= 1'b0;
      lane_q <= '0;
      write_q <= 1'b0;
      addr_q <= '0;
    end else begin
      decimated_q <= 1'b0;
      write_q <= 1'b0;

      // boxcar of ten
      if (active_q && valid_i) begin
        started_q <= 1'b1;
        if (phase_q == 4'(Decimation - 1)) begin
          phase_q <= '0;
          decimated_q <= 1'b1;
        end else begin
          phase_q <= phase_q + 1'b1;
        end
      end

      // pack four samples to a word
      if (decimated_q) begin
        lane_q  <= lane_q + 1'b1;
        write_q <= lane_q == 2'(Lanes - 1);
      end

      if (write_q) begin
        addr_q <= addr_q + 1'b1;
        if (last_word) begin
          active_q <= 1'b0;
        end
      end

      if (start_i) begin
        active_q <= 1'b1;
        started_q <= 1'b0;
        phase_q <= '0;
        lane_q <= '0;
        addr_q <= '0;
      end
      if (flush_i) begin
        active_q <= 1'b0;
        decimated_q <= 1'b0;
        write_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_q && valid_i) begin
      sum_i_q <= next_i;
      sum_q_q <= next_q;
      if (phase_q == 4'(Decimation - 1)) begin
        dec_i_q <= next_i;
        dec_q_q <= next_q;
      end
    end
    if (decimated_q) begin
      word_q[8*lane_q+:8] <= packed_sample;
    end
  end

  assign first_o = active_q && valid_i && !started_q;
  assign we_o = write_q;
  assign addr_o = addr_q;
  assign wdata_o = word_q;
  assign done_o = write_q && last_word;

  `CPH_ASSERT(NoStartWhileActive, start_i |-> !active_q)
  `CPH_ASSERT(DecimatedSpacing, decimated_q |-> !write_q)
  `CPH_ASSERT(AddrInRange, write_q |-> addr_q < AddrWidth'(SnapWords))

endmodule
