`include "cph_assert.svh"

module cph_meas_set
  import cph_pkg::*;
#(
    parameter  int unsigned NumEngines  = MaxEngines,
    localparam int unsigned NumChannels = NumEngines * NumSlots
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  rx_time_t                       rx_time_i,
    input  logic         [           31:0] index_i,
    input  logic                           pps_i,
    input  logic         [           31:0] residual_i,
    input  logic         [           31:0] skipped_i,
    input  snap_wr_t     [ NumEngines-1:0] snap_i,
    input  loop_status_t [NumChannels-1:0] loop_status_i,
    output logic                           busy_o,
    output logic                           valid_o,
    input  logic                           ready_i,
    output rec_stream_t                    rec_o
);

  // Snapshots of slot s for the sample on the bus in cycle V arrive in cycle V + s + L with a
  // fixed engine latency L of 0 to 8, so the window is 17 cycles and a snapshot is taken only if
  // its age minus its slot lies in 0..8. That keeps out the next sample's snapshots.
  localparam int unsigned MaxLatency = 8;
  localparam int unsigned Window = NumSlots + MaxLatency;
  localparam int unsigned AgeWidth = $clog2(Window);
  localparam int unsigned EngWidth = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  localparam int unsigned MaskBits = 36;

  if (NumChannels > MaskBits) begin : g_size_check
    $error("the capture mask holds at most 36 channels");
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

  // snapshot banks
  // One flop array per engine keeps each under the array size limit. The contents are qualified
  // by the mask, so they go without reset.
  logic  [ SlotWidth-1:0] sel_slot_q;
  snap_t [NumEngines-1:0] bank_read;

  for (genvar e = 0; e < NumEngines; e++) begin : g_bank
    snap_t [NumSlots-1:0] bank_q;

    always_ff @(posedge clk_i) begin
      if (take[e]) begin
        bank_q[snap_i[e].slot] <= snap_i[e].snap;
      end
    end

    assign bank_read[e] = bank_q[sel_slot_q];

    `CPH_ASSERT(SnapSlotRange, snap_i[e].valid |-> snap_i[e].slot < SlotWidth'(NumSlots))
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

  // output stages
  logic                       out_valid_q;
  rec_stream_t                out_q;
  logic                       out_load;
  logic                       sel_valid_q;
  logic        [EngWidth-1:0] sel_engine_q;
  chan_t                      sel_chan_q;
  logic                       sel_load;
  logic        [         7:0] count_q;
  logic                       set_done;

  assign out_load = !out_valid_q || ready_i;
  assign sel_load = (state_q == SetMark) || ((state_q == SetStream) && (!sel_valid_q || out_load));
  assign set_done = out_valid_q && ready_i && out_q.last;

  always_comb begin
    pend_d = pend_q;
    if (state_q == SetCapture && age_q == AgeWidth'(Window - 1)) begin
      pend_d = mask_d;
    end else if (sel_load && pick_valid) begin
      pend_d[pick_engine][pick_slot] = 1'b0;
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
    snap              = bank_read[sel_engine_q];
    status            = loop_status_i[sel_chan_q];

    meas_hdr          = '0;
    meas_hdr.rtype    = RecMeas;
    meas_hdr.chan     = sel_chan_q;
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

  // state and stages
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
      state_q      <= SetIdle;
      mask_q       <= '0;
      pend_q       <= '0;
      count_q      <= '0;
      sel_valid_q  <= 1'b0;
      sel_engine_q <= '0;
      sel_slot_q   <= '0;
      sel_chan_q   <= '0;
      out_valid_q  <= 1'b0;
      out_q        <= '0;
    end else begin
      state_q <= state_d;
      pend_q  <= pend_d;
      if (capturing) begin
        mask_q <= mask_d;
      end

      if (sel_load) begin
        sel_valid_q <= pick_valid;
        if (pick_valid) begin
          sel_engine_q <= pick_engine;
          sel_slot_q   <= pick_slot;
          sel_chan_q   <= ChanWidth'(pick_engine) * ChanWidth'(NumSlots) + ChanWidth'(pick_slot);
        end
      end

      if (state_q == SetMark) begin
        count_q     <= set_count;
        out_valid_q <= 1'b1;
        out_q.first <= 1'b1;
        out_q.last  <= (set_count == 8'd1);
        out_q.count <= set_count;
        out_q.data  <= mark_rec;
      end else if (state_q == SetStream && out_load) begin
        out_valid_q <= sel_valid_q;
        out_q.first <= 1'b0;
        out_q.last  <= !pick_valid;
        out_q.count <= count_q;
        out_q.data  <= meas_rec;
      end
    end
  end

  assign busy_o  = (state_q != SetIdle);
  assign valid_o = out_valid_q;
  assign rec_o   = out_q;

  // assertions
  `CPH_ASSERT(StartWhenIdle, start_i |-> state_q == SetIdle)
  `CPH_ASSERT(OutStable, out_valid_q && !ready_i |=> out_valid_q && $stable(out_q))
  `CPH_ASSERT(OutOnlyWhenBusy, out_valid_q |-> busy_o)
  `CPH_ASSERT(MarkSlotFree, state_q == SetMark |-> !out_valid_q && !sel_valid_q)
  `CPH_ASSERT(PendOnlyStreaming, (pend_q != '0) |-> state_q inside {SetMark, SetStream})
  `CPH_ASSERT_KNOWN(ValidKnown, out_valid_q)

endmodule
