`timescale 1ns / 1ps

module cph_fakeregfile_model #(
    parameter int unsigned Words = 32,
    parameter int unsigned Bits  = 46
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(Words)-1:0] raddr_in,
    output logic [         Bits-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(Words)-1:0] waddr_in,
    input  logic [         Bits-1:0] wdata_in,
    input  logic [         Bits-1:0] wmask_in
);

  // rclk to rdata_out in the liberty view
  localparam real ReadDelay = 0.218;

  // contents start unknown, as in silicon, or random with +macro_seed=<n> as in cph_fakeram_model
  logic [Bits-1:0] mem[Words];

  integer seed;
  logic [Bits+31:0] fill;

  initial begin
    if ($value$plusargs("macro_seed=%d", seed)) begin
      @(negedge wclk);
      for (int word = 0; word <= Words; word++) begin
        for (int chunk = 0; chunk < Bits; chunk += 32) begin
          fill[chunk+:32] = $random(seed);
        end
        if (word < Words) begin
          mem[word] = fill[Bits-1:0];
        end else begin
          rdata_out = fill[Bits-1:0];
        end
      end
    end
  end

  // The read samples the array before the write of the same edge lands, so a read of the word
  // written in that cycle returns the old word. rdata_out holds while ren_in is low.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= #(ReadDelay) (^raddr_in === 1'bx) ? {Bits{1'bx}} : mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= #(ReadDelay) {Bits{1'bx}};
    end
  end

  // masked write, and an unknown enable, mask or address corrupts what it may have written
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (int word = 0; word < Words; word++) mem[word] <= {Bits{1'bx}};
      end else if (wen_in === 1'b1) begin
        for (int bit_index = 0; bit_index < Bits; bit_index++) begin
          if (wmask_in[bit_index] === 1'b1) begin
            mem[waddr_in][bit_index] <= wdata_in[bit_index];
          end else if (wmask_in[bit_index] !== 1'b0) begin
            mem[waddr_in][bit_index] <= 1'bx;
          end
        end
      end else begin
        for (int bit_index = 0; bit_index < Bits; bit_index++) begin
          if (wmask_in[bit_index] !== 1'b0) begin
            mem[waddr_in][bit_index] <= 1'bx;
          end
        end
      end
    end
  end

endmodule
