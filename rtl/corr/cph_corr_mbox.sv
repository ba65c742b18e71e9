`include "cph_assert.svh"

module cph_corr_mbox
  import cph_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            wr_valid_i,
    input  slot_t                           wr_slot_i,
    input  dump_hdr_t                       wr_hdr_i,
    input  sums_t                           wr_sums_i,
    input  logic                            wr_rec_i,
    input  logic                            wr_loop_i,
    output logic       [NumSlots-1:0]       rec_pending_o,
    input  slot_t                           rec_slot_i,
    input  beat_rd_t                        rec_rd_i,
    input  logic                            rec_take_i,
    output logic       [        63:0]       rec_beat_o,
    output logic                            rec_busy_o,
    output logic       [NumSlots-1:0]       loop_pending_o,
    input  slot_t                           loop_slot_i,
    input  logic                            loop_take_i,
    output mbox_loop_t                      loop_entry_o,
    output logic                            loop_dump_valid_o,
    output slot_t                           loop_dump_slot_o,
    output logic                            dump_lost_o,
    output logic       [NumSlots-1:0][15:0] lost_o
);

  localparam slot_t LastSlot = slot_t'(NumSlots - 1);
  localparam int unsigned NumRows = NumSlots + 1;
  localparam int unsigned RowWidth = $clog2(NumRows);

  typedef logic [RowWidth-1:0] row_t;

  typedef struct packed {
    logic [31:0] epoch;
    dump_flags_t flags;
    rx_time_t    rx_time;
    logic [31:0] carr_fcw_next;
    logic [31:0] code_fcw_next;
    gen_t        gen;
    dump_align_t align;
    sums_t       sums;
  } entry_t;

  // Each slot maps to a row, and one row is spare. A dump into the slot whose record is being
  // read goes to the spare row, so the beats of that record never mix with the new dump.
  row_t   [NumSlots-1:0]       map_q;
  row_t                        spare_q;

  logic   [NumSlots-1:0]       rec_q;
  logic   [NumSlots-1:0]       loop_q;
  logic   [NumSlots-1:0][15:0] lost_q;
  logic                        loop_dump_valid_q;
  slot_t                       loop_dump_slot_q;
  logic                        dump_lost_q;

  // record read from its first beat to the take
  logic                        claim_q;
  slot_t                       claim_slot_q;
  row_t                        claim_row_q;
  logic                        claim_dump_q;
  logic                        claim_rec_q;

  logic                        claim_start;
  slot_t                       claim_slot;
  logic                        wr_claimed;
  logic                        wr_taken;
  logic                        wr_lost;
  logic                        loop_taken;
  logic                        wr_queued;
  row_t                        wr_row;
  entry_t                      wr_entry;

  assign claim_start = rec_rd_i.valid && !claim_q;
  assign claim_slot  = claim_q ? claim_slot_q : rec_slot_i;
  assign wr_claimed  = (claim_q || claim_start) && claim_slot == wr_slot_i;

  // a take in the dump cycle still gets the old record, so that record is not lost
  assign wr_taken    = rec_take_i && rec_slot_i == wr_slot_i;
  assign wr_lost     = wr_valid_i && rec_q[wr_slot_i] && !wr_taken && !wr_claimed;
  assign wr_row      = wr_claimed ? spare_q : map_q[wr_slot_i];

  // The loop flag marks a channel that waits in the loops' queue, from the dump that queued it to
  // the loops' take, whatever dumps come between, so a channel is never queued twice and the loops
  // read its newest dump. A take in the dump cycle gets the old entry, so the new dump queues the
  // channel again.
  assign loop_taken  = loop_take_i && loop_slot_i == wr_slot_i;
  assign wr_queued   = wr_valid_i && wr_loop_i && (!loop_q[wr_slot_i] || loop_taken);

  always_comb begin
    wr_entry               = '0;
    wr_entry.epoch         = wr_hdr_i.epoch;
    wr_entry.flags         = wr_hdr_i.flags;
    wr_entry.flags.lost    = wr_lost;
    wr_entry.rx_time       = wr_hdr_i.rx_time;
    wr_entry.carr_fcw_next = wr_hdr_i.carr_fcw_next;
    wr_entry.code_fcw_next = wr_hdr_i.code_fcw_next;
    wr_entry.gen           = wr_hdr_i.gen;
    wr_entry.align         = wr_hdr_i.align;
    wr_entry.sums          = wr_sums_i;
  end

  // record reads are registered and go first, so the loops see the port busy a cycle ahead
  logic   rd_valid_q;
  row_t   rd_row_q;
  beat_t  rd_beat_q;
  beat_t  out_beat_q;
  logic   ram_re;
  row_t   ram_raddr;
  entry_t ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_row_q   <= '0;
      rd_beat_q  <= '0;
      out_beat_q <= '0;
    end else begin
      rd_valid_q <= rec_rd_i.valid;
      rd_row_q   <= claim_q ? claim_row_q : map_q[rec_slot_i];
      rd_beat_q  <= rec_rd_i.beat;
      out_beat_q <= rd_beat_q;
    end
  end

  assign ram_re    = rd_valid_q || loop_take_i;
  assign ram_raddr = rd_valid_q ? rd_row_q : map_q[loop_slot_i];

  cph_ram_1r1w #(
      .Width($bits(entry_t)),
      .Depth(NumRows)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (wr_valid_i),
      .waddr_i(wr_row),
      .wdata_i(wr_entry)
  );

  // record beats
  rec_hdr_t rec_hdr;

  always_comb begin
    rec_hdr       = '0;
    rec_hdr.word  = ram_rdata.epoch;
    rec_hdr.flags = ram_rdata.flags;
    rec_hdr.rtype = RecDump;

    rec_beat_o    = rec_hdr;
    if (out_beat_q == beat_t'(1)) begin
      rec_beat_o = ram_rdata.rx_time;
    end
    for (int k = 0; k < NumSums; k++) begin
      if (out_beat_q == beat_t'(k + 2)) begin
        rec_beat_o = ram_rdata.sums[k];
      end
    end
  end

  always_comb begin
    loop_entry_o               = '0;
    loop_entry_o.epoch         = ram_rdata.epoch[LoopEpochWidth-1:0];
    loop_entry_o.carr_fcw_next = ram_rdata.carr_fcw_next;
    loop_entry_o.code_fcw_next = ram_rdata.code_fcw_next;
    loop_entry_o.gen           = ram_rdata.gen;
    loop_entry_o.align         = ram_rdata.align;
    loop_entry_o.sums          = ram_rdata.sums;
  end

  // rows, flags and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        map_q[s] <= row_t'(s);
      end
      spare_q           <= row_t'(NumSlots);
      rec_q             <= '0;
      loop_q            <= '0;
      lost_q            <= '0;
      loop_dump_valid_q <= 1'b0;
      loop_dump_slot_q  <= '0;
      dump_lost_q       <= 1'b0;
      claim_q           <= 1'b0;
      claim_slot_q      <= '0;
      claim_row_q       <= '0;
      claim_dump_q      <= 1'b0;
      claim_rec_q       <= 1'b0;
    end else begin
      if (wr_valid_i && wr_claimed) begin
        map_q[wr_slot_i] <= spare_q;
        spare_q          <= map_q[wr_slot_i];
      end

      if (claim_start && !rec_take_i) begin
        claim_q      <= 1'b1;
        claim_slot_q <= rec_slot_i;
        claim_row_q  <= map_q[rec_slot_i];
        claim_dump_q <= 1'b0;
      end else if (rec_take_i) begin
        claim_q <= 1'b0;
      end
      if (wr_valid_i && wr_claimed) begin
        claim_dump_q <= 1'b1;
        claim_rec_q  <= wr_rec_i;
      end

      // the flag of a record being read stays set until its take
      for (int s = 0; s < NumSlots; s++) begin
        if (wr_valid_i && wr_slot_i == slot_t'(s)) begin
          rec_q[s] <= (wr_claimed && !wr_taken) || wr_rec_i;
        end else if (rec_take_i && rec_slot_i == slot_t'(s)) begin
          rec_q[s] <= claim_q && claim_dump_q && claim_rec_q;
        end
        if (wr_queued && wr_slot_i == slot_t'(s)) begin
          loop_q[s] <= 1'b1;
        end else if (loop_take_i && loop_slot_i == slot_t'(s)) begin
          loop_q[s] <= 1'b0;
        end
      end

      if (wr_lost) begin
        lost_q[wr_slot_i] <= lost_q[wr_slot_i] + 1'b1;
      end
      loop_dump_valid_q <= wr_queued;
      loop_dump_slot_q  <= wr_slot_i;
      dump_lost_q       <= wr_lost;
    end
  end

  assign rec_pending_o     = rec_q;
  assign rec_busy_o        = rd_valid_q;
  assign loop_pending_o    = loop_q;
  assign loop_dump_valid_o = loop_dump_valid_q;
  assign loop_dump_slot_o  = loop_dump_slot_q;
  assign dump_lost_o       = dump_lost_q;
  assign lost_o            = lost_q;

  // the record has no field for the FCWs used in the interval, and the loops do not need them
  logic unused_hdr;
  assign unused_hdr = ^{wr_hdr_i.carr_fcw_used, wr_hdr_i.code_fcw_used};

  `CPH_ASSERT(wr_slot_range, wr_valid_i |-> wr_slot_i <= LastSlot)
  `CPH_ASSERT(rec_read_range, rec_rd_i.valid |-> rec_slot_i <= LastSlot)
  `CPH_ASSERT(rec_take_range, rec_take_i |-> rec_slot_i <= LastSlot)
  `CPH_ASSERT(loop_take_range, loop_take_i |-> loop_slot_i <= LastSlot)
  `CPH_ASSERT(read_pending, claim_start |-> rec_q[rec_slot_i])
  `CPH_ASSERT(claim_slot_held,
              claim_q && (rec_rd_i.valid || rec_take_i) |-> rec_slot_i == claim_slot_q)
  `CPH_ASSERT(claim_flag_held, claim_q |-> rec_q[claim_slot_q])
  `CPH_ASSERT(claim_one_dump, claim_q && claim_dump_q |-> !(wr_valid_i && wr_claimed))
  `CPH_ASSERT(loop_port_free, loop_take_i |-> !rd_valid_q)
  `CPH_ASSERT(rec_set, wr_valid_i && !wr_claimed |=> rec_q[$past(wr_slot_i)] == $past(wr_rec_i))
  `CPH_ASSERT(loop_set, wr_queued |=> loop_q[$past(wr_slot_i)])
  `CPH_ASSERT(loop_held, wr_valid_i && !wr_queued && loop_q[wr_slot_i] && !loop_taken
                         |=> loop_q[$past(wr_slot_i)])
  `CPH_ASSERT(loop_event_flag, loop_dump_valid_o |-> loop_q[loop_dump_slot_o])
  `CPH_ASSERT(loop_event_once, wr_valid_i && wr_loop_i && !wr_queued |-> loop_q[wr_slot_i])
  for (genvar s = 0; s < NumSlots; s++) begin : g_row_check
    `CPH_ASSERT(spare_unmapped, map_q[s] != spare_q)
  end
  `CPH_ASSERT_KNOWN(rec_pending_known, rec_pending_o)
  `CPH_ASSERT_KNOWN(loop_pending_known, loop_pending_o)

  `CPH_COVER(take_racing_dump, wr_valid_i && rec_take_i && rec_slot_i == wr_slot_i)
  `CPH_COVER(dump_record_lost, wr_lost)
  `CPH_COVER(dump_during_read, wr_valid_i && wr_claimed && !wr_taken)
  `CPH_COVER(readers_same_slot, claim_start && loop_take_i && loop_slot_i == rec_slot_i)
  `CPH_COVER(loop_dump_skipped, wr_valid_i && wr_loop_i && !wr_queued)
  `CPH_COVER(loop_held_over_host_dump, wr_valid_i && !wr_loop_i && loop_q[wr_slot_i] && !loop_taken)

endmodule
