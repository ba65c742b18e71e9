module tb_corr
  import cph_pkg::*;
#(
  parameter int unsigned NumEngines  = 2,
  localparam int unsigned Chans = NumEngines * NumSlots
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      strobe_i,
  input  logic                [7:0]                 l1_i,
  input  logic                [7:0]                 l2_i,
  input  logic                [7:0]                 l5_i,
  input  logic                                      tic_i,
  input  logic                                      cmd_valid_i,
  input  logic                [$bits(chan_cmd_t)-1:0] cmd_i,
  input  logic                [$bits(loop_post_t)-1:0] post_i,
  output logic                [Chans-1:0]           open_o,
  output logic                [Chans-1:0]           loop_mode_o,
  output logic                [Chans-1:0]           pending_o,
  output logic                [Chans*GenWidth-1:0]  gen_o,
  input  logic                [ChanWidth-1:0]       status_sel_i,
  output logic                [$bits(chan_status_t)-1:0] status_o,
  output logic                [Chans-1:0]           rec_pending_o,
  input  logic                [ChanWidth-1:0]       rec_sel_i,
  input  logic                                      rec_take_i,
  output logic                                      rec_read_o,
  output logic                                      rec_busy_o,
  output logic                                      rec_hold_o,
  output logic                                      rec_done_o,
  output logic                [$bits(record_t)-1:0] rec_record_o,
  output logic                [NumEngines-1:0]      loop_dump_valid_o,
  output logic                [NumEngines*SlotWidth-1:0] loop_dump_slot_o,
  output logic                [Chans-1:0]           loop_pending_o,
  input  logic                [ChanWidth-1:0]       loop_sel_i,
  input  logic                                      loop_take_i,
  output logic                                      loop_taken_o,
  output logic                [$bits(mbox_loop_t)-1:0] loop_entry_o,
  output logic                [NumEngines-1:0]      wr_valid_o,
  output logic                [NumEngines*SlotWidth-1:0] wr_slot_o,
  output logic                [NumEngines*$bits(mbox_entry_t)-1:0] wr_entry_o,
  output logic                [NumEngines*$bits(snap_wr_t)-1:0] snap_o,
  output logic                                      dump_lost_o
);

  // stands in for cph_fe: sample registered at the end of the strobe cycle
  sample_bus_t bus_q;
  rx_time_t    count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_q   <= '0;
      count_q <= '0;
    end else begin
      bus_q.valid <= strobe_i;
      if (strobe_i) begin
        bus_q.sample  <= {l5_i, l2_i, l1_i};
        bus_q.tic     <= tic_i;
        bus_q.rx_time <= count_q;
        count_q       <= count_q + 1'b1;
      end
    end
  end

  gen_t     [Chans-1:0]      gen;
  slot_t    [NumEngines-1:0] dump_slot;
  snap_wr_t [NumEngines-1:0] snap;
  chan_status_t              status;
  mbox_loop_t                loop_entry;
  chan_t                     rec_sel;
  beat_rd_t                  rec_rd;
  logic                      rec_ready;
  logic [63:0]               rec_beat;
  logic                      loop_ready;
  logic                      rec_hold;

  // Record reader as the host drives it: a take of a pending record reads beat 0 in its own cycle
  // and beats 1 to 7 after it, with ready on beat 7. A take of a record that is not pending is a
  // ready without a read. A take during a hold does nothing.
  logic  read_q;
  beat_t read_beat_q;
  chan_t read_chan_q;
  logic  read_start;

  assign read_start   = rec_take_i && !read_q && !rec_hold && rec_pending_o[rec_sel_i];
  assign rec_sel      = read_q ? read_chan_q : chan_t'(rec_sel_i);
  assign rec_rd.valid = read_start || read_q;
  assign rec_rd.beat  = read_q ? read_beat_q : '0;
  assign rec_ready    = read_q ? (read_beat_q == beat_t'(RecBeats - 1)) :
                        (rec_take_i && !rec_hold && !read_start);
  assign rec_read_o   = read_start;
  assign rec_busy_o   = read_q;
  assign rec_hold_o   = rec_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_beat_q <= '0;
      read_chan_q <= '0;
    end else if (read_start) begin
      read_q      <= 1'b1;
      read_beat_q <= beat_t'(1);
      read_chan_q <= chan_t'(rec_sel_i);
    end else if (read_q) begin
      read_q      <= read_beat_q != beat_t'(RecBeats - 1);
      read_beat_q <= read_beat_q + 1'b1;
    end
  end

  // beats return RecReadLatency cycles after their read
  logic    [RecReadLatency-1:0] back_valid_q;
  beat_t   [RecReadLatency-1:0] back_beat_q;
  record_t                      record_q;
  logic                         done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_valid_q <= '0;
      back_beat_q  <= '0;
      done_q       <= 1'b0;
    end else begin
      back_valid_q <= {back_valid_q[RecReadLatency-2:0], rec_rd.valid};
      back_beat_q  <= {back_beat_q[RecReadLatency-2:0], rec_rd.beat};
      done_q       <= back_valid_q[RecReadLatency-1] &&
                      back_beat_q[RecReadLatency-1] == beat_t'(RecBeats - 1);
      if (back_valid_q[RecReadLatency-1]) begin
        record_q[back_beat_q[RecReadLatency-1]] <= rec_beat;
      end
    end
  end

  assign rec_done_o   = done_q;
  assign rec_record_o = record_q;

  // the loops read only while no record read holds the port
  assign loop_taken_o = loop_take_i && loop_ready;

  cph_corr #(
    .NumEngines(NumEngines)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .bus_i            (bus_q),
    .reg_i            ('0),
    .reg_rdata_o      (),
    .cmd_valid_i      (1'b0),
    .cmd_op_i         (ChanNop),
    .cmd_chan_i       ('0),
    .loop_post_i      (loop_post_t'(post_i)),
    .open_o           (open_o),
    .loop_mode_o      (loop_mode_o),
    .pending_o        (pending_o),
    .gen_o            (gen),
    .status_sel_i     (chan_t'(status_sel_i)),
    .status_word_i    ('0),
    .status_o         (),
    .rec_pending_o    (rec_pending_o),
    .rec_sel_i        (rec_sel),
    .rec_rd_i         (rec_rd),
    .rec_take_i       (rec_ready),
    .rec_beat_o       (rec_beat),
    .rec_hold_o       (rec_hold),
    .loop_dump_valid_o(loop_dump_valid_o),
    .loop_dump_slot_o (dump_slot),
    .loop_pending_o   (loop_pending_o),
    .loop_sel_i       (chan_t'(loop_sel_i)),
    .loop_take_i      (loop_taken_o),
    .loop_ready_o     (loop_ready),
    .loop_entry_o     (loop_entry),
    .snap_o           (snap),
    .dump_lost_o      (dump_lost_o)
  );

  // Commands go straight to the engines, one a cycle as the tests need them, in place of the
  // staged registers that the host writes. The status is read as a whole, ahead of its word select.
  // The force is repeated on every change because a continuous force does not follow inputs that
  // the simulator interface drives.
  always @(cmd_valid_i or cmd_i) begin
    force u_dut.cmd_valid = cmd_valid_i;
    force u_dut.cmd = chan_cmd_t'(cmd_i);
  end

  assign status = u_dut.status_valid_q ? u_dut.engine_status[u_dut.status_engine_q] : '0;

  assign gen_o            = gen;
  assign loop_dump_slot_o = dump_slot;
  assign snap_o           = snap;
  assign status_o         = status;
  assign loop_entry_o     = loop_entry;

  // every mailbox write, with the lost flag the mailbox gives it
  for (genvar e = 0; e < NumEngines; e++) begin : g_write
    mbox_entry_t written;

    always_comb begin
      written            = '0;
      written.hdr        = u_dut.g_engine[e].u_engine.u_mbox.wr_hdr_i;
      written.hdr.flags.lost = u_dut.g_engine[e].u_engine.u_mbox.wr_lost;
      written.sums       = u_dut.g_engine[e].u_engine.u_mbox.wr_sums_i;
    end

    assign wr_valid_o[e] = u_dut.g_engine[e].u_engine.u_mbox.wr_valid_i;
    assign wr_slot_o[e*SlotWidth+:SlotWidth] = u_dut.g_engine[e].u_engine.u_mbox.wr_slot_i;
    assign wr_entry_o[e*$bits(mbox_entry_t)+:$bits(mbox_entry_t)] = written;
  end

endmodule
