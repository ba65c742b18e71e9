module cph_host_ring
  import cph_pkg::*;
#(
    parameter int unsigned AxiAddrWidth = 40,
    parameter int unsigned IndexWidth   = 24
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             rec_valid_i,
    input  rec_meta_t        rec_meta_i,
    input  rec_type_e        rec_type_i,
    output beat_rd_t         rec_rd_o,
    input  logic      [63:0] rec_beat_i,
    output logic             rec_ready_o,

    input  logic                        ctrl_write_i,
    input  logic                        ctrl_enable_i,
    output logic                        ctrl_enable_o,
    output logic                        restart_o,
    input  logic                        error_flag_i,
    input  logic [          63:0]       base_i,
    input  logic [IndexWidth-1:0]       size_i,
    input  logic [IndexWidth-1:0]       rd_i,
    input  logic                        rd_write_i,
    output logic [IndexWidth-1:0]       wr_o,
    output logic [IndexWidth-1:0]       unread_o,
    output logic [  RecTypes-1:0][31:0] drop_count_o,
    output logic                        error_o,
    output logic                        drop_o,

    output logic [             3:0] awid_o,
    output logic [AxiAddrWidth-1:0] awaddr_o,
    output logic [             7:0] awlen_o,
    output logic [             2:0] awsize_o,
    output logic [             1:0] awburst_o,
    output logic                    awlock_o,
    output logic [             3:0] awcache_o,
    output logic [             2:0] awprot_o,
    output logic                    awvalid_o,
    input  logic                    awready_i,
    output logic [            63:0] wdata_o,
    output logic [             7:0] wstrb_o,
    output logic                    wlast_o,
    output logic                    wvalid_o,
    input  logic                    wready_i,
    input  logic [             1:0] bresp_i,
    input  logic                    bvalid_i,
    output logic                    bready_o
);

  `include "cph_assert.svh"

  localparam int unsigned BufferDepth = 2;
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned TypeWidth = $clog2(RecTypes);
  localparam int unsigned TrackWidth = $clog2(MaxOutstanding);
  localparam int unsigned RecordShift = $clog2(RecBeats * 8);
  localparam logic [1:0] HoldoffCycles = 2'd2;

  typedef struct packed {
    logic  valid;
    beat_t beat;
    logic  index;
  } fetch_t;

  typedef logic [TypeWidth-1:0] type_index_t;
  typedef logic [IndexWidth-1:0] index_t;

  function automatic type_index_t type_index(logic [3:0] rtype);
    unique case (rec_type_e'(rtype))
      RecMeas: return type_index_t'(1);
      RecAcq:  return type_index_t'(2);
      RecMark: return type_index_t'(3);
      default: return type_index_t'(0);
    endcase
  endfunction

  // ring state
  logic                           ctrl_q;
  logic                           stop_q;
  logic                           restart_q;
  logic                           running;
  index_t                         issue_q;
  index_t                         land_q;
  index_t                         wr_q;
  logic        [            15:0] seq_q;
  index_t                         size_last_q;
  logic                           size_small_q;
  index_t                         size_q;
  logic signed [    IndexWidth:0] room_diff_q;
  index_t                         free_q;
  logic        [             1:0] holdoff_q;
  logic        [             1:0] rd_wait_q;
  logic signed [    IndexWidth:0] unread_diff_q;
  index_t                         unread_q;
  logic                           set_active_q;
  logic                           set_accept_q;

  // record buffer, data without reset behind a reset count
  record_t                        buf_data_q    [   BufferDepth];
  logic        [AxiAddrWidth-1:0] buf_addr_q    [   BufferDepth];
  type_index_t                    buf_type_q    [   BufferDepth];
  logic                           buf_hold_q    [   BufferDepth];
  logic                           buf_head_q;
  logic        [             1:0] buf_count_q;
  logic        [             1:0] buf_aw_q;
  logic        [   BeatWidth-1:0] beat_q;
  logic        [     BeatWidth:0] buf_fill_q    [   BufferDepth];
  logic        [            15:0] buf_seq_q     [   BufferDepth];

  // record copy, one beat read per cycle into the entry reserved at acceptance
  logic                           copy_q;
  beat_t                          copy_beat_q;
  logic                           copy_index_q;
  fetch_t                         fetch_q       [RecReadLatency];

  // response tracker
  type_index_t                    track_type_q  [MaxOutstanding];
  logic                           track_hold_q  [MaxOutstanding];
  logic        [  TrackWidth-1:0] track_wr_q;
  logic        [  TrackWidth-1:0] track_rd_q;
  logic        [    TrackWidth:0] outstanding_q;

  logic                           awvalid_q;
  logic        [AxiAddrWidth-1:0] awaddr_q;
  logic                           bready_q;

  assign running = ctrl_q && !stop_q && !restart_q;

  // offer decision
  logic              in_set;
  logic              set_start;
  logic        [7:0] need;
  logic              fits;
  logic              accept;
  logic              room_known;
  logic              decide;
  logic              offer_fire;
  logic              push;
  logic              offer_drop;
  logic              offer_hold;
  type_index_t       offer_type;
  logic              copy_last;

  assign in_set         = set_active_q;
  assign set_start      = rec_meta_i.first && !rec_meta_i.last;
  assign need           = (rec_meta_i.first && (rec_meta_i.count != '0)) ? rec_meta_i.count : 8'd1;
  assign fits           = !size_small_q && ({{(IndexWidth - 8) {1'b0}}, need} <= free_q);
  assign accept         = in_set ? (set_accept_q && running) : (running && fits);
  assign room_known     = (holdoff_q == '0) && (fits || (rd_wait_q == '0));
  assign decide         = !restart_q && !copy_q && (in_set || !running || room_known);
  assign offer_fire     = rec_valid_i && decide && (!accept || (buf_count_q < 2'(BufferDepth)));
  assign push           = offer_fire && accept;
  assign offer_drop     = offer_fire && !accept;
  assign offer_hold     = (in_set || rec_meta_i.first) && !rec_meta_i.last;
  assign offer_type     = type_index(rec_type_i);

  // an accepted record is read from beat 0 in its decision cycle, a dropped one is taken unread
  assign copy_last      = copy_q && (copy_beat_q == BeatWidth'(RecBeats - 1));
  assign rec_rd_o.valid = push || copy_q;
  assign rec_rd_o.beat  = copy_q ? copy_beat_q : '0;
  assign rec_ready_o    = offer_drop || copy_last;

  // aw issue
  logic buf_tail;
  logic buf_aw_index;
  logic aw_commit;
  logic w_fire;
  logic w_pop;
  logic discard;
  logic pop;

  assign buf_tail = buf_head_q ^ buf_count_q[0];
  assign buf_aw_index = buf_head_q ^ buf_aw_q[0];
  assign aw_commit    = (!awvalid_q || awready_i) && (buf_aw_q < buf_count_q) &&
                        (outstanding_q < (TrackWidth + 1)'(MaxOutstanding)) && !stop_q;

  // w stream, only for bursts whose address has been committed and beats that have landed
  fetch_t fetched;
  logic   head_landed;

  assign fetched     = fetch_q[RecReadLatency-1];
  assign head_landed = buf_fill_q[buf_head_q] > {1'b0, beat_q};
  assign wvalid_o    = (buf_count_q != '0) && (buf_aw_q != '0) && head_landed;
  assign wdata_o     = buf_data_q[buf_head_q][beat_q];
  assign wlast_o     = (beat_q == BeatWidth'(RecBeats - 1));
  assign wstrb_o     = '1;
  assign w_fire      = wvalid_o && wready_i;
  assign w_pop       = w_fire && wlast_o;
  assign discard     = stop_q && (buf_count_q != '0) && (buf_aw_q == '0);
  assign pop         = w_pop || discard;

  // responses
  logic        b_fire;
  logic        b_ok;
  logic        b_fail;
  logic        b_drop;
  logic        b_error;
  type_index_t b_type;
  logic        b_hold;
  logic        copying;
  logic        idle;

  assign b_fire  = bvalid_i && bready_q;
  assign b_ok    = !bresp_i[1];
  assign b_type  = track_type_q[track_rd_q];
  assign b_hold  = track_hold_q[track_rd_q];
  assign b_fail  = b_fire && !b_ok;
  assign b_drop  = b_fire && (stop_q || !b_ok);
  assign b_error = b_fail && !stop_q;
  assign idle    = (buf_count_q == '0) && (outstanding_q == '0) && !awvalid_q && !copying;

  always_comb begin
    copying = copy_q;
    for (int k = 0; k < RecReadLatency; k++) begin
      copying = copying || fetch_q[k].valid;
    end
  end

  // pointer steps
  index_t issue_next;
  index_t land_next;

  assign issue_next = (issue_q == size_last_q) ? '0 : issue_q + 1'b1;
  assign land_next  = (land_q == size_last_q) ? '0 : land_q + 1'b1;

  // enable and restart
  logic enable_request;
  logic restart;

  assign enable_request = ctrl_write_i && ctrl_enable_i && (!ctrl_q || stop_q) && !error_flag_i;
  assign restart        = restart_q && idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= 1'b0;
      stop_q       <= 1'b0;
      restart_q    <= 1'b0;
      issue_q      <= '0;
      land_q       <= '0;
      wr_q         <= '0;
      seq_q        <= '0;
      holdoff_q    <= '0;
      rd_wait_q    <= '0;
      set_active_q <= 1'b0;
      set_accept_q <= 1'b0;
    end else begin
      if (ctrl_write_i) begin
        ctrl_q <= ctrl_enable_i;
      end

      // an error response drained after the enabling write keeps the ring stopped
      if (b_fail) begin
        restart_q <= 1'b0;
      end else if (ctrl_write_i && !ctrl_enable_i) begin
        restart_q <= 1'b0;
      end else if (enable_request) begin
        restart_q <= 1'b1;
      end else if (restart) begin
        restart_q <= 1'b0;
      end

      if (holdoff_q != '0) begin
        holdoff_q <= holdoff_q - 1'b1;
      end

      // A new read index reaches free_q two cycles later. A record that does not fit waits for it
      // rather than be dropped, but writes during the wait do not extend it, so that firmware
      // writing RING_RD in every APB access cannot hold records off. The stale room is never more
      // than the real room, because RING_RD only moves towards RING_WR while the ring runs.
      if (rd_wait_q != '0) begin
        rd_wait_q <= rd_wait_q - 1'b1;
      end else if (rd_write_i) begin
        rd_wait_q <= HoldoffCycles;
      end

      // accepted records
      if (push) begin
        issue_q   <= issue_next;
        seq_q     <= seq_q + 16'd1;
        holdoff_q <= HoldoffCycles;
      end

      // TIC set tracking
      if (offer_fire) begin
        if (!in_set && set_start) begin
          set_active_q <= 1'b1;
          set_accept_q <= accept;
        end else if (in_set && rec_meta_i.last) begin
          set_active_q <= 1'b0;
        end
        if (in_set && !accept) begin
          set_accept_q <= 1'b0;
        end
      end

      // landed records
      if (b_fire && !stop_q && b_ok) begin
        land_q <= land_next;
        if (!b_hold) begin
          wr_q <= land_next;
        end
      end
      if (b_error) begin
        stop_q <= 1'b1;
      end

      // a stopped ring returns its issue pointer once drained
      if (stop_q && idle && !restart_q) begin
        issue_q   <= wr_q;
        land_q    <= wr_q;
        holdoff_q <= HoldoffCycles;
      end

      if (restart) begin
        stop_q       <= 1'b0;
        set_accept_q <= 1'b0;
        issue_q      <= '0;
        land_q       <= '0;
        wr_q         <= '0;
        seq_q        <= '0;
        holdoff_q    <= HoldoffCycles;
      end
    end
  end

  // room and unread, two cycles behind the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q        <= '0;
      size_last_q   <= '0;
      size_small_q  <= 1'b1;
      room_diff_q   <= '0;
      free_q        <= '0;
      unread_diff_q <= '0;
      unread_q      <= '0;
    end else begin
      size_q        <= size_i;
      size_last_q   <= size_i - 1'b1;
      size_small_q  <= (size_i < IndexWidth'(2));
      room_diff_q   <= $signed({1'b0, rd_i}) - $signed({1'b0, issue_q});
      unread_diff_q <= $signed({1'b0, wr_q}) - $signed({1'b0, rd_i});

      if (room_diff_q > 0) begin
        free_q <= index_t'(room_diff_q - (IndexWidth + 1)'(1));
      end else begin
        free_q <= index_t'($signed({1'b0, size_last_q}) + room_diff_q);
      end

      if (unread_diff_q < 0) begin
        unread_q <= index_t'(unread_diff_q + $signed({1'b0, size_q}));
      end else begin
        unread_q <= index_t'(unread_diff_q);
      end

      // both indices return to zero at a restart
      if (restart) begin
        unread_diff_q <= '0;
        unread_q      <= '0;
      end
    end
  end

  // record buffer, the sequence number goes into the header beat as it lands
  logic [63:0] fetch_data;

  always_comb begin
    fetch_data = rec_beat_i;
    if (fetched.beat == '0) begin
      fetch_data[31:16] = buf_seq_q[fetched.index];
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      buf_addr_q[buf_tail] <= base_i[AxiAddrWidth-1:0] + (AxiAddrWidth'(issue_q) << RecordShift);
      buf_type_q[buf_tail] <= offer_type;
      buf_hold_q[buf_tail] <= offer_hold;
      buf_seq_q[buf_tail]  <= seq_q;
    end
    if (fetched.valid) begin
      buf_data_q[fetched.index][fetched.beat] <= fetch_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q       <= 1'b0;
      copy_beat_q  <= '0;
      copy_index_q <= 1'b0;
      for (int k = 0; k < RecReadLatency; k++) begin
        fetch_q[k] <= '0;
      end
      for (int k = 0; k < BufferDepth; k++) begin
        buf_fill_q[k] <= '0;
      end
    end else begin
      if (push) begin
        copy_q       <= 1'b1;
        copy_beat_q  <= beat_t'(1);
        copy_index_q <= buf_tail;
      end else if (copy_q) begin
        copy_q      <= !copy_last;
        copy_beat_q <= copy_beat_q + 1'b1;
      end

      fetch_q[0].valid <= rec_rd_o.valid;
      fetch_q[0].beat  <= rec_rd_o.beat;
      fetch_q[0].index <= push ? buf_tail : copy_index_q;
      for (int k = 1; k < RecReadLatency; k++) begin
        fetch_q[k] <= fetch_q[k-1];
      end

      if (push) begin
        buf_fill_q[buf_tail] <= '0;
      end
      if (fetched.valid) begin
        buf_fill_q[fetched.index] <= buf_fill_q[fetched.index] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_head_q  <= 1'b0;
      buf_count_q <= '0;
      buf_aw_q    <= '0;
      beat_q      <= '0;
    end else begin
      buf_count_q <= buf_count_q + 2'(push) - 2'(pop);
      buf_aw_q    <= buf_aw_q + 2'(aw_commit) - 2'(w_pop);
      if (pop) begin
        buf_head_q <= !buf_head_q;
      end
      if (w_fire) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // address channel and response tracker
  always_ff @(posedge clk_i) begin
    if (aw_commit) begin
      track_type_q[track_wr_q] <= buf_type_q[buf_aw_index];
      track_hold_q[track_wr_q] <= buf_hold_q[buf_aw_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q     <= 1'b0;
      awaddr_q      <= '0;
      bready_q      <= 1'b0;
      track_wr_q    <= '0;
      track_rd_q    <= '0;
      outstanding_q <= '0;
    end else begin
      bready_q <= 1'b1;
      if (aw_commit) begin
        awvalid_q  <= 1'b1;
        awaddr_q   <= buf_addr_q[buf_aw_index];
        track_wr_q <= track_wr_q + 1'b1;
      end else if (awready_i) begin
        awvalid_q <= 1'b0;
      end
      if (b_fire) begin
        track_rd_q <= track_rd_q + 1'b1;
      end
      outstanding_q <= outstanding_q + (TrackWidth + 1)'(aw_commit) - (TrackWidth + 1)'(b_fire);
    end
  end

  assign awid_o    = '0;
  assign awaddr_o  = awaddr_q;
  assign awlen_o   = 8'(RecBeats - 1);
  assign awsize_o  = 3'd3;
  assign awburst_o = 2'b01;
  assign awlock_o  = 1'b0;
  assign awcache_o = 4'b0011;
  assign awprot_o  = 3'b000;
  assign awvalid_o = awvalid_q;
  assign bready_o  = bready_q;

  // EXOKAY counts as OKAY, and the ring base is cut to the bus width
  logic unused;
  assign unused = ^{bresp_i[0], base_i[63:AxiAddrWidth]};

  // drop counters
  logic [RecTypes-1:0][31:0] drop_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else if (restart) begin
      drop_count_q <= '0;
    end else begin
      for (int t = 0; t < RecTypes; t++) begin
        drop_count_q[t] <= drop_count_q[t] +
                           32'(offer_drop && (offer_type == type_index_t'(t))) +
                           32'(discard && (buf_type_q[buf_head_q] == type_index_t'(t))) +
                           32'(b_drop && (b_type == type_index_t'(t)));
      end
    end
  end

  assign ctrl_enable_o = ctrl_q;
  assign restart_o     = restart;
  assign wr_o          = wr_q;
  assign unread_o      = unread_q;
  assign drop_count_o  = drop_count_q;
  assign error_o       = b_fail;
  assign drop_o        = offer_drop || discard || b_drop;

  // axi handshakes
  `CPH_ASSERT(AwHeld, (awvalid_o && !awready_i) |=> awvalid_o && $stable(awaddr_o))
  `CPH_ASSERT(WHeld, (wvalid_o && !wready_i) |=> wvalid_o && $stable(wdata_o) && $stable(wlast_o))
  `CPH_ASSERT(AwAligned, awvalid_o |-> (awaddr_o[RecordShift-1:0] == '0))
  `CPH_ASSUME(BOnlyOutstanding, bvalid_i |-> (outstanding_q != '0))

  // buffer and tracker
  `CPH_ASSERT(BufferNoOverflow, push |-> (buf_count_q < 2'(BufferDepth)))
  `CPH_ASSERT(BufferAwBelowCount, buf_aw_q <= buf_count_q)
  `CPH_ASSERT(OutstandingLimit, outstanding_q <= (TrackWidth + 1)'(MaxOutstanding))
  `CPH_ASSERT(BeatZeroAtIdle, (buf_count_q == '0) |-> (beat_q == '0))
  `CPH_ASSERT(NoIssueStopped, aw_commit |-> !stop_q)
  `CPH_ASSERT(NoPushStopped, push |-> running)
  `CPH_ASSERT(RdWaitLimit, rd_wait_q <= HoldoffCycles)
  `CPH_ASSERT(FetchOtherEntry, (push && fetched.valid) |-> (fetched.index != buf_tail))
  for (genvar k = 0; k < BufferDepth; k++) begin : g_fill_check
    `CPH_ASSERT(FillInRange, buf_fill_q[k] <= (BeatWidth + 1)'(RecBeats))
  end

  // record stream
  `CPH_ASSUME(SetOrdered, (rec_valid_i && set_active_q && !copy_q) |-> !rec_meta_i.first)
  `CPH_ASSUME(RecordTyped, rec_valid_i |-> (rec_type_i inside {RecDump, RecMeas, RecAcq, RecMark}))
  `CPH_ASSUME(HeldWhileRead, copy_q |-> rec_valid_i && $stable(rec_meta_i) && $stable(rec_type_i))
  `CPH_ASSERT(SetWholeOrNothing, (push && in_set) |-> set_accept_q)
  `CPH_ASSERT(ReadWhileCopy, copy_q |-> rec_rd_o.valid && !push)
  `CPH_ASSERT_KNOWN(AwValidKnown, awvalid_o)
  `CPH_ASSERT_KNOWN(WValidKnown, wvalid_o)

  // drops and errors
  `CPH_COVER(RingFullDrop, offer_fire && running && !in_set && !set_start && !fits)
  `CPH_COVER(TicSetDropped, offer_fire && running && !in_set && set_start && !fits)
  `CPH_COVER(AxiErrorResponse, b_error)
  `CPH_COVER(ErrorDrain, b_fire && stop_q)

endmodule
