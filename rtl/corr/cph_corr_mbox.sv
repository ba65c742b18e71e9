`include "cph_assert.svh"

module cph_corr_mbox
  import cph_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             wr_valid_i,
    input  slot_t                            wr_slot_i,
    input  dump_hdr_t                        wr_hdr_i,
    input  sums_t                            wr_sums_i,
    input  logic                             wr_rec_i,
    input  logic                             wr_loop_i,
    output logic        [NumSlots-1:0]       rec_pending_o,
    input  slot_t                            rec_slot_i,
    input  logic                             rec_take_i,
    output mbox_entry_t                      rec_entry_o,
    output logic        [NumSlots-1:0]       loop_pending_o,
    input  slot_t                            loop_slot_i,
    input  logic                             loop_take_i,
    output mbox_entry_t                      loop_entry_o,
    output logic                             loop_dump_valid_o,
    output slot_t                            loop_dump_slot_o,
    output logic                             dump_lost_o,
    output logic        [NumSlots-1:0][15:0] lost_o
);

  localparam slot_t LastSlot = slot_t'(NumSlots - 1);

  // entry arrays, split to stay within the flop array limit
  dump_hdr_t                      hdr_q             [NumSlots];
  sums_t                          sums_q            [NumSlots];
  logic      [NumSlots-1:0]       rec_q;
  logic      [NumSlots-1:0]       loop_q;
  logic      [NumSlots-1:0][15:0] lost_q;
  logic                           loop_dump_valid_q;
  slot_t                          loop_dump_slot_q;
  logic                           dump_lost_q;

  logic                           rec_taken;
  logic                           wr_lost;
  dump_hdr_t                      wr_hdr;

  // a take in the dump cycle still gets the old record, so that record is not lost
  assign rec_taken = rec_take_i && rec_slot_i == wr_slot_i;
  assign wr_lost   = wr_valid_i && rec_q[wr_slot_i] && !rec_taken;

  always_comb begin
    wr_hdr            = wr_hdr_i;
    wr_hdr.flags.lost = wr_lost;
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      hdr_q[wr_slot_i]  <= wr_hdr;
      sums_q[wr_slot_i] <= wr_sums_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q             <= '0;
      loop_q            <= '0;
      lost_q            <= '0;
      loop_dump_valid_q <= 1'b0;
      loop_dump_slot_q  <= '0;
      dump_lost_q       <= 1'b0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (wr_valid_i && wr_slot_i == slot_t'(s)) begin
          rec_q[s]  <= wr_rec_i;
          loop_q[s] <= wr_loop_i;
        end else begin
          if (rec_take_i && rec_slot_i == slot_t'(s)) begin
            rec_q[s] <= 1'b0;
          end
          if (loop_take_i && loop_slot_i == slot_t'(s)) begin
            loop_q[s] <= 1'b0;
          end
        end
      end
      if (wr_lost) begin
        lost_q[wr_slot_i] <= lost_q[wr_slot_i] + 1'b1;
      end
      loop_dump_valid_q <= wr_valid_i && wr_loop_i;
      loop_dump_slot_q  <= wr_slot_i;
      dump_lost_q       <= wr_lost;
    end
  end

  // read ports
  always_comb begin
    rec_entry_o  = '0;
    loop_entry_o = '0;
    if (rec_slot_i <= LastSlot) begin
      rec_entry_o.hdr  = hdr_q[rec_slot_i];
      rec_entry_o.sums = sums_q[rec_slot_i];
    end
    if (loop_slot_i <= LastSlot) begin
      loop_entry_o.hdr  = hdr_q[loop_slot_i];
      loop_entry_o.sums = sums_q[loop_slot_i];
    end
  end

  assign rec_pending_o     = rec_q;
  assign loop_pending_o    = loop_q;
  assign loop_dump_valid_o = loop_dump_valid_q;
  assign loop_dump_slot_o  = loop_dump_slot_q;
  assign dump_lost_o       = dump_lost_q;
  assign lost_o            = lost_q;

  `CPH_ASSERT(wr_slot_range, wr_valid_i |-> wr_slot_i <= LastSlot)
  `CPH_ASSERT(rec_take_range, rec_take_i |-> rec_slot_i <= LastSlot)
  `CPH_ASSERT(loop_take_range, loop_take_i |-> loop_slot_i <= LastSlot)
  `CPH_ASSERT(dump_sets_flags, wr_valid_i |=> rec_q[$past(wr_slot_i)] == $past(wr_rec_i)
                               && loop_q[$past(wr_slot_i)] == $past(wr_loop_i))
  `CPH_ASSERT(loop_event_flag, loop_dump_valid_o |-> loop_q[loop_dump_slot_o])
  `CPH_ASSERT_KNOWN(rec_pending_known, rec_pending_o)
  `CPH_ASSERT_KNOWN(loop_pending_known, loop_pending_o)

  `CPH_COVER(take_racing_dump, wr_valid_i && rec_take_i && rec_slot_i == wr_slot_i)
  `CPH_COVER(dump_record_lost, wr_lost)

endmodule
