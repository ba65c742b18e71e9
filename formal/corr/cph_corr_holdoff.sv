`include "cph_assert.svh"

module cph_corr_holdoff
  import cph_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        strobe_i,
    input logic        tic_i,
    input logic        cmd_valid_i,
    input slot_t       cmd_slot_i,
    input logic  [2:0] cmd_op_i,
    input logic        cmd_sec_valid_i,
    input sec_t        cmd_sec_i,
    input logic        post_valid_i,
    input slot_t       post_slot_i,
    input gen_t        post_gen_i,
    input logic        post_sec_valid_i,
    input logic        wrap_i,
    input sec_t        sec_next_i
);

  localparam slot_t LastSlot = slot_t'(NumSlots - 1);
  localparam int unsigned LastStage = 6;

  // environment: strobes at least nine cycles apart, legal slots and ops
  logic        [3:0] gap_q;
  sample_bus_t       bus_q;
  logic              strobe;

  assign strobe = strobe_i && gap_q >= 4'd8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= 4'd8;
      bus_q <= '0;
    end else begin
      gap_q <= strobe ? 4'd0 : (gap_q < 4'd8 ? gap_q + 1'b1 : gap_q);
      bus_q.valid <= strobe;
      bus_q.tic <= tic_i;
    end
  end

  logic       cmd_valid;
  chan_op_e   cmd_op;
  sec_t       sec_index;
  chan_cmd_t  cmd;
  logic       post_valid;
  loop_post_t post;

  assign cmd_valid = cmd_valid_i && cmd_slot_i <= LastSlot && cmd_op_i <= 3'd5;
  assign cmd_op = chan_op_e'(cmd_op_i);

  // the command check and the loops give secondary indices below 20
  assign sec_index = (cmd_sec_i < sec_t'(SecPeriod)) ? cmd_sec_i : '0;

  always_comb begin
    cmd = '0;
    cmd.op = cmd_op;
    cmd.cfg.enable = 1'b1;
    cmd.update.code_fcw = 32'hC000_0000;
    cmd.update.sec_valid = cmd_sec_valid_i;
    cmd.update.sec_phase = sec_index;
    post = '0;
    post.valid = post_valid;
    post.gen = post_gen_i;
    post.code_fcw = 32'hC000_0000;
    post.sec_valid = post_sec_valid_i;
    post.sec_offset = sec_index;
  end

  assign post_valid = post_valid_i && post_slot_i <= LastSlot;

  // code generator stand-in: fixed latency, free wrap on stepping visits
  code_req_t req;
  code_rsp_t rsp;
  code_req_t [CodeLatency-1:0] req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= {req_q[CodeLatency-2:0], req};
    end
  end

  always_comb begin
    rsp = '0;
    rsp.valid = req_q[CodeLatency-1].valid;
    rsp.slot = req_q[CodeLatency-1].slot;
    rsp.wrap = req_q[CodeLatency-1].valid && req_q[CodeLatency-1].step && wrap_i;
    rsp.sec_next = (sec_next_i < sec_t'(SecPeriod)) ? sec_next_i : '0;
  end

  logic [NumSlots-1:0] open;
  logic [NumSlots-1:0] loop_mode;
  logic [NumSlots-1:0] pending;
  gen_t [NumSlots-1:0] gen;
  slot_cfg_t code_cfg;

  cph_corr_engine u_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bus_i            (bus_q),
      .cmd_valid_i      (cmd_valid),
      .cmd_slot_i       (cmd_slot_i),
      .cmd_i            (cmd),
      .post_valid_i     (post_valid),
      .post_slot_i      (post_slot_i),
      .post_i           (post),
      .code_req_o       (req),
      .code_cfg_o       (code_cfg),
      .code_rsp_i       (rsp),
      .open_o           (open),
      .loop_mode_o      (loop_mode),
      .pending_o        (pending),
      .gen_o            (gen),
      .status_slot_i    ('0),
      .status_o         (),
      .rec_pending_o    (),
      .rec_slot_i       ('0),
      .rec_rd_i         ('0),
      .rec_take_i       (1'b0),
      .rec_beat_o       (),
      .rec_busy_o       (),
      .loop_pending_o   (),
      .loop_slot_i      ('0),
      .loop_take_i      (1'b0),
      .loop_entry_o     (),
      .loop_dump_valid_o(),
      .loop_dump_slot_o (),
      .snap_o           (),
      .dump_lost_o      ()
  );

  // reference of the posting rules, written apart from the engine
  logic  frame_q;
  slot_t slot_q;
  logic  visit;
  slot_t visit_slot;

  assign visit = bus_q.valid || frame_q;
  assign visit_slot = bus_q.valid ? '0 : slot_q;

  logic [NumSlots-1:0] enable_q;
  logic [NumSlots-1:0] restart_q;
  logic [NumSlots-1:0] loop_q;
  gen_t [NumSlots-1:0] gen_q;
  logic [NumSlots-1:0] post_valid_q;
  logic [NumSlots-1:0] post_loop_q;
  logic [NumSlots-1:0] post_sec_q;
  sec_t [NumSlots-1:0] post_index_q;
  sec_t [NumSlots-1:0] epoch_mod_q;
  logic [NumSlots-1:0] visit_epoch_q;
  logic [NumSlots-1:0] epoch_q;
  logic [NumSlots-1:0][2:0] age_q;
  logic [3:0] sec_load_q;
  sec_t [3:0] sec_index_q;

  logic expect_apply;
  logic expect_sec_load;
  sec_t expect_index;

  // a loop post lands on the count of the epoch that this visit starts
  always_comb begin
    expect_apply = visit && enable_q[visit_slot] && !restart_q[visit_slot] &&
                   epoch_q[visit_slot] && post_valid_q[visit_slot];
    expect_sec_load = expect_apply && post_sec_q[visit_slot];
    expect_index = post_index_q[visit_slot];
    if (post_loop_q[visit_slot]) begin
      expect_index = sec_t'((6'(epoch_mod_q[visit_slot]) + 6'd1 + 6'(post_index_q[visit_slot])) %
                            6'(SecPeriod));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q       <= 1'b0;
      slot_q        <= '0;
      enable_q      <= '0;
      restart_q     <= '0;
      loop_q        <= '0;
      gen_q         <= '0;
      post_valid_q  <= '0;
      post_loop_q   <= '0;
      post_sec_q    <= '0;
      post_index_q  <= '0;
      epoch_mod_q   <= '0;
      visit_epoch_q <= '0;
      epoch_q       <= '0;
      age_q         <= '1;
      sec_load_q    <= '0;
      sec_index_q   <= '0;
    end else begin
      if (bus_q.valid) begin
        frame_q <= 1'b1;
        slot_q  <= slot_t'(1);
      end else if (frame_q) begin
        frame_q <= slot_q != LastSlot;
        slot_q  <= slot_q + 1'b1;
      end
      sec_load_q  <= {sec_load_q[2:0], expect_sec_load};
      sec_index_q <= {sec_index_q[2:0], expect_index};

      for (int s = 0; s < NumSlots; s++) begin
        logic hit;
        logic host_post;
        hit = cmd_valid && cmd_slot_i == slot_t'(s);

        // commit of the visit answered now, unless OPEN or CLOSE came within its flight
        if (rsp.valid && rsp.slot == slot_t'(s) && age_q[s] > 3'd5 &&
            !(hit && (cmd_op == ChanOpen || cmd_op == ChanClose))) begin
          epoch_q[s] <= rsp.wrap;
          if (visit_epoch_q[s]) begin
            epoch_mod_q[s] <= (epoch_mod_q[s] == sec_t'(SecPeriod - 1)) ? '0 :
                epoch_mod_q[s] + 1'b1;
          end
        end
        if (hit && (cmd_op == ChanOpen || cmd_op == ChanClose)) begin
          age_q[s] <= '0;
        end else if (age_q[s] != '1) begin
          age_q[s] <= age_q[s] + 1'b1;
        end

        host_post = post_valid_q[s] && !post_loop_q[s];
        if (visit && visit_slot == slot_t'(s)) begin
          restart_q[s] <= 1'b0;
          visit_epoch_q[s] <= !restart_q[s] && epoch_q[s];
          if (restart_q[s]) begin
            epoch_q[s] <= 1'b0;
            epoch_mod_q[s] <= '0;
          end
          if (expect_apply) begin
            post_valid_q[s] <= 1'b0;
            host_post = 1'b0;
          end
        end

        if (hit) begin
          gen_q[s] <= gen_q[s] + 1'b1;
          unique case (cmd_op)
            ChanOpen: begin
              enable_q[s] <= 1'b1;
              restart_q[s] <= 1'b1;
              loop_q[s] <= 1'b0;
              post_valid_q[s] <= 1'b0;
            end
            ChanClose: begin
              enable_q[s] <= 1'b0;
              restart_q[s] <= 1'b1;
              loop_q[s] <= 1'b0;
              post_valid_q[s] <= 1'b0;
            end
            ChanSteer: begin
              post_valid_q[s] <= 1'b1;
              post_loop_q[s]  <= 1'b0;
              post_sec_q[s]   <= cmd_sec_valid_i;
              post_index_q[s] <= sec_index;
            end
            ChanLoopsOn: loop_q[s] <= 1'b1;
            ChanLoopsOff: begin
              loop_q[s] <= 1'b0;
              if (post_loop_q[s]) begin
                post_valid_q[s] <= 1'b0;
              end
            end
            default: gen_q[s] <= gen_q[s];
          endcase
        end else if (post_valid && post_slot_i == slot_t'(s) && loop_q[s] &&
                     post_gen_i == gen_q[s] && !host_post) begin
          post_valid_q[s] <= 1'b1;
          post_loop_q[s]  <= 1'b1;
          post_sec_q[s]   <= post_sec_valid_i;
          post_index_q[s] <= sec_index;
        end
      end
    end
  end

  logic unused;
  assign unused = ^{code_cfg, req.init, req.early_next, req.late_prev};

  // induction helpers, engine state against the reference
  logic                frame_matches;
  logic                stages_distinct;
  logic [NumSlots-1:0] flags_match;
  logic [NumSlots-1:0] post_fields_match;
  logic [NumSlots-1:0] dump_select_legal;
  logic [NumSlots-1:0] epoch_matches;
  logic [NumSlots-1:0] count_matches;
  logic [NumSlots-1:0] post_index_stored;

  always_comb begin
    frame_matches = u_engine.frame_run_q == frame_q && u_engine.frame_slot_q == slot_q &&
        (!frame_q || (slot_q != '0 && slot_q <= LastSlot && gap_q == 4'(slot_q))) &&
        (!bus_q.valid || gap_q == '0);

    // frames start nine or more cycles apart, so no slot is active in two stages
    stages_distinct = 1'b1;
    for (int j = 0; j < LastStage; j++) begin
      for (int k = j + 1; k <= LastStage; k++) begin
        if (u_engine.stage_active[j] && u_engine.stage_active[k] &&
            u_engine.stage_slot[j] == u_engine.stage_slot[k]) begin
          stages_distinct = 1'b0;
        end
      end
    end

    for (int s = 0; s < NumSlots; s++) begin
      logic init_in_flight;
      init_in_flight =
          u_engine.active_q[1] && u_engine.s1_q.init && u_engine.s1_q.slot == slot_t'(s) ||
          u_engine.active_q[2] && u_engine.s2_q.init && u_engine.s2_q.slot == slot_t'(s) ||
          u_engine.active_q[3] && u_engine.s3_q.init && u_engine.s3_q.slot == slot_t'(s) ||
          u_engine.active_q[4] && u_engine.s4_q.init && u_engine.s4_q.slot == slot_t'(s) ||
          u_engine.active_q[5] && u_engine.s5_q.init && u_engine.s5_q.slot == slot_t'(s) ||
          u_engine.active_q[6] && u_engine.s6_q.init && u_engine.s6_q.slot == slot_t'(s);
      flags_match[s] = open[s] == enable_q[s] && u_engine.restart[s] == restart_q[s] &&
          loop_mode[s] == loop_q[s] && gen[s] == gen_q[s];
      post_fields_match[s] = !u_engine.pending[s].coh_valid &&
          (!post_valid_q[s] || (u_engine.pending[s].from_loop == post_loop_q[s] &&
          u_engine.pending[s].sec_valid == post_sec_q[s]));
      dump_select_legal[s] = u_engine.coh_q[s] == Coh1 &&
          u_engine.epoch_sec_q[s] < sec_t'(SecPeriod);
      // the restart visit clears the reference flag at once, the engine only at its commit
      epoch_matches[s] = u_engine.epoch_start_q[s] == epoch_q[s] || !enable_q[s] ||
          restart_q[s] || init_in_flight;
      count_matches[s] = epoch_mod_q[s] < sec_t'(SecPeriod) &&
          u_engine.epoch_mod_q[s] < sec_t'(SecPeriod) &&
          (u_engine.epoch_mod_q[s] == epoch_mod_q[s] || !enable_q[s] || restart_q[s] ||
          init_in_flight);
      // the secondary index field is the low end of both update words
      post_index_stored[s] = post_index_q[s] < sec_t'(SecPeriod) && (!post_valid_q[s] ||
          post_index_q[s] == (post_loop_q[s] ? sec_t'(u_engine.u_cmd.u_loop_ram.mem_q[s]) :
          sec_t'(u_engine.u_cmd.u_host_ram.mem_q[s])));
    end
  end

  // a post leaves the pending register only at a dump epoch visit or by a command
  `CPH_ASSERT(pending_matches, pending == post_valid_q)
  // the applied post reaches the code generator request of that visit
  `CPH_ASSERT(sec_load_matches, req.valid |-> req.sec_load == sec_load_q[3])
  // a loop post loads its offset plus the count of its landing epoch, and a STEER its own index
  `CPH_ASSERT(sec_index_matches, req.valid && req.sec_load |-> req.sec_phase == sec_index_q[3])

  `CPH_ASSERT(frame_in_step, frame_matches)
  `CPH_ASSERT(one_stage_per_slot, stages_distinct)
  `CPH_ASSERT(slot_flags_match, &flags_match)
  `CPH_ASSERT(post_fields_in_step, &post_fields_match)
  `CPH_ASSERT(one_epoch_intervals, &dump_select_legal)
  `CPH_ASSERT(epoch_flags_match, &epoch_matches)
  `CPH_ASSERT(epoch_counts_match, &count_matches)
  `CPH_ASSERT(post_indices_stored, &post_index_stored)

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
      assert (pending == post_valid_q);
      assert (!req.valid || req.sec_load == sec_load_q[3]);
      assert (!(req.valid && req.sec_load) || req.sec_phase == sec_index_q[3]);
      assert (frame_matches);
      assert (stages_distinct);
      assert (&flags_match);
      assert (&post_fields_match);
      assert (&dump_select_legal);
      assert (&epoch_matches);
      assert (&count_matches);
      assert (&post_index_stored);
      cover (expect_apply && post_loop_q[visit_slot]);
      cover (expect_sec_load);
      cover (expect_sec_load && post_loop_q[visit_slot] &&
             expect_index < post_index_q[visit_slot]);
    end
  end
`endif

endmodule
