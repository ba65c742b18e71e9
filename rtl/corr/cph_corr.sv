`include "cph_assert.svh"

module cph_corr #(
    parameter  int unsigned NumEngines  = cph_pkg::MaxEngines,
    parameter  bit          EnableL2c   = 1'b1,
    parameter  bit          EnableL5    = 1'b1,
    localparam int unsigned NumChannels = NumEngines * cph_pkg::NumSlots
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  cph_pkg::sample_bus_t                    bus_i,
    input  cph_pkg::reg_req_t                       reg_i,
    output logic                  [           31:0] reg_rdata_o,
    input  logic                                    cmd_valid_i,
    input  cph_pkg::chan_op_e                       cmd_op_i,
    input  cph_pkg::chan_t                          cmd_chan_i,
    input  cph_pkg::loop_post_t                     loop_post_i,
    output logic                  [NumChannels-1:0] open_o,
    output logic                  [NumChannels-1:0] loop_mode_o,
    output logic                  [NumChannels-1:0] pending_o,
    output cph_pkg::gen_t         [NumChannels-1:0] gen_o,
    input  cph_pkg::chan_t                          status_sel_i,
    input  cph_pkg::status_word_t                   status_word_i,
    output logic                  [           31:0] status_o,
    output logic                  [NumChannels-1:0] rec_pending_o,
    input  cph_pkg::chan_t                          rec_sel_i,
    input  cph_pkg::beat_rd_t                       rec_rd_i,
    input  logic                                    rec_take_i,
    output logic                  [           63:0] rec_beat_o,
    output logic                                    rec_hold_o,
    output logic                  [ NumEngines-1:0] loop_dump_valid_o,
    output cph_pkg::slot_t        [ NumEngines-1:0] loop_dump_slot_o,
    output logic                  [NumChannels-1:0] loop_pending_o,
    input  cph_pkg::chan_t                          loop_sel_i,
    input  logic                                    loop_take_i,
    output logic                                    loop_ready_o,
    output cph_pkg::mbox_loop_t                     loop_entry_o,
    output cph_pkg::snap_wr_t     [ NumEngines-1:0] snap_o,
    output logic                                    dump_lost_o
);

  typedef struct packed {
    logic                            valid;
    logic [cph_pkg::EngineWidth-1:0] engine;
    cph_pkg::slot_t                  slot;
  } chan_loc_t;

  // channel ch sits in engine ch/9, slot ch%9
  function automatic chan_loc_t locate(cph_pkg::chan_t chan);
    chan_loc_t loc;
    loc = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (chan >= cph_pkg::chan_t'(e * cph_pkg::NumSlots) && chan < cph_pkg::chan_t'((e + 1) * cph_pkg::NumSlots)) begin
        loc.valid  = 1'b1;
        loc.engine = cph_pkg::EngineWidth'(e);
        loc.slot   = cph_pkg::slot_t'(chan - cph_pkg::chan_t'(e * cph_pkg::NumSlots));
      end
    end
    return loc;
  endfunction

  // channel settings and the command that commits them
  logic               cmd_valid;
  cph_pkg::chan_cmd_t cmd;

  cph_corr_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_i      (reg_i),
      .reg_rdata_o(reg_rdata_o),
      .cmd_valid_i(cmd_valid_i),
      .cmd_op_i   (cmd_op_i),
      .cmd_chan_i (cmd_chan_i),
      .cmd_valid_o(cmd_valid),
      .cmd_o      (cmd)
  );

  chan_loc_t cmd_loc;
  chan_loc_t post_loc;
  chan_loc_t status_loc;
  chan_loc_t rec_loc;
  chan_loc_t loop_loc;

  assign cmd_loc    = locate(cmd.chan);
  assign post_loc   = locate(loop_post_i.chan);
  assign status_loc = locate(status_sel_i);
  assign rec_loc    = locate(rec_sel_i);
  assign loop_loc   = locate(loop_sel_i);

  cph_pkg::chan_status_t [NumEngines-1:0]       engine_status;
  logic                  [NumEngines-1:0][63:0] engine_rec_beat;
  logic                  [NumEngines-1:0]       engine_rec_busy;
  cph_pkg::mbox_loop_t   [NumEngines-1:0]       engine_loop_entry;
  logic                  [NumEngines-1:0]       engine_dump_lost;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    cph_pkg::code_req_t code_req;
    cph_pkg::slot_cfg_t code_cfg;
    cph_pkg::code_rsp_t code_rsp;
    cph_pkg::beat_rd_t  rec_rd;

    assign rec_rd.valid = rec_rd_i.valid && rec_loc.valid && rec_loc.engine == cph_pkg::EngineWidth'(e);
    assign rec_rd.beat = rec_rd_i.beat;

    cph_corr_engine u_engine (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .bus_i(bus_i),
        .cmd_valid_i(cmd_valid && cmd_loc.valid && cmd_loc.engine == cph_pkg::EngineWidth'(e)),
        .cmd_slot_i(cmd_loc.slot),
        .cmd_i(cmd),
        .post_valid_i(loop_post_i.valid && post_loc.valid && post_loc.engine == cph_pkg::EngineWidth'(e)),
        .post_slot_i(post_loc.slot),
        .post_i(loop_post_i),
        .code_req_o(code_req),
        .code_cfg_o(code_cfg),
        .code_rsp_i(code_rsp),
        .open_o(open_o[e*cph_pkg::NumSlots+:cph_pkg::NumSlots]),
        .loop_mode_o(loop_mode_o[e*cph_pkg::NumSlots+:cph_pkg::NumSlots]),
        .pending_o(pending_o[e*cph_pkg::NumSlots+:cph_pkg::NumSlots]),
        .gen_o(gen_o[e*cph_pkg::NumSlots+:cph_pkg::NumSlots]),
        .status_slot_i(status_loc.slot),
        .status_o(engine_status[e]),
        .rec_pending_o(rec_pending_o[e*cph_pkg::NumSlots+:cph_pkg::NumSlots]),
        .rec_slot_i(rec_loc.slot),
        .rec_rd_i(rec_rd),
        .rec_take_i(rec_take_i && rec_loc.valid && rec_loc.engine == cph_pkg::EngineWidth'(e)),
        .rec_beat_o(engine_rec_beat[e]),
        .rec_busy_o(engine_rec_busy[e]),
        .loop_pending_o(loop_pending_o[e*cph_pkg::NumSlots+:cph_pkg::NumSlots]),
        .loop_slot_i(loop_loc.slot),
        .loop_take_i(loop_take_i && loop_loc.valid && loop_loc.engine == cph_pkg::EngineWidth'(e)),
        .loop_entry_o(engine_loop_entry[e]),
        .loop_dump_valid_o(loop_dump_valid_o[e]),
        .loop_dump_slot_o(loop_dump_slot_o[e]),
        .snap_o(snap_o[e]),
        .dump_lost_o(engine_dump_lost[e])
    );

    cph_code #(
        .EnableL2c(EnableL2c),
        .EnableL5 (EnableL5)
    ) u_code (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (code_req),
        .cfg_i (code_cfg),
        .rsp_o (code_rsp)
    );
  end

  // read ports
  // an engine answers the status select in the next cycle
  logic                                             status_valid_q;
  logic                  [cph_pkg::EngineWidth-1:0] status_engine_q;
  cph_pkg::status_word_t                            status_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q  <= 1'b0;
      status_engine_q <= '0;
      status_word_q   <= '0;
    end else begin
      status_valid_q  <= status_loc.valid;
      status_engine_q <= status_loc.engine;
      status_word_q   <= status_word_i;
    end
  end

  assign status_o = status_valid_q ? cph_pkg::chan_status_word(
      engine_status[status_engine_q], status_word_q
  ) : '0;
  assign dump_lost_o = |engine_dump_lost;

  // A record beat returns RecReadLatency cycles after its read, and the header beat gets the
  // channel here because an engine does not know its own number.
  typedef struct packed {
    logic [cph_pkg::EngineWidth-1:0] engine;
    cph_pkg::chan_t                  chan;
    logic                            header;
  } rec_tag_t;

  rec_tag_t          [cph_pkg::RecReadLatency-1:0] rec_tag_q;
  rec_tag_t                                        rec_tag;
  cph_pkg::rec_hdr_t                               rec_hdr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_tag_q <= '0;
    end else begin
      rec_tag_q[0].engine <= rec_loc.engine;
      rec_tag_q[0].chan   <= rec_sel_i;
      rec_tag_q[0].header <= rec_rd_i.beat == '0;
      for (int k = 1; k < cph_pkg::RecReadLatency; k++) begin
        rec_tag_q[k] <= rec_tag_q[k-1];
      end
    end
  end

  assign rec_tag = rec_tag_q[cph_pkg::RecReadLatency-1];

  always_comb begin
    rec_beat_o = engine_rec_beat[rec_tag.engine];
    rec_hdr    = cph_pkg::rec_hdr_t'(rec_beat_o);
    if (rec_tag.header) begin
      rec_hdr.chan = rec_tag.chan;
      rec_beat_o   = rec_hdr;
    end
  end

  // the loops read a mailbox in a cycle without a record read and get the entry a cycle later
  localparam int unsigned LoopWaitLimit = cph_pkg::RecBeats;

  logic [cph_pkg::EngineWidth-1:0] loop_engine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_engine_q <= '0;
    end else if (loop_take_i) begin
      loop_engine_q <= loop_loc.engine;
    end
  end

  assign loop_ready_o = !(|engine_rec_busy);
  assign loop_entry_o = engine_loop_entry[loop_engine_q];

  // While a loop flag is set, a new record read waits for a free port cycle, which the loops can
  // use, so a loop read never waits longer than one record.
  assign rec_hold_o   = |engine_rec_busy && |loop_pending_o;

  `CPH_ASSERT(cmd_chan_range, cmd_valid && cmd.op != cph_pkg::ChanNop |-> cmd_loc.valid)
  `CPH_ASSERT(post_chan_range, loop_post_i.valid |-> post_loc.valid)
  `CPH_ASSERT(rec_read_range, rec_rd_i.valid |-> rec_loc.valid)
  `CPH_ASSERT(rec_take_range, rec_take_i |-> rec_loc.valid)
  `CPH_ASSERT(loop_take_range, loop_take_i |-> loop_loc.valid)
  `CPH_ASSERT(loop_take_ready, loop_take_i |-> loop_ready_o)
  `CPH_ASSERT(one_record_read, $onehot0(engine_rec_busy))
  `CPH_ASSERT(record_held, rec_hold_o |-> !(rec_rd_i.valid && rec_rd_i.beat == '0))
  `CPH_ASSERT(loop_wait_bound, not ((|loop_pending_o && !loop_ready_o) [* LoopWaitLimit + 1]))
  `CPH_ASSERT_KNOWN(cmd_valid_known, cmd_valid)
  `CPH_ASSERT_KNOWN(loop_post_known, loop_post_i.valid)

  `CPH_COVER(record_held_for_loops, rec_hold_o && |rec_pending_o)

endmodule
