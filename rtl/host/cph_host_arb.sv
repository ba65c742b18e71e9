module cph_host_arb
  import cph_pkg::*;
#(
    parameter  int unsigned NumEngines  = MaxEngines,
    localparam int unsigned NumChannels = NumEngines * NumSlots
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                        tic_valid_i,
    input  rec_meta_t                   tic_meta_i,
    output beat_rd_t                    tic_rd_o,
    input  logic      [           63:0] tic_beat_i,
    output logic                        tic_ready_o,
    input  logic                        mark_valid_i,
    output beat_rd_t                    mark_rd_o,
    input  logic      [           63:0] mark_beat_i,
    output logic                        mark_ready_o,
    input  logic                        acq_valid_i,
    output beat_rd_t                    acq_rd_o,
    input  logic      [           63:0] acq_beat_i,
    output logic                        acq_ready_o,
    input  logic      [NumChannels-1:0] rec_pending_i,
    input  logic                        rec_hold_i,
    output chan_t                       rec_sel_o,
    output beat_rd_t                    rec_rd_o,
    input  logic      [           63:0] rec_beat_i,
    output logic                        rec_take_o,

    output logic             offer_valid_o,
    output rec_meta_t        offer_meta_o,
    output rec_type_e        offer_type_o,
    input  beat_rd_t         offer_rd_i,
    output logic      [63:0] offer_beat_o,
    input  logic             offer_ready_i
);

  `include "cph_assert.svh"

  localparam int unsigned EngineBits = (NumEngines > 1) ? $clog2(NumEngines) : 1;

  typedef enum logic [2:0] {
    SourceNone,
    SourceTic,
    SourceMark,
    SourceAcq,
    SourceDump
  } source_e;

  // dump candidate, chosen a cycle ahead of its grant
  logic  [  EngineBits-1:0] rr_q;
  logic  [  EngineBits-1:0] rr;
  chan_t                    sel_q;
  logic  [  EngineBits-1:0] sel_engine_q;
  logic                     sel_valid_q;
  logic  [ NumChannels-1:0] pending;
  chan_t                    cand_chan;
  logic  [  EngineBits-1:0] cand_engine;
  logic                     cand_valid;

  logic  [2**ChanWidth-1:0] pending_any;
  logic  [ NumChannels-1:0] taken;

  assign pending_any = (2 ** ChanWidth)'(rec_pending_i);

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      taken[c] = rec_take_o && (32'(sel_q) == c);
    end
    pending = rec_pending_i & ~taken;
  end

  // a take moves the round robin, and the candidate of the next cycle already follows it
  assign rr = rec_take_o ? ((32'(sel_engine_q) == NumEngines - 1) ? '0 : sel_engine_q + 1'b1) : rr_q;

  always_comb begin
    logic [NumEngines-1:0]      engine_any;
    logic [NumEngines-1:0][3:0] engine_slot;

    for (int e = 0; e < NumEngines; e++) begin
      engine_any[e]  = |pending[e*NumSlots+:NumSlots];
      engine_slot[e] = '0;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (pending[e*NumSlots+s]) begin
          engine_slot[e] = 4'(s);
        end
      end
    end

    cand_valid  = 1'b0;
    cand_engine = '0;
    cand_chan   = '0;
    for (int k = NumEngines - 1; k >= 0; k--) begin
      int unsigned e;
      e = (32'(rr) + 32'(k) < NumEngines) ? 32'(rr) + 32'(k) : 32'(rr) + 32'(k) - NumEngines;
      if (engine_any[e]) begin
        cand_valid  = 1'b1;
        cand_engine = EngineBits'(e);
        cand_chan   = chan_t'(e * NumSlots) + chan_t'(engine_slot[e]);
      end
    end
  end

  // the candidate is held from the first beat read of a dump record to its take
  logic dump_reading;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q         <= '0;
      sel_q        <= '0;
      sel_engine_q <= '0;
      sel_valid_q  <= 1'b0;
    end else begin
      if (!dump_reading || offer_ready_i) begin
        sel_q        <= cand_chan;
        sel_engine_q <= cand_engine;
        sel_valid_q  <= cand_valid;
      end
      rr_q <= rr;
    end
  end

  // dump candidate, not started while the mailbox port is held for the loops
  logic dump_valid;

  assign dump_valid = sel_valid_q && pending_any[sel_q] && !rec_hold_i;

  // Source priority, held on the TIC source for a whole set and on one source from the first
  // beat read of a record to its ready.
  logic    lock_q;
  logic    read_q;
  source_e read_source_q;
  source_e pick;
  source_e source;

  always_comb begin
    if (lock_q) begin
      pick = tic_valid_i ? SourceTic : SourceNone;
    end else if (tic_valid_i) begin
      pick = SourceTic;
    end else if (mark_valid_i) begin
      pick = SourceMark;
    end else if (acq_valid_i) begin
      pick = SourceAcq;
    end else if (dump_valid) begin
      pick = SourceDump;
    end else begin
      pick = SourceNone;
    end
  end

  assign source       = read_q ? read_source_q : pick;
  assign dump_reading = (source == SourceDump) && (read_q || offer_rd_i.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      read_source_q <= SourceNone;
    end else if (offer_ready_i) begin
      read_q <= 1'b0;
    end else if (offer_rd_i.valid) begin
      read_q        <= 1'b1;
      read_source_q <= source;
    end
  end

  // mark, acquisition and dump records are single
  always_comb begin
    offer_meta_o       = '0;
    offer_meta_o.first = 1'b1;
    offer_meta_o.last  = 1'b1;
    offer_meta_o.count = 8'd1;
    unique case (source)
      SourceTic: begin
        offer_meta_o = tic_meta_i;
        offer_type_o = tic_meta_i.first ? RecMark : RecMeas;
      end
      SourceMark: offer_type_o = RecMark;
      SourceAcq:  offer_type_o = RecAcq;
      default:    offer_type_o = RecDump;
    endcase
  end

  assign offer_valid_o = (source != SourceNone);

  // beat reads, and the source of each read until its beat returns
  source_e [RecReadLatency-1:0] back_q;

  always_comb begin
    tic_rd_o        = offer_rd_i;
    mark_rd_o       = offer_rd_i;
    acq_rd_o        = offer_rd_i;
    rec_rd_o        = offer_rd_i;
    tic_rd_o.valid  = offer_rd_i.valid && (source == SourceTic);
    mark_rd_o.valid = offer_rd_i.valid && (source == SourceMark);
    acq_rd_o.valid  = offer_rd_i.valid && (source == SourceAcq);
    rec_rd_o.valid  = offer_rd_i.valid && (source == SourceDump);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q <= {RecReadLatency{SourceNone}};
    end else begin
      back_q[0] <= offer_rd_i.valid ? source : SourceNone;
      for (int k = 1; k < RecReadLatency; k++) begin
        back_q[k] <= back_q[k-1];
      end
    end
  end

  always_comb begin
    unique case (back_q[RecReadLatency-1])
      SourceTic:  offer_beat_o = tic_beat_i;
      SourceMark: offer_beat_o = mark_beat_i;
      SourceAcq:  offer_beat_o = acq_beat_i;
      default:    offer_beat_o = rec_beat_i;
    endcase
  end

  assign tic_ready_o  = (source == SourceTic) && offer_ready_i;
  assign mark_ready_o = (source == SourceMark) && offer_ready_i;
  assign acq_ready_o  = (source == SourceAcq) && offer_ready_i;
  assign rec_take_o   = (source == SourceDump) && offer_ready_i;
  assign rec_sel_o    = sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
    end else if (tic_valid_i && tic_ready_o) begin
      if (tic_meta_i.last) begin
        lock_q <= 1'b0;
      end else if (tic_meta_i.first) begin
        lock_q <= 1'b1;
      end
    end
  end

  `CPH_ASSERT(OneGrant, $onehot0({tic_ready_o, mark_ready_o, acq_ready_o, rec_take_o}))
  `CPH_ASSERT(OneRead, $onehot0({tic_rd_o.valid, mark_rd_o.valid, acq_rd_o.valid, rec_rd_o.valid}))
  `CPH_ASSERT(ReadOffered, offer_rd_i.valid |-> offer_valid_o)
  `CPH_ASSERT(TakePending, rec_take_o |-> pending_any[rec_sel_o])
  `CPH_ASSERT(DumpHeld, rec_hold_i && !read_q |-> !rec_rd_o.valid && !rec_take_o)
  `CPH_ASSERT(SelectInRange, sel_valid_q |-> (32'(sel_q) < NumChannels))
  `CPH_ASSERT(SelectHeld, read_q && (read_source_q == SourceDump) |-> $stable(rec_sel_o))
  `CPH_ASSERT(LockOnlyTic, lock_q |-> !(mark_ready_o || acq_ready_o || rec_take_o))
  `CPH_ASSUME(TicHeld, (tic_valid_i && !tic_ready_o) |=> tic_valid_i && $stable(tic_meta_i))
  `CPH_ASSUME(MarkHeld, (mark_valid_i && !mark_ready_o) |=> mark_valid_i)
  `CPH_ASSUME(AcqHeld, (acq_valid_i && !acq_ready_o) |=> acq_valid_i)
  `CPH_ASSUME(TicSetStart, (tic_valid_i && !lock_q) |-> tic_meta_i.first)

endmodule
