`timescale 1ns / 1ps

module cph_fakeram_model #(
    parameter int unsigned Words = 128,
    parameter int unsigned Bits  = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Words)-1:0] addr_in,
    input  logic [         Bits-1:0] wd_in,
    output logic [         Bits-1:0] rd_out
);

  // clk to rd_out in the liberty view
  localparam real ReadDelay = 0.218;

  // contents start unknown, as in silicon
  logic [Bits-1:0] mem[Words];

  // With +macro_seed=<n> the words and the read latch start from random bits instead. The netlist
  // clears a sum through logic that reconverges on the old word, so an unknown word that the logic
  // masks would still give unknown sums in the simulator. The fill waits for the first falling
  // edge, because the edge at time 0 comes before the reset and writes with an unknown address.
  integer seed;
  logic [Bits+31:0] fill;

  initial begin
    if ($value$plusargs("macro_seed=%d", seed)) begin
      @(negedge clk);
      for (int word = 0; word <= Words; word++) begin
        for (int chunk = 0; chunk < Bits; chunk += 32) begin
          fill[chunk+:32] = $random(seed);
        end
        if (word < Words) begin
          mem[word] = fill[Bits-1:0];
        end else begin
          rd_out = fill[Bits-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= #(ReadDelay) mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      // The views give no read data for a write cycle, so rd_out goes unknown
      // and a netlist that uses it there fails.
      rd_out <= #(ReadDelay) 'x;
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (int word = 0; word < Words; word++) mem[word] <= 'x;
        end else if (ce_in === 1'b1 && we_in === 1'b1) begin
          mem[addr_in] <= wd_in;
        end else begin
          mem[addr_in] <= 'x;
        end
      end
    end
  end

endmodule
