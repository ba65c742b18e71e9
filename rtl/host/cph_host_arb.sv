module cph_host_arb
  import cph_pkg::*;
#(
    parameter  int unsigned NumEngines  = MaxEngines,
    localparam int unsigned NumChannels = NumEngines * NumSlots
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                          tic_valid_i,
    output logic                          tic_ready_o,
    input  rec_stream_t                   tic_rec_i,
    input  logic                          mark_valid_i,
    output logic                          mark_ready_o,
    input  rec_stream_t                   mark_rec_i,
    input  logic                          acq_valid_i,
    output logic                          acq_ready_o,
    input  rec_stream_t                   acq_rec_i,
    input  logic        [NumChannels-1:0] rec_pending_i,
    output chan_t                         rec_sel_o,
    output logic                          rec_take_o,
    input  mbox_entry_t                   rec_entry_i,

    output logic        rec_valid_o,
    input  logic        rec_ready_i,
    output rec_stream_t rec_o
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
      e = (32'(rr_q) + 32'(k) < NumEngines) ? 32'(rr_q) + 32'(k) : 32'(rr_q) + 32'(k) - NumEngines;
      if (engine_any[e]) begin
        cand_valid  = 1'b1;
        cand_engine = EngineBits'(e);
        cand_chan   = chan_t'(e * NumSlots) + chan_t'(engine_slot[e]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q         <= '0;
      sel_q        <= '0;
      sel_engine_q <= '0;
      sel_valid_q  <= 1'b0;
    end else begin
      sel_q        <= cand_chan;
      sel_engine_q <= cand_engine;
      sel_valid_q  <= cand_valid;
      if (rec_take_o) begin
        rr_q <= (32'(sel_engine_q) == NumEngines - 1) ? '0 : sel_engine_q + 1'b1;
      end
    end
  end

  // dump record from the mailbox entry
  rec_stream_t dump_rec;
  rec_hdr_t    dump_hdr;
  logic        dump_valid;

  assign dump_valid = sel_valid_q && pending_any[sel_q];

  always_comb begin
    dump_hdr         = '0;
    dump_hdr.word    = rec_entry_i.hdr.epoch;
    dump_hdr.flags   = rec_entry_i.hdr.flags;
    dump_hdr.chan    = sel_q;
    dump_hdr.rtype   = RecDump;

    dump_rec         = '0;
    dump_rec.first   = 1'b1;
    dump_rec.last    = 1'b1;
    dump_rec.count   = 8'd1;
    dump_rec.data[0] = dump_hdr;
    dump_rec.data[1] = rec_entry_i.hdr.rx_time;
    for (int k = 0; k < NumSums; k++) begin
      dump_rec.data[2+k] = rec_entry_i.sums[k];
    end
  end

  // source priority, held on the TIC source for a whole set
  logic    lock_q;
  source_e source;

  always_comb begin
    if (lock_q) begin
      source = tic_valid_i ? SourceTic : SourceNone;
    end else if (tic_valid_i) begin
      source = SourceTic;
    end else if (mark_valid_i) begin
      source = SourceMark;
    end else if (acq_valid_i) begin
      source = SourceAcq;
    end else if (dump_valid) begin
      source = SourceDump;
    end else begin
      source = SourceNone;
    end
  end

  function automatic rec_stream_t single(rec_stream_t rec);
    rec_stream_t out;
    out       = rec;
    out.first = 1'b1;
    out.last  = 1'b1;
    out.count = 8'd1;
    return out;
  endfunction

  always_comb begin
    unique case (source)
      SourceTic:  rec_o = tic_rec_i;
      SourceMark: rec_o = single(mark_rec_i);
      SourceAcq:  rec_o = single(acq_rec_i);
      SourceDump: rec_o = dump_rec;
      default:    rec_o = dump_rec;
    endcase
  end

  assign rec_valid_o  = (source != SourceNone);
  assign tic_ready_o  = (source == SourceTic) && rec_ready_i;
  assign mark_ready_o = (source == SourceMark) && rec_ready_i;
  assign acq_ready_o  = (source == SourceAcq) && rec_ready_i;
  assign rec_take_o   = (source == SourceDump) && rec_ready_i;
  assign rec_sel_o    = sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
    end else if (tic_valid_i && tic_ready_o) begin
      if (tic_rec_i.last) begin
        lock_q <= 1'b0;
      end else if (tic_rec_i.first) begin
        lock_q <= 1'b1;
      end
    end
  end

  `CPH_ASSERT(OneGrant, $onehot0({tic_ready_o, mark_ready_o, acq_ready_o, rec_take_o}))
  `CPH_ASSERT(TakePending, rec_take_o |-> pending_any[rec_sel_o])
  `CPH_ASSERT(SelectInRange, sel_valid_q |-> (32'(sel_q) < NumChannels))
  `CPH_ASSERT(LockOnlyTic, lock_q |-> !(mark_ready_o || acq_ready_o || rec_take_o))
  `CPH_ASSUME(TicHeld, (tic_valid_i && !tic_ready_o) |=> tic_valid_i && $stable(tic_rec_i))
  `CPH_ASSUME(MarkHeld, (mark_valid_i && !mark_ready_o) |=> mark_valid_i && $stable(mark_rec_i))
  `CPH_ASSUME(AcqHeld, (acq_valid_i && !acq_ready_o) |=> acq_valid_i && $stable(acq_rec_i))
  `CPH_ASSUME(TicSetStart, (tic_valid_i && !lock_q) |-> tic_rec_i.first)

endmodule
