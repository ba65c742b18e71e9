`include "cph_assert.svh"

module cph_rec_beats
  import cph_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  rec_stream_t        rec_i,
    output logic               ready_o,
    output logic               valid_o,
    output rec_meta_t          meta_o,
    input  beat_rd_t           rd_i,
    output logic        [63:0] beat_o,
    input  logic               ready_i
);

  logic [RecReadLatency-1:0][63:0] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      if (rd_i.valid) begin
        beat_q[0] <= rec_i.data[rd_i.beat];
      end
      for (int k = 1; k < RecReadLatency; k++) begin
        beat_q[k] <= beat_q[k-1];
      end
    end
  end

  assign valid_o      = valid_i;
  assign meta_o.first = rec_i.first;
  assign meta_o.last  = rec_i.last;
  assign meta_o.count = rec_i.count;
  assign beat_o       = beat_q[RecReadLatency-1];
  assign ready_o      = ready_i;

  `CPH_ASSERT(ReadOnlyValid, rd_i.valid |-> valid_i)

endmodule
