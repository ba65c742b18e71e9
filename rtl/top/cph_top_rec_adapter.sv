`include "cph_assert.svh"

// reads every beat of a record source into one of two buffers and offers the whole record to
// the stream input of cph_host, one buffer filling while the other waits for the host
module cph_top_rec_adapter
  import cph_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               src_valid_i,
    input  rec_meta_t          src_meta_i,
    output logic               src_ready_o,
    output beat_rd_t           src_rd_o,
    input  logic        [63:0] src_beat_i,
    output logic               valid_o,
    input  logic               ready_i,
    output rec_stream_t        rec_o
);

  typedef struct packed {
    logic  valid;
    logic  target;
    beat_t beat;
  } arrival_t;

  record_t   [               1:0] buffer_q;
  rec_meta_t [               1:0] meta_q;
  logic      [               1:0] full_q;
  logic                           fill_sel_q;
  logic                           out_sel_q;
  beat_t                          read_beat_q;
  arrival_t  [RecReadLatency-1:0] arrival_q;
  arrival_t                       arrival;
  logic                           reading;
  logic                           last_read;
  logic                           take;

  // a buffer is refilled only after the host has taken it
  assign reading        = src_valid_i && !full_q[fill_sel_q];
  assign last_read      = reading && (read_beat_q == beat_t'(RecBeats - 1));
  assign take           = full_q[out_sel_q] && ready_i;
  assign arrival        = arrival_q[RecReadLatency-1];

  assign src_rd_o.valid = reading;
  assign src_rd_o.beat  = read_beat_q;
  assign src_ready_o    = last_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q      <= '0;
      fill_sel_q  <= 1'b0;
      out_sel_q   <= 1'b0;
      read_beat_q <= '0;
      arrival_q   <= '0;
    end else begin
      if (reading) begin
        read_beat_q <= read_beat_q + beat_t'(1);
      end
      if (last_read) begin
        fill_sel_q <= !fill_sel_q;
      end

      arrival_q[0] <= '{valid: reading, target: fill_sel_q, beat: read_beat_q};
      for (int stage = 1; stage < RecReadLatency; stage++) begin
        arrival_q[stage] <= arrival_q[stage-1];
      end

      if (take) begin
        full_q[out_sel_q] <= 1'b0;
        out_sel_q <= !out_sel_q;
      end
      if (arrival.valid && arrival.beat == beat_t'(RecBeats - 1)) begin
        full_q[arrival.target] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reading && read_beat_q == '0) begin
      meta_q[fill_sel_q] <= src_meta_i;
    end
    if (arrival.valid) begin
      buffer_q[arrival.target][arrival.beat] <= src_beat_i;
    end
  end

  always_comb begin
    rec_o       = '0;
    rec_o.first = meta_q[out_sel_q].first;
    rec_o.last  = meta_q[out_sel_q].last;
    rec_o.count = meta_q[out_sel_q].count;
    rec_o.data  = buffer_q[out_sel_q];
  end

  assign valid_o = full_q[out_sel_q];

  `CPH_ASSERT(ReadWhileValid, src_rd_o.valid |-> src_valid_i)
  `CPH_ASSERT(OutStable, valid_o && !ready_i |=> valid_o && $stable(rec_o))

endmodule
