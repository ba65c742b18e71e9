module tb_beat_source
  import cph_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               valid,
    input  rec_stream_t        rec,
    input  beat_rd_t           rd,
    output rec_meta_t          meta,
    output logic        [63:0] beat
);

  // the beat is taken from the record in the cycle of its read
  logic [RecReadLatency-1:0][63:0] beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      if (rd.valid) begin
        if (!valid) begin
          $error("beat read of a source without a record");
        end
        beat_q[0] <= rec.data[rd.beat];
      end
      for (int k = 1; k < RecReadLatency; k++) begin
        beat_q[k] <= beat_q[k-1];
      end
    end
  end

  assign meta.first = rec.first;
  assign meta.last  = rec.last;
  assign meta.count = rec.count;
  assign beat       = beat_q[RecReadLatency-1];

endmodule
