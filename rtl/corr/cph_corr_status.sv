`include "cph_assert.svh"

module cph_corr_status
  import cph_pkg::*;
  import cph_corr_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              commit_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  visit_t                            visit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [        31:0]       epoch_i,
    input  logic         [NumSlots-1:0]       enable_i,
    input  logic         [NumSlots-1:0]       loop_mode_i,
    input  logic         [NumSlots-1:0]       pending_i,
    input  logic         [NumSlots-1:0]       restart_i,
    input  gen_t         [NumSlots-1:0]       gen_i,
    input  logic         [NumSlots-1:0][15:0] replaced_i,
    input  logic         [NumSlots-1:0][15:0] lost_i,
    input  slot_t                             slot_i,
    output chan_status_t                      status_o
);

  localparam slot_t LastSlot = slot_t'(NumSlots - 1);

  // The window reads copies of the slot state that are written with it, so status_o follows
  // slot_i by one cycle. A read in the cycle of a write-back returns the state before it.
  logic                status_re;
  status_copy_t        status_wdata;
  status_copy_t        status_rdata;
  logic                applied_we;
  logic         [31:0] applied_rdata;
  logic                start_we;
  rx_time_t            start_rdata;

  assign status_re  = slot_i <= LastSlot;
  assign applied_we = commit_i && visit_i.apply;
  assign start_we   = commit_i && visit_i.init;

  always_comb begin
    status_wdata.slewing  = visit_i.slew != '0;
    status_wdata.slew     = visit_i.slew;
    status_wdata.epoch    = epoch_i;
    status_wdata.carr_fcw = visit_i.carr_fcw_next;
    status_wdata.code_fcw = visit_i.code_fcw_next;
  end

  cph_ram_1r1w #(
      .Width($bits(status_copy_t)),
      .Depth(NumSlots)
  ) u_status_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (status_re),
      .raddr_i(slot_i),
      .rdata_o(status_rdata),
      .we_i   (commit_i),
      .waddr_i(visit_i.slot),
      .wdata_i(status_wdata)
  );

  cph_ram_1r1w #(
      .Width(32),
      .Depth(NumSlots)
  ) u_applied_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (status_re),
      .raddr_i(slot_i),
      .rdata_o(applied_rdata),
      .we_i   (applied_we),
      .waddr_i(visit_i.slot),
      .wdata_i(epoch_i)
  );

  cph_ram_1r1w #(
      .Width($bits(rx_time_t)),
      .Depth(NumSlots)
  ) u_start_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (status_re),
      .raddr_i(slot_i),
      .rdata_o(start_rdata),
      .we_i   (start_we),
      .waddr_i(visit_i.slot),
      .wdata_i(visit_i.rx_time)
  );

  // the copies read as zero until the slot's first write-back, which is its restart visit
  logic         [NumSlots-1:0] written_q;
  logic         [NumSlots-1:0] applied_written_q;
  chan_status_t                status_q;
  logic                        status_written_q;
  logic                        status_applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q         <= '0;
      applied_written_q <= '0;
      status_q          <= '0;
      status_written_q  <= 1'b0;
      status_applied_q  <= 1'b0;
    end else begin
      if (commit_i) begin
        written_q[visit_i.slot] <= 1'b1;
      end
      if (applied_we) begin
        applied_written_q[visit_i.slot] <= 1'b1;
      end

      status_q         <= '0;
      status_written_q <= 1'b0;
      status_applied_q <= 1'b0;
      if (status_re) begin
        status_q.open      <= enable_i[slot_i];
        status_q.loop_mode <= loop_mode_i[slot_i];
        status_q.pending   <= pending_i[slot_i];
        status_q.restart   <= restart_i[slot_i];
        status_q.gen       <= gen_i[slot_i];
        status_q.replaced  <= replaced_i[slot_i];
        status_q.lost      <= lost_i[slot_i];
        status_written_q   <= written_q[slot_i];
        status_applied_q   <= applied_written_q[slot_i];
      end
    end
  end

  always_comb begin
    status_o = status_q;
    if (status_written_q) begin
      status_o.slewing   = status_rdata.slewing;
      status_o.slew_left = status_rdata.slew;
      status_o.epoch     = status_rdata.epoch;
      status_o.carr_fcw  = status_rdata.carr_fcw;
      status_o.code_fcw  = status_rdata.code_fcw;
      status_o.start     = start_rdata;
    end
    if (status_applied_q) begin
      status_o.applied_epoch = applied_rdata;
    end
  end

  `CPH_ASSERT(first_write_back_restarts, commit_i && !written_q[visit_i.slot] |-> visit_i.init)
  `CPH_ASSERT(applied_after_written, (applied_written_q & ~written_q) == '0)
  `CPH_ASSERT(applied_read_written, status_applied_q |-> status_written_q)

endmodule
