`include "cph_assert.svh"

module cph_ring_fv
  import cph_pkg::*;
#(
    parameter int unsigned RingSize    = 8,
    parameter int unsigned BLatency    = 8,
    parameter int unsigned DecideLimit = 29,
    parameter int unsigned IssueLimit  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        tic_start_i,
    input logic  [1:0] tic_count_i,
    input logic        tic_gap_i,
    input logic  [3:0] tic_tag_i,
    input logic        mark_new_i,
    input logic  [3:0] mark_tag_i,
    input logic        acq_new_i,
    input logic  [3:0] acq_tag_i,
    input logic        dump_i,
    input slot_t       dump_slot_i,
    input logic  [3:0] entry_tag_i,

    input logic fw_ctrl_i,
    input logic fw_enable_i,
    input logic fw_rd_i,
    input logic fw_rd_all_i,
    input logic fw_clear_i,

    input logic       awready_i,
    input logic       wready_i,
    input logic       bvalid_i,
    input logic [1:0] bresp_i,

    input logic pick_i
);

  localparam int unsigned NumEngines = 1;
  localparam int unsigned NumChannels = NumEngines * NumSlots;
  localparam int unsigned IndexWidth = 8;
  localparam int unsigned AxiAddrWidth = 16;
  localparam logic [63:0] RingBase = 64'h0000_0000_0000_2C40;
  localparam int unsigned AgeWidth = $clog2(BLatency + 1);
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned CalmWidth = $clog2(DecideLimit + IssueLimit + 2);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [3:0] count_t;

  localparam index_t RingSlots = index_t'(RingSize);
  localparam index_t LastSlot = index_t'(RingSize - 1);

  function automatic index_t next_slot(index_t slot);
    return (slot == LastSlot) ? '0 : slot + 1'b1;
  endfunction

  // slot inside the circular range [from, to)
  function automatic logic in_range(index_t slot, index_t from, index_t to);
    if (from <= to) begin
      return (slot >= from) && (slot < to);
    end
    return (slot >= from) || (slot < to);
  endfunction

  // Record contents vary only in the tag, type, channel, flag and beat-index fields. The other
  // bits are constant, so that yosys folds them out of the record buffer.
  typedef struct packed {
    rec_type_e  rtype;
    logic [3:0] tag;
    logic [5:0] flags;
    chan_t      chan;
  } desc_t;

  function automatic record_t fill(desc_t desc);
    record_t data;
    for (int b = 1; b < RecBeats; b++) begin
      data[b] = {52'h0, 4'(desc.rtype), desc.tag, 4'(b)};
    end
    data[0] = {24'h0, desc.tag, 4'h0, 16'hFFFF, desc.flags, desc.chan, desc.rtype};
    return data;
  endfunction

  function automatic record_t with_seq(record_t data, logic [15:0] seq);
    record_t out;
    out           = data;
    out[0][31:16] = seq;
    return out;
  endfunction

  function automatic desc_t describe(rec_type_e rtype, logic [3:0] tag, logic [5:0] flags,
                                     chan_t chan);
    desc_t desc;
    desc.rtype = rtype;
    desc.tag   = tag;
    desc.flags = flags;
    desc.chan  = chan;
    return desc;
  endfunction

  // TIC set source
  logic            tic_valid_q;
  logic            tic_busy_q;
  logic            tic_first_q;
  logic      [1:0] tic_left_q;
  logic      [7:0] tic_count_q;
  logic      [1:0] tic_index_q;
  logic      [3:0] tic_tag_q;
  logic            tic_ready;
  logic            tic_done;
  logic      [1:0] tic_count;
  rec_meta_t       tic_meta;
  desc_t           tic_desc;

  assign tic_done  = tic_valid_q && tic_ready;
  assign tic_count = (tic_count_i == 2'd0) ? 2'd1 : tic_count_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tic_valid_q <= 1'b0;
      tic_busy_q  <= 1'b0;
      tic_first_q <= 1'b0;
      tic_left_q  <= '0;
      tic_count_q <= '0;
      tic_index_q <= '0;
      tic_tag_q   <= '0;
    end else if (!tic_busy_q) begin
      if (tic_start_i) begin
        tic_valid_q <= 1'b1;
        tic_busy_q  <= 1'b1;
        tic_first_q <= 1'b1;
        tic_left_q  <= tic_count - 2'd1;
        tic_count_q <= 8'(tic_count);
        tic_index_q <= '0;
        tic_tag_q   <= tic_tag_i;
      end
    end else if (tic_done && tic_left_q == '0) begin
      tic_valid_q <= 1'b0;
      tic_busy_q  <= 1'b0;
    end else if (tic_done || !tic_valid_q) begin
      tic_valid_q <= !tic_gap_i;
      tic_tag_q   <= tic_tag_i;
      if (tic_done) begin
        tic_first_q <= 1'b0;
        tic_left_q  <= tic_left_q - 2'd1;
        tic_index_q <= tic_index_q + 2'd1;
      end
    end
  end

  always_comb begin
    tic_meta.first = tic_first_q;
    tic_meta.last  = (tic_left_q == '0);
    tic_meta.count = tic_count_q;
    if (tic_first_q) begin
      tic_desc = describe(RecMark, tic_tag_q, 6'b000001, '0);
    end else begin
      tic_desc = describe(RecMeas, tic_tag_q, 6'b000000, chan_t'(tic_index_q));
    end
  end

  // single-record sources
  logic        mark_valid_q;
  logic  [3:0] mark_tag_q;
  logic        mark_ready;
  desc_t       mark_desc;
  logic        acq_valid_q;
  logic  [3:0] acq_tag_q;
  logic        acq_ready;
  desc_t       acq_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= 1'b0;
      mark_tag_q   <= '0;
      acq_valid_q  <= 1'b0;
      acq_tag_q    <= '0;
    end else begin
      if (!mark_valid_q || mark_ready) begin
        mark_valid_q <= mark_new_i;
        mark_tag_q   <= mark_tag_i;
      end
      if (!acq_valid_q || acq_ready) begin
        acq_valid_q <= acq_new_i;
        acq_tag_q   <= acq_tag_i;
      end
    end
  end

  assign mark_desc = describe(RecMark, mark_tag_q, 6'b000000, '0);
  assign acq_desc  = describe(RecAcq, acq_tag_q, 6'b000001, '0);

  // Mailbox flags, set by a dump and cleared by the take. An entry may change until the first
  // beat read of its record and then holds until the take, and a dump during the read leaves the
  // flag set after the take.
  logic     [NumChannels-1:0] pending_q;
  chan_t                      rec_sel;
  beat_rd_t                   rec_rd;
  logic                       rec_take;
  logic                       claim_q;
  logic                       claim_dump_q;
  logic     [            3:0] claim_tag_q;
  logic     [            3:0] dump_tag;
  desc_t                      dump_desc;

  assign dump_tag  = claim_q ? claim_tag_q : entry_tag_i;
  assign dump_desc = describe(RecDump, dump_tag, {2'b00, dump_tag}, rec_sel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      claim_q      <= 1'b0;
      claim_dump_q <= 1'b0;
      claim_tag_q  <= '0;
    end else begin
      if (rec_rd.valid && !claim_q && !rec_take) begin
        claim_q      <= 1'b1;
        claim_dump_q <= 1'b0;
        claim_tag_q  <= entry_tag_i;
      end else if (rec_take) begin
        claim_q <= 1'b0;
      end
      if (dump_i && (claim_q || rec_rd.valid) && 32'(dump_slot_i) == 32'(rec_sel) && !rec_take) begin
        claim_dump_q <= 1'b1;
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (dump_i && 32'(dump_slot_i) == c) begin
          pending_q[c] <= 1'b1;
        end else if (rec_take && 32'(rec_sel) == c) begin
          pending_q[c] <= claim_q && claim_dump_q;
        end
      end
    end
  end

  // Beat reads of every source return RecReadLatency cycles later. A source that was not read
  // returns a beat with its tag inverted, so a wrong return select shows in the data.
  typedef struct packed {
    logic       valid;
    logic [1:0] source;
    desc_t      desc;
    beat_t      beat;
  } stage_t;

  beat_rd_t                      tic_rd;
  beat_rd_t                      mark_rd;
  beat_rd_t                      acq_rd;
  stage_t                        read_now;
  stage_t   [RecReadLatency-1:0] stage_q;
  stage_t                        stage_out;
  logic     [              63:0] tic_beat;
  logic     [              63:0] mark_beat;
  logic     [              63:0] acq_beat;
  logic     [              63:0] dump_beat;

  always_comb begin
    read_now = '0;
    if (tic_rd.valid) begin
      read_now.valid  = 1'b1;
      read_now.source = 2'd0;
      read_now.desc   = tic_desc;
      read_now.beat   = tic_rd.beat;
    end else if (mark_rd.valid) begin
      read_now.valid  = 1'b1;
      read_now.source = 2'd1;
      read_now.desc   = mark_desc;
      read_now.beat   = mark_rd.beat;
    end else if (acq_rd.valid) begin
      read_now.valid  = 1'b1;
      read_now.source = 2'd2;
      read_now.desc   = acq_desc;
      read_now.beat   = acq_rd.beat;
    end else if (rec_rd.valid) begin
      read_now.valid  = 1'b1;
      read_now.source = 2'd3;
      read_now.desc   = dump_desc;
      read_now.beat   = rec_rd.beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= read_now;
      for (int k = 1; k < RecReadLatency; k++) begin
        stage_q[k] <= stage_q[k-1];
      end
    end
  end

  function automatic logic [63:0] beat_of(stage_t stage, logic [1:0] source);
    desc_t   desc;
    record_t data;
    desc = stage.desc;
    if (stage.source != source) begin
      desc.tag = ~desc.tag;
    end
    data = fill(desc);
    return data[stage.beat];
  endfunction

  assign stage_out = stage_q[RecReadLatency-1];
  assign tic_beat  = beat_of(stage_out, 2'd0);
  assign mark_beat = beat_of(stage_out, 2'd1);
  assign acq_beat  = beat_of(stage_out, 2'd2);
  assign dump_beat = beat_of(stage_out, 2'd3);

  // Firmware makes one register write per APB transfer of two cycles. It clears RING_RD before it
  // enables the ring and rewrites the same value until the first record of the new period, so that
  // the read index never lies ahead of the write index.
  logic   fw_busy_q;
  logic   fw_free;
  logic   enabling;
  logic   ctrl_write;
  logic   rd_write;
  logic   status_clear;
  logic   error_flag_q;
  index_t rd_q;
  index_t rd_next;
  logic   ctrl_enable;
  index_t wr;
  logic   fresh_q;
  logic   stopped_q;

  assign fw_free      = !fw_busy_q;
  assign enabling     = fw_enable_i && (!ctrl_enable || stopped_q);
  assign ctrl_write   = fw_free && fw_ctrl_i && !(enabling && rd_q != '0);
  assign rd_write     = fw_free && !fw_ctrl_i && fw_rd_i;
  assign status_clear = fw_free && !fw_ctrl_i && !fw_rd_i && fw_clear_i;

  always_comb begin
    if (fresh_q) begin
      rd_next = rd_q;
    end else if (fw_rd_all_i) begin
      rd_next = (!ctrl_enable || stopped_q) ? '0 : wr;
    end else begin
      rd_next = (rd_q == wr) ? rd_q : next_slot(rd_q);
    end
  end

  logic   ring_error;
  index_t rd_prev_q;
  index_t rd_prev2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_busy_q    <= 1'b0;
      rd_q         <= '0;
      rd_prev_q    <= '0;
      rd_prev2_q   <= '0;
      error_flag_q <= 1'b0;
    end else begin
      fw_busy_q    <= ctrl_write || rd_write || status_clear;
      error_flag_q <= ring_error || (error_flag_q && !status_clear);
      rd_prev_q    <= rd_q;
      rd_prev2_q   <= rd_prev_q;
      if (rd_write) begin
        rd_q <= rd_next;
      end
    end
  end

  // record path
  logic             rec_valid;
  rec_meta_t        rec;
  rec_type_e        rec_type;
  beat_rd_t         rec_read;
  logic      [63:0] rec_beat;
  logic             rec_ready;

  cph_host_arb #(
      .NumEngines(NumEngines)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tic_valid_i  (tic_valid_q),
      .tic_meta_i   (tic_meta),
      .tic_rd_o     (tic_rd),
      .tic_beat_i   (tic_beat),
      .tic_ready_o  (tic_ready),
      .mark_valid_i (mark_valid_q),
      .mark_rd_o    (mark_rd),
      .mark_beat_i  (mark_beat),
      .mark_ready_o (mark_ready),
      .acq_valid_i  (acq_valid_q),
      .acq_rd_o     (acq_rd),
      .acq_beat_i   (acq_beat),
      .acq_ready_o  (acq_ready),
      .rec_pending_i(pending_q),
      .rec_hold_i   (1'b0),
      .rec_sel_o    (rec_sel),
      .rec_rd_o     (rec_rd),
      .rec_beat_i   (dump_beat),
      .rec_take_o   (rec_take),
      .offer_valid_o(rec_valid),
      .offer_meta_o (rec),
      .offer_type_o (rec_type),
      .offer_rd_i   (rec_read),
      .offer_beat_o (rec_beat),
      .offer_ready_i(rec_ready)
  );

  logic [AxiAddrWidth-1:0]       awaddr;
  logic [             7:0]       awlen;
  logic [             2:0]       awsize;
  logic [             1:0]       awburst;
  logic                          awvalid;
  logic [            63:0]       wdata;
  logic [             7:0]       wstrb;
  logic                          wlast;
  logic                          wvalid;
  logic                          bready;
  logic [    RecTypes-1:0][31:0] drop_count;

  cph_host_ring #(
      .AxiAddrWidth(AxiAddrWidth),
      .IndexWidth  (IndexWidth)
  ) u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rec_valid_i  (rec_valid),
      .rec_meta_i   (rec),
      .rec_type_i   (rec_type),
      .rec_rd_o     (rec_read),
      .rec_beat_i   (rec_beat),
      .rec_ready_o  (rec_ready),
      .ctrl_write_i (ctrl_write),
      .ctrl_enable_i(fw_enable_i),
      .ctrl_enable_o(ctrl_enable),
      .restart_o    (),
      .error_flag_i (error_flag_q),
      .base_i       (RingBase),
      .size_i       (RingSlots),
      .rd_i         (rd_q),
      .rd_write_i   (rd_write),
      .wr_o         (wr),
      .unread_o     (),
      .drop_count_o (drop_count),
      .error_o      (ring_error),
      .drop_o       (),
      .awid_o       (),
      .awaddr_o     (awaddr),
      .awlen_o      (awlen),
      .awsize_o     (awsize),
      .awburst_o    (awburst),
      .awlock_o     (),
      .awcache_o    (),
      .awprot_o     (),
      .awvalid_o    (awvalid),
      .awready_i    (awready_i),
      .wdata_o      (wdata),
      .wstrb_o      (wstrb),
      .wlast_o      (wlast),
      .wvalid_o     (wvalid),
      .wready_i     (wready_i),
      .bresp_i      (bresp_i),
      .bvalid_i     (bvalid_i),
      .bready_o     (bready)
  );

  // bus handshakes
  logic aw_fire;
  logic w_fire;
  logic w_done;
  logic b_fire;
  logic b_error;
  logic aw_wait_q;
  logic aw_new;

  assign aw_fire = awvalid && awready_i;
  assign w_fire  = wvalid && wready_i;
  assign w_done  = w_fire && wlast;
  assign b_fire  = bvalid_i && bready;
  assign b_error = b_fire && bresp_i[1];
  assign aw_new  = awvalid && !aw_wait_q;

  // slave bookkeeping: bursts with an address, with data, and their response ages
  count_t                                    aw_open_q;
  count_t                                    w_open_q;
  logic                                      bvalid_q;
  logic                                      bready_q;
  logic   [               1:0]               bresp_q;
  logic   [MaxOutstanding-1:0][AgeWidth-1:0] age_q;
  count_t                                    complete;
  count_t                                    complete_next;
  count_t                                    aw_open_next;
  count_t                                    w_open_next;

  assign aw_open_next  = aw_open_q + count_t'(aw_fire) - count_t'(b_fire);
  assign w_open_next   = w_open_q + count_t'(w_done) - count_t'(b_fire);
  assign complete      = (aw_open_q < w_open_q) ? aw_open_q : w_open_q;
  assign complete_next = (aw_open_next < w_open_next) ? aw_open_next : w_open_next;

  // a response removes the oldest age and a completion appends a zero age
  logic [MaxOutstanding-1:0][AgeWidth-1:0] age_next;

  always_comb begin
    age_next = b_fire ? (age_q >> AgeWidth) : age_q;
    for (int k = 0; k < MaxOutstanding; k++) begin
      if (32'(k) >= 32'(complete_next)) begin
        age_next[k] = '0;
      end else if (age_next[k] != AgeWidth'(BLatency)) begin
        age_next[k] = age_next[k] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
      aw_open_q <= '0;
      w_open_q  <= '0;
      bvalid_q  <= 1'b0;
      bready_q  <= 1'b0;
      bresp_q   <= '0;
      age_q     <= '0;
    end else begin
      aw_wait_q <= awvalid && !awready_i;
      aw_open_q <= aw_open_next;
      w_open_q  <= w_open_next;
      bvalid_q  <= bvalid_i;
      bready_q  <= bready;
      bresp_q   <= bresp_i;
      age_q     <= age_next;
    end
  end

  // memory that does not stall: ready channels and responses within BLatency cycles of completion
  logic                 calm;
  logic [CalmWidth-1:0] calm_q;

  assign calm = awready_i && wready_i &&
      !(complete != '0 && age_q[0] == AgeWidth'(BLatency) && !bvalid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calm_q <= '0;
    end else begin
      if (!calm) begin
        calm_q <= '0;
      end else if (calm_q != '1) begin
        calm_q <= calm_q + 1'b1;
      end
    end
  end

  // ring state seen from outside: enable periods and the stop
  logic          push;
  logic          decided;
  logic          waiting;
  logic          restart_write;
  logic          new_error;
  logic          landing;
  logic          failed_q;
  logic          stop_edge_q;
  logic          landing_q;
  index_t        wr_q;
  logic          set_q;
  index_t        slot_q;
  logic   [15:0] seq_q;
  index_t        slot_now;
  logic   [15:0] seq_now;
  logic          hold_now;

  // acceptance is not visible at the ports, so it is taken from inside the writer
  assign push          = u_ring.push;
  assign decided       = u_ring.offer_fire;
  assign waiting       = rec_valid && !decided && !u_ring.copy_q;
  assign restart_write = ctrl_write && enabling && !error_flag_q;
  assign new_error     = b_error && !failed_q;
  assign landing       = b_fire && !bresp_i[1] && !failed_q;
  assign slot_now      = fresh_q ? '0 : slot_q;
  assign seq_now       = fresh_q ? '0 : seq_q;
  assign hold_now      = (set_q || rec.first) && !rec.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q     <= 1'b1;
      stopped_q   <= 1'b0;
      failed_q    <= 1'b0;
      stop_edge_q <= 1'b0;
      landing_q   <= 1'b0;
      wr_q        <= '0;
      set_q       <= 1'b0;
      slot_q      <= '0;
      seq_q       <= '0;
    end else begin
      stop_edge_q <= new_error;
      landing_q   <= landing;
      wr_q        <= wr;

      // The enabling write ends the stop, but responses of bursts issued before it still drain, and
      // an error among them stops the ring again.
      if (new_error) begin
        stopped_q <= 1'b1;
        failed_q  <= 1'b1;
        fresh_q   <= 1'b0;
      end else if (b_error) begin
        stopped_q <= 1'b1;
        fresh_q   <= 1'b0;
      end else if (restart_write) begin
        stopped_q <= 1'b0;
        fresh_q   <= 1'b1;
      end else if (push) begin
        fresh_q <= 1'b0;
      end
      if (push && fresh_q) begin
        failed_q <= 1'b0;
      end

      if (decided) begin
        set_q <= set_q ? !rec.last : (rec.first && !rec.last);
      end

      if (push) begin
        slot_q <= next_slot(slot_now);
        seq_q  <= seq_now + 16'd1;
      end
    end
  end

  // accepted records still to be issued, written and answered; a stop discards the unissued
  count_t unissued_q;
  count_t unwritten_q;
  count_t unanswered_q;
  count_t lost;

  assign lost = stop_edge_q ? unissued_q - count_t'(aw_new) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unissued_q   <= '0;
      unwritten_q  <= '0;
      unanswered_q <= '0;
    end else begin
      unissued_q   <= unissued_q + count_t'(push) - count_t'(aw_new) - lost;
      unwritten_q  <= unwritten_q + count_t'(push) - count_t'(w_done) - lost;
      unanswered_q <= unanswered_q + count_t'(push) - count_t'(b_fire) - lost;
    end
  end

  // tracked record, picked at its acceptance
  logic                       track_q;
  logic                       track_sent_q;
  logic                       track_written_q;
  logic                       track_answered_q;
  logic                       track_landed_q;
  logic                       track_lost_q;
  logic                       track_shown_q;
  logic                       track_hold_q;
  logic                       track_head_q;
  index_t                     track_slot_q;
  record_t                    track_data_q;
  desc_t                      track_desc_q;
  count_t                     track_aw_ahead_q;
  count_t                     track_w_ahead_q;
  count_t                     track_b_ahead_q;
  logic    [             2:0] track_beat_q;
  logic    [   CalmWidth-1:0] track_age_q;
  record_t                    rec_seq;
  logic                       pick;
  logic                       track_aw;
  logic                       track_w;
  logic                       track_b;
  logic                       track_pass;
  logic                       track_wait;
  logic                       wr_step;
  logic    [AxiAddrWidth-1:0] track_addr;
  logic                       beat_match;

  always_comb begin
    rec_seq = with_seq(fill(read_now.desc), seq_now);
  end

  assign pick = pick_i && push && (!track_q || track_shown_q || fresh_q);
  assign track_aw = track_q && !track_sent_q && !track_lost_q && aw_new && track_aw_ahead_q == '0;
  assign track_w = track_q && !track_written_q && !track_lost_q && w_fire && track_w_ahead_q == '0;
  assign track_b = track_q && !track_answered_q && !track_lost_q && b_fire && track_b_ahead_q == '0;
  assign track_wait = track_q && !track_sent_q && !track_lost_q && !track_aw && !stop_edge_q;
  assign wr_step = (wr != wr_q);
  assign track_pass = track_q && !track_shown_q && wr_step && landing_q && in_range(
      track_slot_q, wr_q, wr
  );
  assign track_addr = AxiAddrWidth'(RingBase) + (AxiAddrWidth'(track_slot_q) << 6);
  assign beat_match = wdata == track_data_q[track_beat_q] && wstrb == '1 &&
      wlast == (track_beat_q == 3'd7);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q          <= 1'b0;
      track_sent_q     <= 1'b0;
      track_written_q  <= 1'b0;
      track_answered_q <= 1'b0;
      track_landed_q   <= 1'b0;
      track_lost_q     <= 1'b0;
      track_shown_q    <= 1'b0;
      track_hold_q     <= 1'b0;
      track_head_q     <= 1'b0;
      track_slot_q     <= '0;
      track_data_q     <= '0;
      track_desc_q     <= '0;
      track_aw_ahead_q <= '0;
      track_w_ahead_q  <= '0;
      track_b_ahead_q  <= '0;
      track_beat_q     <= '0;
      track_age_q      <= '0;
    end else if (pick) begin
      track_q          <= 1'b1;
      track_sent_q     <= 1'b0;
      track_written_q  <= 1'b0;
      track_answered_q <= 1'b0;
      track_landed_q   <= 1'b0;
      track_lost_q     <= 1'b0;
      track_shown_q    <= 1'b0;
      track_hold_q     <= hold_now;
      track_head_q     <= rec.first && !rec.last && rec.count == 8'd3;
      track_slot_q     <= slot_now;
      track_data_q     <= rec_seq;
      track_desc_q     <= read_now.desc;
      track_aw_ahead_q <= unissued_q - count_t'(aw_new);
      track_w_ahead_q  <= unwritten_q - count_t'(w_done);
      track_b_ahead_q  <= unanswered_q - count_t'(b_fire);
      track_beat_q     <= '0;
      track_age_q      <= '0;
    end else if (track_q) begin
      if (push && fresh_q) begin
        track_q <= 1'b0;
      end

      if (track_aw) begin
        track_sent_q <= 1'b1;
      end else if (aw_new && !track_sent_q && track_aw_ahead_q != '0) begin
        track_aw_ahead_q <= track_aw_ahead_q - 1'b1;
      end
      if (track_wait && track_age_q != '1) begin
        track_age_q <= track_age_q + 1'b1;
      end
      if (stop_edge_q && !track_sent_q && !track_aw) begin
        track_lost_q <= 1'b1;
      end

      if (track_w) begin
        track_beat_q <= track_beat_q + 1'b1;
        if (wlast) begin
          track_written_q <= 1'b1;
        end
      end else if (w_done && !track_written_q && track_w_ahead_q != '0) begin
        track_w_ahead_q <= track_w_ahead_q - 1'b1;
      end

      if (track_b) begin
        track_answered_q <= 1'b1;
        track_landed_q   <= landing;
      end else if (b_fire && !track_answered_q && track_b_ahead_q != '0) begin
        track_b_ahead_q <= track_b_ahead_q - 1'b1;
      end

      if (track_pass) begin
        track_shown_q <= 1'b1;
      end
    end
  end

  // offer and issue waits
  logic [CalmWidth-1:0] stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (waiting) begin
      if (stall_q != '1) begin
        stall_q <= stall_q + 1'b1;
      end
    end else begin
      stall_q <= '0;
    end
  end

  // views of the ring internals for the helper invariants
  logic   [         1:0] settle_q;
  logic                  settled;
  logic                  ring_idle;
  logic                  ring_running;
  logic                  ring_zero;
  logic                  live_period;
  count_t                unstarted;
  logic                  track_in_buffer;
  logic                  track_committed;
  logic                  track_index;
  logic   [IndexWidth:0] room_diff;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (settle_q != 2'd2) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  function automatic index_t distance(index_t from, index_t to);
    return (to >= from) ? to - from : to + RingSlots - from;
  endfunction

  assign settled = (settle_q == 2'd2);
  assign ring_idle = u_ring.buf_count_q == '0 && u_ring.outstanding_q == '0 && !u_ring.awvalid_q;
  assign ring_running = u_ring.ctrl_q && !u_ring.stop_q && !u_ring.restart_q;
  assign ring_zero = ring_idle && u_ring.issue_q == '0 && u_ring.land_q == '0 &&
      u_ring.wr_q == '0 && u_ring.seq_q == '0;
  assign live_period = !failed_q && !(fresh_q && ring_zero);
  assign unstarted = count_t'(u_ring.buf_count_q) - count_t'(u_ring.buf_aw_q);
  assign track_in_buffer = track_q && !track_lost_q && !track_written_q;
  assign track_committed = (track_in_buffer && track_w_ahead_q < count_t'(u_ring.buf_aw_q)) ||
      (track_q && track_written_q && !track_answered_q);
  assign track_index = u_ring.buf_head_q ^ track_w_ahead_q[0];
  assign room_diff = $signed({1'b0, rd_prev_q}) - $signed({1'b0, u_ring.issue_q});

  logic helper_config;
  logic helper_buffer;
  logic helper_bus;
  logic helper_counts;
  logic helper_stop;
  logic helper_restart;
  logic helper_period;
  logic helper_room;
  logic helper_free;
  logic helper_set;
  logic helper_track_state;
  logic helper_track_buffer;
  logic helper_track_bus;
  logic helper_track_slot;
  logic helper_copy;
  logic helper_fill;

  // Sources of the arbiter, in the order of its enumeration, and the source being read. The read
  // source holds its record from the first beat read to the ready.
  localparam logic [2:0] ArbNone = 3'd0;
  localparam logic [2:0] ArbTic = 3'd1;
  localparam logic [2:0] ArbMark = 3'd2;
  localparam logic [2:0] ArbAcq = 3'd3;
  localparam logic [2:0] ArbDump = 3'd4;

  logic  [2:0] copy_arb;
  logic  [1:0] copy_source;
  desc_t       copy_desc;
  logic        copy_valid;
  logic        tic_in_copy;
  logic        tic_last;
  logic        lock_expected;
  logic        set_expected;
  logic  [1:0] newest;

  function automatic logic [2:0] arb_code(logic [1:0] source);
    return 3'(source) + 3'd1;
  endfunction

  assign copy_arb    = u_arb.read_source_q;
  assign copy_source = 2'(copy_arb - 3'd1);
  assign tic_in_copy = u_ring.copy_q && copy_arb == ArbTic;
  assign tic_last    = tic_left_q == '0;
  assign newest      = 2'(u_ring.buf_head_q ^ (u_ring.buf_count_q == 2'd2));

  always_comb begin
    unique case (copy_arb)
      ArbTic: begin
        copy_desc  = tic_desc;
        copy_valid = tic_valid_q;
      end
      ArbMark: begin
        copy_desc  = mark_desc;
        copy_valid = mark_valid_q;
      end
      ArbAcq: begin
        copy_desc  = acq_desc;
        copy_valid = acq_valid_q;
      end
      default: begin
        copy_desc  = dump_desc;
        copy_valid = claim_q && pending_q[rec_sel] && copy_arb == ArbDump;
      end
    endcase
  end

  // the set flags of the writer move at the decision, the lock and the source at the ready
  always_comb begin
    lock_expected = set_q;
    set_expected  = tic_busy_q && !tic_first_q;
    if (tic_in_copy && tic_first_q && !tic_last) begin
      lock_expected = 1'b0;
      set_expected  = 1'b1;
    end
    if (tic_in_copy && !tic_first_q && tic_last) begin
      lock_expected = 1'b1;
      set_expected  = 1'b0;
    end
  end

  always_comb begin
    // the first cycle after reset, then the size registers and the free room settle in turn
    if (settle_q == '0) begin
      helper_config = u_ring.size_q == '0 && u_ring.size_last_q == '0 && u_ring.size_small_q &&
          !u_ring.bready_q && !u_ring.ctrl_q && !u_ring.restart_q && u_ring.holdoff_q == '0 &&
          u_ring.room_diff_q == '0 && u_ring.free_q == '0;
    end else begin
      helper_config = u_ring.size_q == RingSlots && u_ring.size_last_q == LastSlot &&
          !u_ring.size_small_q && u_ring.bready_q;
    end
    if (settle_q == 2'd1) begin
      helper_config = helper_config && u_ring.holdoff_q == '0 && u_ring.room_diff_q == '0 &&
          u_ring.free_q == '0 && rd_q == '0 && u_ring.issue_q == '0 && !ring_running;
    end

    helper_buffer = u_ring.buf_count_q <= 2'd2 && u_ring.buf_aw_q <= u_ring.buf_count_q &&
        (u_ring.buf_aw_q != '0 || u_ring.beat_q == '0);

    helper_bus = aw_open_q <= 4'd4 && w_open_q <= 4'd4 && u_ring.outstanding_q <= 3'd4 &&
        4'(u_ring.outstanding_q) == aw_open_q + count_t'(u_ring.awvalid_q) &&
        4'(u_ring.outstanding_q) == count_t'(u_ring.buf_aw_q) + w_open_q &&
        (!aw_wait_q || awvalid) &&
        (u_ring.track_wr_q - u_ring.track_rd_q) == u_ring.outstanding_q[1:0];

    // Response ages run oldest first and are zero past the completed bursts. Bursts complete at
    // least a whole burst of beats apart, because the data of one follows the last beat of the one
    // before it.
    for (int k = 0; k < MaxOutstanding; k++) begin
      if (32'(k) >= 32'(complete)) begin
        helper_bus = helper_bus && age_q[k] == '0;
      end else begin
        helper_bus = helper_bus && age_q[k] <= AgeWidth'(BLatency);
        if (k > 0) begin
          helper_bus = helper_bus && (age_q[k-1] == AgeWidth'(BLatency) ||
                                      32'(age_q[k-1]) >= 32'(age_q[k]) + RecBeats);
        end
        if (32'(k) + 1 == 32'(complete)) begin
          if (u_ring.buf_aw_q != '0 && age_q[k] != AgeWidth'(BLatency)) begin
            helper_bus = helper_bus && 32'(u_ring.beat_q) <= 32'(age_q[k]);
          end
          if (w_open_q > aw_open_q) begin
            helper_bus = helper_bus &&
                (age_q[k] == AgeWidth'(BLatency) || 32'(age_q[k]) >= RecBeats);
          end
        end
      end
    end

    helper_counts = unanswered_q <= 4'd6 && unanswered_q == unwritten_q + w_open_q;
    if (failed_q && !stop_edge_q) begin
      helper_counts = helper_counts && unwritten_q == count_t'(u_ring.buf_aw_q) && unissued_q == '0;
    end else begin
      helper_counts = helper_counts && unwritten_q == count_t'(u_ring.buf_count_q) &&
          unissued_q == unstarted + count_t'(aw_new);
    end

    helper_stop = (!u_ring.stop_q || failed_q) && (!stopped_q || u_ring.stop_q) &&
        (!stop_edge_q || u_ring.stop_q) && (!error_flag_q || u_ring.stop_q) &&
        (!failed_q || u_ring.stop_q || (fresh_q && ring_idle)) && (!stopped_q || failed_q) &&
        (!failed_q || stopped_q || fresh_q) && !(fresh_q && (stopped_q || error_flag_q));

    helper_restart = (!u_ring.restart_q || (fresh_q && u_ring.ctrl_q)) &&
        (!fresh_q || rd_q == '0) &&
        (!(fresh_q && u_ring.ctrl_q && !u_ring.restart_q) || (!u_ring.stop_q && ring_zero));

    helper_period = failed_q || (fresh_q && ring_zero) ||
        (u_ring.issue_q == slot_q && u_ring.seq_q == seq_q &&
         distance(u_ring.land_q, u_ring.issue_q) == index_t'(unanswered_q) &&
        32'(unanswered_q) < RingSize);

    helper_room = u_ring.issue_q < RingSlots && u_ring.land_q < RingSlots && wr < RingSlots &&
        rd_q < RingSlots && slot_q < RingSlots;
    if (live_period) begin
      helper_room = helper_room && 32'(distance(wr, u_ring.land_q)) + 32'(unanswered_q) < RingSize;
      if (ring_running && !fresh_q) begin
        helper_room = helper_room && 32'(distance(rd_q, wr)) + 32'(distance(wr, u_ring.land_q)) +
            32'(unanswered_q) < RingSize;
      end
    end

    // the room trails RING_RD by two cycles, and RING_RD only moves towards the issue pointer
    helper_free = u_ring.holdoff_q <= 2'd2 && u_ring.rd_wait_q <= 2'd2;
    if (u_ring.holdoff_q != 2'd2) begin
      helper_free = helper_free && u_ring.room_diff_q == room_diff;
    end
    if (u_ring.holdoff_q == '0) begin
      helper_free = helper_free && u_ring.free_q == LastSlot - distance(rd_prev2_q, u_ring.issue_q);
    end
    if (ring_running && !fresh_q) begin
      helper_free = helper_free &&
          distance(rd_prev2_q, u_ring.issue_q) >= distance(rd_prev_q, u_ring.issue_q) &&
          distance(rd_prev_q, u_ring.issue_q) >= distance(rd_q, u_ring.issue_q);
    end
    if (fresh_q && u_ring.ctrl_q && !u_ring.restart_q) begin
      helper_free = helper_free && rd_prev_q == '0 && rd_prev2_q == '0;
    end

    helper_set = u_arb.lock_q == lock_expected && u_ring.set_active_q == set_q &&
        set_q == set_expected && (!tic_valid_q || tic_busy_q) &&
        (!tic_busy_q || (tic_count_q >= 8'd1 && tic_count_q <= 8'd3 &&
                         8'(tic_left_q) < tic_count_q &&
                         tic_first_q == (8'(tic_left_q) == tic_count_q - 8'd1)));
    if (u_ring.set_active_q && u_ring.set_accept_q && ring_running && !fresh_q) begin
      helper_set = helper_set && 32'(distance(rd_prev2_q, u_ring.issue_q)) + 32'(tic_left_q) +
          32'(!tic_in_copy) < RingSize;
    end

    helper_track_state = !track_q || (!track_lost_q || (failed_q && !track_sent_q)) &&
        (!track_shown_q || track_landed_q) && (!track_landed_q || track_answered_q) &&
        (!track_answered_q || track_written_q) && (!track_written_q || track_sent_q) &&
        (!(track_answered_q && !track_landed_q) || failed_q) &&
        (!(failed_q && !stop_edge_q && !track_sent_q) || track_lost_q) &&
        (!(fresh_q && ring_zero && !track_lost_q) || track_answered_q);

    helper_track_buffer = 1'b1;
    if (track_in_buffer) begin
      helper_track_buffer = track_w_ahead_q < count_t'(u_ring.buf_count_q) &&
          u_ring.buf_seq_q[track_index] == track_data_q[0][31:16] &&
          u_ring.buf_addr_q[track_index] == track_addr &&
          u_ring.buf_hold_q[track_index] == track_hold_q;
      for (int b = 0; b < RecBeats; b++) begin
        if (32'(b) < 32'(u_ring.buf_fill_q[track_index])) begin
          helper_track_buffer = helper_track_buffer &&
              u_ring.buf_data_q[track_index][b] == track_data_q[b];
        end
      end
      for (int k = 0; k < RecReadLatency; k++) begin
        if (stage_q[k].valid && u_ring.fetch_q[k].index == track_index) begin
          helper_track_buffer = helper_track_buffer && stage_q[k].desc == track_desc_q;
        end
      end
      if (u_ring.copy_q && u_ring.copy_index_q == track_index) begin
        helper_track_buffer = helper_track_buffer && copy_desc == track_desc_q;
      end
      if (!track_sent_q) begin
        helper_track_buffer = helper_track_buffer && track_aw_ahead_q <= 4'd2 &&
            track_aw_ahead_q + count_t'(u_ring.buf_aw_q) == track_w_ahead_q + count_t'(aw_new);
      end else begin
        helper_track_buffer = helper_track_buffer && track_w_ahead_q < count_t'(u_ring.buf_aw_q);
      end
      if (track_w_ahead_q == '0 && u_ring.buf_aw_q != '0) begin
        helper_track_buffer = helper_track_buffer && u_ring.beat_q == track_beat_q;
      end else begin
        helper_track_buffer = helper_track_buffer && track_beat_q == '0;
      end
    end

    // the record read, its beats in flight and the entry they fill
    helper_copy = u_arb.read_q == u_ring.copy_q && 32'(rec_sel) < NumChannels &&
        claim_q == (u_ring.copy_q && copy_arb == ArbDump) &&
        (!u_ring.copy_q || (u_ring.copy_beat_q != '0 && copy_valid)) &&
        (!track_q || track_data_q == with_seq(fill(track_desc_q), track_data_q[0][31:16]));
    for (int k = 0; k < RecReadLatency; k++) begin
      helper_copy = helper_copy && stage_q[k].valid == u_ring.fetch_q[k].valid;
      if (stage_q[k].valid) begin
        helper_copy = helper_copy && stage_q[k].beat == u_ring.fetch_q[k].beat &&
            u_arb.back_q[k] == arb_code(stage_q[k].source);
      end else begin
        helper_copy = helper_copy && u_arb.back_q[k] == ArbNone;
      end
    end
    if (u_ring.copy_q) begin
      helper_copy = helper_copy && stage_q[0].valid &&
          stage_q[0].beat == u_ring.copy_beat_q - 1'b1 &&
          u_ring.fetch_q[0].index == u_ring.copy_index_q && stage_q[0].desc == copy_desc &&
          stage_q[0].source == copy_source &&
          ((u_ring.buf_count_q == '0 && u_ring.stop_q) ||
           (u_ring.buf_count_q != '0 && u_ring.copy_index_q == newest[0]));
    end else begin
      helper_copy = helper_copy && (!stage_q[0].valid || stage_q[0].beat == beat_t'(RecBeats - 1));
    end
    if (stage_q[1].valid && stage_q[1].beat != beat_t'(RecBeats - 1)) begin
      helper_copy = helper_copy && stage_q[0].valid &&
          stage_q[0].beat == stage_q[1].beat + 1'b1 &&
          u_ring.fetch_q[0].index == u_ring.fetch_q[1].index &&
          stage_q[0].desc == stage_q[1].desc && stage_q[0].source == stage_q[1].source;
    end

    // landed beats of every entry in the buffer
    helper_fill = (u_ring.buf_count_q == '0) ||
        ({1'b0, u_ring.beat_q} <= u_ring.buf_fill_q[u_ring.buf_head_q]);
    for (int i = 0; i < 2; i++) begin
      int unsigned expected;
      logic        filling;
      expected = RecBeats;
      filling  = 1'b0;
      for (int k = 0; k < RecReadLatency; k++) begin
        if (stage_q[k].valid && 32'(u_ring.fetch_q[k].index) == i) begin
          expected = expected - 1;
          filling  = 1'b1;
        end
      end
      if (u_ring.copy_q && 32'(u_ring.copy_index_q) == i) begin
        expected = expected - (RecBeats - 32'(u_ring.copy_beat_q));
        filling  = 1'b1;
      end
      if (filling || u_ring.buf_count_q == 2'd2 ||
          (u_ring.buf_count_q == 2'd1 && 32'(u_ring.buf_head_q) == i)) begin
        helper_fill = helper_fill && 32'(u_ring.buf_fill_q[i]) == expected;
      end
      helper_fill = helper_fill && u_ring.buf_fill_q[i] <= 4'(RecBeats);
    end

    helper_track_bus = 1'b1;
    if (track_q && !track_lost_q && !track_answered_q) begin
      if (!track_written_q) begin
        helper_track_bus = track_w_ahead_q <= 4'd1 && track_b_ahead_q == track_w_ahead_q + w_open_q;
      end else begin
        helper_track_bus = track_b_ahead_q < w_open_q;
      end
    end
    if (track_committed) begin
      helper_track_bus = helper_track_bus &&
          u_ring.track_hold_q[u_ring.track_rd_q+2'(track_b_ahead_q)] == track_hold_q;
      if (!track_sent_q) begin
        helper_track_bus = helper_track_bus && awaddr == track_addr;
      end
    end

    helper_track_slot = track_slot_q < RingSlots;
    if (track_q && live_period) begin
      if (!track_lost_q && !track_answered_q) begin
        helper_track_slot = helper_track_slot &&
            track_slot_q == ((32'(u_ring.land_q) + 32'(track_b_ahead_q) < RingSize) ?
            u_ring.land_q + index_t'(track_b_ahead_q) :
            u_ring.land_q + index_t'(track_b_ahead_q) - RingSlots);
      end
      if (track_landed_q && !track_shown_q && !track_pass) begin
        helper_track_slot = helper_track_slot &&
            distance(wr, track_slot_q) < distance(wr, u_ring.land_q);
      end
    end
  end

  logic unused;
  assign unused = ^{drop_count, bvalid_q, bready_q, bresp_q};

  // slave behaviour as the AXI4 protocol allows it
  `CPH_ASSUME(BAfterBurst, bvalid_i |-> aw_open_q != '0 && w_open_q != '0)
  `CPH_ASSUME(BHeld, (bvalid_i && !bready) |=> bvalid_i && $stable(bresp_i))

  // records are written once, in order, at consecutive slots
  `CPH_ASSERT(
      RecordSlot,
      track_aw |-> awaddr == track_addr && awlen == 8'd7 && awsize == 3'd3 && awburst == 2'b01)
  `CPH_ASSERT(RecordData, track_w |-> beat_match)
  `CPH_ASSERT(BurstHasRecord, aw_new |-> unissued_q != '0)
  `CPH_ASSERT(WriteHasRecord, w_done |-> unwritten_q != '0)
  `CPH_ASSERT(IssueStops, $past(failed_q) && failed_q |-> !aw_new)
  `CPH_ASSERT(AcceptRunning, push |-> ctrl_enable && !stopped_q)

  // RING_WR passes a record only after its own OKAY
  `CPH_ASSERT(WrAfterOkay, track_pass |-> track_landed_q)
  `CPH_ASSERT(WrMovesOnOkay, !$stable(wr) |-> $past(landing) || (fresh_q && wr == '0))
  `CPH_ASSERT(WrInRing, wr < RingSlots)

  // a TIC set is visible whole or not at all
  `CPH_ASSERT(SetWhole, track_pass && track_hold_q |-> wr != next_slot(track_slot_q))

  // progress while the memory does not stall
  `CPH_ASSERT(DecideBound, not ((waiting && calm) [* DecideLimit + 1]))
  `CPH_ASSERT(IssueBound, not ((track_wait && calm) [* IssueLimit + 1]))

  // helper invariants for the induction
  `CPH_ASSERT(HelperConfig, helper_config)
  `CPH_ASSERT(HelperBuffer, helper_buffer)
  `CPH_ASSERT(HelperBus, helper_bus)
  `CPH_ASSERT(HelperCounts, helper_counts)
  `CPH_ASSERT(HelperStop, helper_stop)
  `CPH_ASSERT(HelperRestart, helper_restart)
  `CPH_ASSERT(HelperPeriod, helper_period)
  `CPH_ASSERT(HelperRoom, helper_room)
  `CPH_ASSERT(HelperFree, settled |-> helper_free)
  `CPH_ASSERT(HelperSet, helper_set)
  `CPH_ASSERT(HelperTrackState, helper_track_state)
  `CPH_ASSERT(HelperTrackBuffer, helper_track_buffer)
  `CPH_ASSERT(HelperTrackBus, helper_track_bus)
  `CPH_ASSERT(HelperTrackSlot, helper_track_slot)
  `CPH_ASSERT(HelperCopy, helper_copy)
  `CPH_ASSERT(HelperFill, helper_fill)

  `CPH_COVER(SetShown, track_pass && track_head_q)
  `CPH_COVER(SetErrorMidway,
             track_q && track_hold_q && track_landed_q && !track_shown_q && new_error)

`ifdef FORMAL
  logic past_valid_q = 1'b0;
  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    if (!past_valid_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni) begin
      BAfterBurst : assume (!bvalid_i || (aw_open_q != '0 && w_open_q != '0));
      if (bvalid_q && !bready_q) begin
        BHeld : assume (bvalid_i && bresp_i == bresp_q);
      end

      if (track_aw) begin
        RecordSlot :
        assert (awaddr == track_addr && awlen == 8'd7 && awsize == 3'd3 && awburst == 2'b01);
      end
      if (track_w) begin
        RecordData : assert (beat_match);
      end
      BurstHasRecord : assert (!aw_new || unissued_q != '0);
      WriteHasRecord : assert (!w_done || unwritten_q != '0);
      IssueStops : assert (!(failed_q && !stop_edge_q && aw_new));
      AcceptRunning : assert (!push || (ctrl_enable && !stopped_q));

      WrAfterOkay : assert (!track_pass || track_landed_q);
      WrMovesOnOkay : assert (!wr_step || landing_q || (fresh_q && wr == '0));
      WrInRing : assert (wr < RingSlots);

      SetWhole : assert (!(track_pass && track_hold_q && wr == next_slot(track_slot_q)));

`ifdef PROGRESS
      DecideBound : assert (!(waiting && calm && stall_q >= DecideLimit && calm_q >= DecideLimit));
      IssueBound :
      assert (!(track_wait && calm && track_age_q >= IssueLimit && calm_q >= IssueLimit));
`endif

      HelperConfig : assert (helper_config);
      HelperBuffer : assert (helper_buffer);
      HelperBus : assert (helper_bus);
      HelperCounts : assert (helper_counts);
      HelperStop : assert (helper_stop);
      HelperRestart : assert (helper_restart);
      HelperPeriod : assert (helper_period);
      HelperRoom : assert (helper_room);
      HelperFree : assert (!settled || helper_free);
      HelperSet : assert (helper_set);
      HelperTrackState : assert (helper_track_state);
      HelperTrackBuffer : assert (helper_track_buffer);
      HelperTrackBus : assert (helper_track_bus);
      HelperTrackSlot : assert (helper_track_slot);
      HelperCopy : assert (helper_copy);
      HelperFill : assert (helper_fill);

      SetShown : cover (track_pass && track_head_q);
      SetErrorMidway :
      cover (track_q && track_hold_q && track_landed_q && !track_shown_q && new_error);
    end
  end
`endif

endmodule
