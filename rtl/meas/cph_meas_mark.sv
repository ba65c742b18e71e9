`include "cph_assert.svh"

module cph_meas_mark
  import cph_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             mark_valid_i,
    input  mark_t            mark_i,
    output logic             valid_o,
    output rec_meta_t        meta_o,
    input  logic             ready_i,
    input  beat_rd_t         rd_i,
    output logic      [63:0] beat_o,
    output logic             event_o,
    output logic      [31:0] count_o,
    output logic      [31:0] lost_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);

  typedef struct packed {
    mark_t       mark;
    logic [31:0] index;
    logic [31:0] lost;
  } entry_t;

  // fifo
  entry_t [   Depth-1:0] fifo_q;
  logic   [PtrWidth-1:0] rd_ptr_q;
  logic   [PtrWidth-1:0] wr_ptr_q;
  logic   [  PtrWidth:0] used_q;
  logic                  full;
  logic                  push;
  logic                  pop;

  assign full = (used_q == (PtrWidth + 1)'(Depth));
  assign push = mark_valid_i && !full;
  assign pop  = valid_o && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      used_q   <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PtrWidth'(Depth - 1)) ? '0 : wr_ptr_q + PtrWidth'(1);
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrWidth'(Depth - 1)) ? '0 : rd_ptr_q + PtrWidth'(1);
      end
      if (push && !pop) begin
        used_q <= used_q + (PtrWidth + 1)'(1);
      end else if (pop && !push) begin
        used_q <= used_q - (PtrWidth + 1)'(1);
      end
    end
  end

  // entries are qualified by the fill level, so they go without reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[wr_ptr_q] <= '{mark: mark_i, index: count_o, lost: lost_o};
    end
  end

  // counters
  logic        event_q;
  logic [31:0] count_q;
  logic [31:0] lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= 1'b0;
      count_q <= '0;
      lost_q  <= '0;
    end else begin
      event_q <= mark_valid_i;
      if (mark_valid_i) begin
        count_q <= count_q + 32'd1;
      end
      if (mark_valid_i && full) begin
        lost_q <= lost_q + 32'd1;
      end
    end
  end

  assign event_o = event_q;
  assign count_o = count_q;
  assign lost_o  = lost_q;

  // record, read by beat from the entry that was the head in the read cycle
  logic                    rd_valid_q;
  beat_t                   rd_beat_q;
  logic     [PtrWidth-1:0] rd_entry_q;
  entry_t                  entry;
  rec_hdr_t                hdr;
  record_t                 rec;
  logic     [        63:0] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_i.valid) begin
      rd_beat_q  <= rd_i.beat;
      rd_entry_q <= rd_ptr_q;
    end
  end

  assign entry = fifo_q[rd_entry_q];

  always_comb begin
    hdr       = '0;
    hdr.rtype = RecMark;
    hdr.word  = entry.index;
    rec       = '0;
    rec[0]    = hdr;
    rec[1]    = entry.mark.rx_time;
    rec[2]    = {56'd0, entry.mark.cycle};
    rec[3]    = {32'd0, entry.lost};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (rd_valid_q) begin
      beat_q <= rec[rd_beat_q];
    end
  end

  assign beat_o  = beat_q;
  assign valid_o = (used_q != '0);

  always_comb begin
    meta_o       = '0;
    meta_o.first = 1'b1;
    meta_o.last  = 1'b1;
    meta_o.count = 8'd1;
  end

  // assertions
  `CPH_ASSERT(NoPopWhenEmpty, pop |-> used_q != '0)
  `CPH_ASSERT(UsedInRange, used_q <= (PtrWidth + 1)'(Depth))
  `CPH_ASSUME(ReadWhenValid, rd_i.valid |-> valid_o)
  `CPH_ASSERT(HeadStable, valid_o && !ready_i |=> valid_o && $stable(rd_ptr_q))
  `CPH_ASSERT(ReadEntryKept, rd_i.valid |-> !(push && wr_ptr_q == rd_ptr_q))
  `CPH_ASSERT(LostOnlyWhenFull, $changed(lost_q) |-> $past(full))

  `CPH_COVER(MarkLost, mark_valid_i && full)

endmodule
