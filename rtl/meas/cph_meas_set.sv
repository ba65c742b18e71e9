`include "cph_assert.svh"

module cph_meas_set
  import cph_pkg::*;
#(
    parameter  int unsigned NumEngines  = MaxEngines,
    localparam int unsigned NumChannels = NumEngines * NumSlots
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  rx_time_t                      rx_time_i,
    input  logic         [          31:0] index_i,
    input  logic                          pps_i,
    input  logic         [          31:0] residual_i,
    input  logic         [          31:0] skipped_i,
    input  snap_wr_t     [NumEngines-1:0] snap_i,
    output chan_t                         status_sel_o,
    input  loop_status_t                  status_i,
    output logic                          busy_o,
    output logic                          valid_o,
    output rec_meta_t                     meta_o,
    input  logic                          ready_i,
    input  beat_rd_t                      rd_i,
    output logic         [          63:0] beat_o
);

  // Snapshots of slot s for the sample on the bus in cycle V arrive in cycle V + s + L with a
  // fixed engine latency L of 0 to 8, so the window is 17 cycles and a snapshot is taken only if
  // its age minus its slot lies in 0..8. That keeps out the next sample's snapshots.
  localparam int unsigned MaxLatency = 8;
  localparam int unsigned Window = NumSlots + MaxLatency;
  localparam int unsigned AgeWidth = $clog2(Window);
  localparam int unsigned EngWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  localparam int unsigned MaskBits = 36;

  // Records wait in a short queue while their loop status is fetched, deep enough to offer one
  // record per cycle.
  localparam int unsigned QueueDepth = 2 ** $clog2(LoopStatusLatency + 3);
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);

  if (NumChannels > MaskBits) begin : g_size_check
    $error("the capture mask holds at most 36 channels");
  end
  if (LoopStatusLatency < 1) begin : g_latency_check
    $error("the status fetch takes at least one cycle");
  end

  typedef enum logic [1:0] {
    SetIdle,
    SetCapture,
    SetMark,
    SetStream
  } set_state_e;

  typedef logic [NumSlots-1:0] slot_mask_t;

  set_state_e        state_q;
  set_state_e        state_d;

  // set context
  rx_time_t          rx_time_q;
  logic       [31:0] index_q;
  logic              pps_q;
  logic       [31:0] residual_q;
  logic       [31:0] skipped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_time_q  <= '0;
      index_q    <= '0;
      pps_q      <= 1'b0;
      residual_q <= '0;
      skipped_q  <= '0;
    end else if (start_i) begin
      rx_time_q  <= rx_time_i;
      index_q    <= index_i;
      pps_q      <= pps_i;
      residual_q <= pps_i ? residual_i : '0;
      skipped_q  <= skipped_i;
    end
  end

  // capture window
  logic                        capturing;
  logic       [  AgeWidth-1:0] age_q;
  logic       [  AgeWidth-1:0] age;
  logic       [NumEngines-1:0] take;
  slot_mask_t [NumEngines-1:0] mask_q;
  slot_mask_t [NumEngines-1:0] mask_d;

  assign capturing = start_i || (state_q == SetCapture);
  assign age       = start_i ? '0 : age_q;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      take[e] = capturing && snap_i[e].valid && (snap_i[e].slot < SlotWidth'(NumSlots)) &&
          (AgeWidth'(snap_i[e].slot) <= age) &&
          (age - AgeWidth'(snap_i[e].slot) <= AgeWidth'(MaxLatency));
    end
  end

  always_comb begin
    mask_d = start_i ? '0 : mask_q;
    for (int e = 0; e < NumEngines; e++) begin
      if (take[e]) begin
        mask_d[e][snap_i[e].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (capturing) begin
      age_q <= age + AgeWidth'(1);
    end
  end

  // snapshot banks, one register file per engine, whose contents are qualified by the mask
  logic  [NumEngines-1:0] bank_read;
  slot_t                  bank_slot;
  snap_t [NumEngines-1:0] bank_rdata;

  // The bank write is registered because the macros' clock arrives late enough that hold cannot
  // be met on a write straight from the port. The last write of a set is in the mark cycle, at
  // least two cycles before the first bank read.
  logic  [NumEngines-1:0] write_q;
  slot_t [NumEngines-1:0] write_slot_q;
  snap_t [NumEngines-1:0] write_snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (take[e]) begin
        write_slot_q[e] <= snap_i[e].slot;
        write_snap_q[e] <= snap_i[e].snap;
      end
    end
  end

  for (genvar e = 0; e < NumEngines; e++) begin : g_bank
    cph_ram_1r1w #(
        .Width($bits(snap_t)),
        .Depth(NumSlots)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (bank_read[e]),
        .raddr_i(SlotWidth'(bank_slot)),
        .rdata_o(bank_rdata[e]),
        .we_i   (write_q[e]),
        .waddr_i(write_slot_q[e]),
        .wdata_i(write_snap_q[e])
    );

    `CPH_ASSERT(SnapSlotRange, snap_i[e].valid |-> snap_i[e].slot < SlotWidth'(NumSlots))
    `CPH_ASSERT(ReadApartFromWrite, bank_read[e] && write_q[e] |-> write_slot_q[e] != bank_slot)
  end

  // flat mask and record count
  logic [MaskBits-1:0] mask_flat;
  logic [         7:0] set_count;

  always_comb begin
    mask_flat = '0;
    set_count = 8'd1;
    for (int e = 0; e < NumEngines; e++) begin
      for (int s = 0; s < NumSlots; s++) begin
        mask_flat[e*NumSlots+s] = mask_q[e][s];
        set_count = set_count + {7'd0, mask_q[e][s]};
      end
    end
  end

  // channel pick
  slot_mask_t [NumEngines-1:0] pend_q;
  slot_mask_t [NumEngines-1:0] pend_d;
  logic       [NumEngines-1:0] engine_any;
  logic       [ SlotWidth-1:0] slot_first  [NumEngines];
  logic                        pick_valid;
  logic       [  EngWidth-1:0] pick_engine;
  logic       [ SlotWidth-1:0] pick_slot;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      engine_any[e] = |pend_q[e];
      slot_first[e] = '0;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (pend_q[e][s]) begin
          slot_first[e] = SlotWidth'(s);
        end
      end
    end
    pick_valid  = |engine_any;
    pick_engine = '0;
    for (int e = NumEngines - 1; e >= 0; e--) begin
      if (engine_any[e]) begin
        pick_engine = EngWidth'(e);
      end
    end
    pick_slot = slot_first[pick_engine];
  end

  // record queue
  typedef struct packed {
    logic                mark;
    logic                last;
    logic [EngWidth-1:0] engine;
    slot_t               slot;
    chan_t               chan;
  } entry_t;

  entry_t [QueueDepth-1:0] entry_q;
  loop_status_t [QueueDepth-1:0] entry_status_q;
  logic [QueueDepth-1:0] filled_q;
  logic [QueuePtrWidth-1:0] wr_ptr_q;
  logic [QueuePtrWidth-1:0] rd_ptr_q;
  logic [QueuePtrWidth:0] used_q;
  logic [7:0] count_q;
  entry_t head;
  entry_t mark_entry;
  entry_t fetch_entry;
  logic mark_push;
  logic fetch;
  logic [QueuePtrWidth-1:0] fetch_ptr;
  logic pop;
  logic set_done;
  slot_mask_t [NumEngines-1:0] pend_left;

  // The first channel is fetched in the cycle of the mark record, so the queue takes two entries
  // in that cycle. The select goes out in the fetch cycle and the answer comes back
  // LoopStatusLatency cycles later.
  logic [LoopStatusLatency-1:0] ask_q;
  logic [LoopStatusLatency-1:0][QueuePtrWidth-1:0] ask_ptr_q;
  logic answer;
  logic [QueuePtrWidth-1:0] answer_ptr;

  assign head = entry_q[rd_ptr_q];
  assign mark_push = (state_q == SetMark);
  assign fetch = (state_q inside {SetMark, SetStream}) && pick_valid &&
      (used_q < (QueuePtrWidth + 1)'(QueueDepth));
  assign fetch_ptr = wr_ptr_q + QueuePtrWidth'(mark_push);
  assign pop = valid_o && ready_i;
  assign set_done = pop && head.last;

  always_comb begin
    pend_left = pend_q;
    pend_left[pick_engine][pick_slot] = 1'b0;
  end

  always_comb begin
    mark_entry         = '0;
    mark_entry.mark    = 1'b1;
    mark_entry.last    = (set_count == 8'd1);
    fetch_entry        = '0;
    fetch_entry.last   = (pend_left == '0);
    fetch_entry.engine = pick_engine;
    fetch_entry.slot   = pick_slot;
    fetch_entry.chan   = ChanWidth'(pick_engine) * ChanWidth'(NumSlots) + ChanWidth'(pick_slot);
  end

  always_comb begin
    pend_d = pend_q;
    if (state_q == SetCapture && age_q == AgeWidth'(Window - 1)) begin
      pend_d = mask_d;
    end else if (fetch) begin
      pend_d = pend_left;
    end
  end

  assign status_sel_o = fetch_entry.chan;
  assign answer = ask_q[LoopStatusLatency-1];
  assign answer_ptr = ask_ptr_q[LoopStatusLatency-1];

  // entries are qualified by the fill level, so they go without reset
  always_ff @(posedge clk_i) begin
    if (mark_push) begin
      entry_q[wr_ptr_q] <= mark_entry;
    end
    if (fetch) begin
      entry_q[fetch_ptr] <= fetch_entry;
    end
    if (answer) begin
      entry_status_q[answer_ptr] <= status_i;
    end
  end

  // beat read, the register file in the first cycle and the beat select in the second
  logic                        rd_valid_q;
  beat_t                       rd_beat_q;
  logic                        rd_mark_q;
  logic         [EngWidth-1:0] rd_engine_q;
  chan_t                       rd_chan_q;
  loop_status_t                rd_status_q;
  logic         [        63:0] beat_q;

  assign bank_slot = head.slot;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      bank_read[e] = rd_i.valid && !head.mark && (head.engine == EngWidth'(e));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_i.valid) begin
      rd_beat_q   <= rd_i.beat;
      rd_mark_q   <= head.mark;
      rd_engine_q <= head.engine;
      rd_chan_q   <= head.chan;
      rd_status_q <= entry_status_q[rd_ptr_q];
    end
  end

  // mark record
  record_t  mark_rec;
  rec_hdr_t mark_hdr;

  always_comb begin
    mark_hdr                    = '0;
    mark_hdr.rtype              = RecMark;
    mark_hdr.flags[MarkFlagTic] = 1'b1;
    mark_hdr.flags[MarkFlagPps] = pps_q;
    mark_hdr.word               = index_q;
    mark_rec                    = '0;
    mark_rec[0]                 = mark_hdr;
    mark_rec[1]                 = rx_time_q;
    mark_rec[2]                 = {23'd0, pps_q, set_count, residual_q};
    mark_rec[3]                 = 64'(mask_flat);
    mark_rec[4]                 = {32'd0, skipped_q};
  end

  // measurement record
  record_t      meas_rec;
  rec_hdr_t     meas_hdr;
  snap_t        snap;
  loop_status_t status;

  always_comb begin
    snap              = bank_rdata[rd_engine_q];
    status            = rd_status_q;

    meas_hdr          = '0;
    meas_hdr.rtype    = RecMeas;
    meas_hdr.chan     = rd_chan_q;
    meas_hdr.flags[0] = snap.slewing;
    meas_hdr.flags[1] = snap.loop_mode;
    meas_hdr.flags[2] = status.phase_lock;
    meas_hdr.flags[3] = status.code_lock;
    meas_hdr.flags[4] = status.bit_sync || status.sec_sync;
    meas_hdr.word     = snap.epoch;

    meas_rec          = '0;
    meas_rec[0]       = meas_hdr;
    meas_rec[1]       = rx_time_q;
    meas_rec[2]       = {12'd0, snap.chip, snap.code_frac};
    meas_rec[3]       = {snap.carr_cycles, snap.carr_phase};
    meas_rec[4]       = {snap.code_fcw, snap.carr_fcw};
    meas_rec[5]       = {32'd0, status};
    meas_rec[6]       = {32'd0, index_q};
  end

  // beat out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (rd_valid_q) begin
      beat_q <= rd_mark_q ? mark_rec[rd_beat_q] : meas_rec[rd_beat_q];
    end
  end

  assign beat_o = beat_q;

  // state and queue
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SetIdle: begin
        if (start_i) begin
          state_d = SetCapture;
        end
      end
      SetCapture: begin
        if (age_q == AgeWidth'(Window - 1)) begin
          state_d = SetMark;
        end
      end
      SetMark: begin
        state_d = SetStream;
      end
      SetStream: begin
        if (set_done) begin
          state_d = SetIdle;
        end
      end
      default: state_d = SetIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SetIdle;
      mask_q    <= '0;
      pend_q    <= '0;
      count_q   <= '0;
      filled_q  <= '0;
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      used_q    <= '0;
      ask_q     <= '0;
      ask_ptr_q <= '0;
    end else begin
      state_q <= state_d;
      pend_q  <= pend_d;
      if (capturing) begin
        mask_q <= mask_d;
      end
      if (state_q == SetMark) begin
        count_q <= set_count;
      end

      wr_ptr_q <= wr_ptr_q + QueuePtrWidth'(mark_push) + QueuePtrWidth'(fetch);
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + QueuePtrWidth'(1);
      end
      used_q <= used_q + (QueuePtrWidth + 1)'(mark_push) + (QueuePtrWidth + 1)'(fetch) -
          (QueuePtrWidth + 1)'(pop);

      if (pop) begin
        filled_q[rd_ptr_q] <= 1'b0;
      end
      if (mark_push) begin
        filled_q[wr_ptr_q] <= 1'b1;
      end
      if (answer) begin
        filled_q[answer_ptr] <= 1'b1;
      end

      ask_q[0]     <= fetch;
      ask_ptr_q[0] <= fetch_ptr;
      for (int stage = 1; stage < LoopStatusLatency; stage++) begin
        ask_q[stage]     <= ask_q[stage-1];
        ask_ptr_q[stage] <= ask_ptr_q[stage-1];
      end
    end
  end

  assign busy_o  = (state_q != SetIdle);
  assign valid_o = filled_q[rd_ptr_q];

  always_comb begin
    meta_o       = '0;
    meta_o.first = head.mark;
    meta_o.last  = head.last;
    meta_o.count = count_q;
  end

  // assertions
  `CPH_ASSERT(StartWhenIdle, start_i |-> state_q == SetIdle)
  `CPH_ASSUME(ReadWhenValid, rd_i.valid |-> valid_o)
  `CPH_ASSERT(HeadStable, valid_o && !ready_i |=> valid_o && $stable(meta_o) && $stable(head))
  `CPH_ASSERT(ValidOnlyWhenBusy, valid_o |-> busy_o)
  `CPH_ASSERT(QueueInRange, used_q <= (QueuePtrWidth + 1)'(QueueDepth))
  `CPH_ASSERT(MarkQueueEmpty, mark_push |-> used_q == '0)
  `CPH_ASSERT(AnswerOnce, answer |-> !filled_q[answer_ptr])
  `CPH_ASSERT(DoneLast, set_done |-> used_q == (QueuePtrWidth + 1)'(1) && pend_q == '0)
  `CPH_ASSERT(PendOnlyStreaming, (pend_q != '0) |-> state_q inside {SetMark, SetStream})
  `CPH_ASSERT_KNOWN(ValidKnown, valid_o)

  `CPH_COVER(QueueFull, !fetch && pick_valid && state_q == SetStream)
  `CPH_COVER(ReadAtTake, pop && rd_i.valid)

endmodule
