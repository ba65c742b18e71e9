module cph_host_irq
  import cph_pkg::*;
#(
    parameter int unsigned IndexWidth    = 24,
    parameter int unsigned UnreadLatency = 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [ NumStatus-1:0] event_i,
    input  logic [ NumStatus-1:0] clear_i,
    input  logic [ NumStatus-1:0] enable_i,
    input  logic [IndexWidth-1:0] unread_i,
    input  logic                  rd_write_i,
    input  logic [          31:0] threshold_i,
    input  logic [          31:0] timeout_i,
    output logic [ NumStatus-1:0] status_o,
    output logic                  irq_o
);

  `include "cph_assert.svh"

  logic [    NumStatus-1:0] status_d;
  logic [    NumStatus-1:0] status_q;
  logic [    NumStatus-1:0] set;
  logic [             31:0] timer_d;
  logic [             31:0] timer_q;
  logic                     irq_q;
  logic                     unread_any;
  logic                     threshold_hit;
  logic                     timeout_hit;
  logic                     settling;
  logic [UnreadLatency-1:0] rd_recent_q;

  // coalescing
  // The unread count trails a RING_RD write by UnreadLatency cycles, so neither condition may set
  // the record bit until the new count has arrived. Otherwise a clear right after the write is
  // undone by the old count.
  assign settling = rd_write_i || (|rd_recent_q);
  assign unread_any = (unread_i != '0);
  assign threshold_hit = (threshold_i != '0) && !settling &&
      ({{(32 - IndexWidth) {1'b0}}, unread_i} >= threshold_i);
  assign timeout_hit = (timeout_i != '0) && unread_any && !settling && (timer_q >= timeout_i);

  always_comb begin
    timer_d = timer_q;
    if (rd_write_i || !unread_any) begin
      timer_d = '0;
    end else if (timer_q != '1) begin
      timer_d = timer_q + 32'd1;
    end
  end

  // sticky status, a set beats a clear
  always_comb begin
    set           = event_i;
    set[StRecord] = threshold_hit || timeout_hit;
    status_d      = (status_q & ~clear_i) | set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q    <= '0;
      timer_q     <= '0;
      irq_q       <= 1'b0;
      rd_recent_q <= '0;
    end else begin
      status_q    <= status_d;
      timer_q     <= timer_d;
      rd_recent_q <= {rd_recent_q[UnreadLatency-2:0], rd_write_i};
      irq_q       <= |(status_q & enable_i);
    end
  end

  assign status_o = status_q;
  assign irq_o    = irq_q;

  `CPH_ASSERT(SetSticks, (|(set & clear_i)) |=> ((status_q & $past(set & clear_i)) == $past
                         (set & clear_i)))
  `CPH_ASSERT(TimerIdle, !unread_any |=> (timer_q == '0))
  `CPH_ASSERT_KNOWN(IrqKnown, irq_o)

  `CPH_COVER(CoalesceThreshold, threshold_hit && !timeout_hit)
  `CPH_COVER(CoalesceTimeout, timeout_hit && !threshold_hit)
  `CPH_COVER(SetBeatsClear, |(set & clear_i))

endmodule
