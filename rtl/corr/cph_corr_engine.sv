`include "cph_assert.svh"

module cph_corr_engine
  import cph_pkg::*;
  import cph_corr_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  sample_bus_t                 bus_i,
    input  logic                        cmd_valid_i,
    input  slot_t                       cmd_slot_i,
    input  chan_cmd_t                   cmd_i,
    input  logic                        post_valid_i,
    input  slot_t                       post_slot_i,
    input  loop_post_t                  post_i,
    output code_req_t                   code_req_o,
    output slot_cfg_t                   code_cfg_o,
    input  code_rsp_t                   code_rsp_i,
    output logic         [NumSlots-1:0] open_o,
    output logic         [NumSlots-1:0] loop_mode_o,
    output logic         [NumSlots-1:0] pending_o,
    output gen_t         [NumSlots-1:0] gen_o,
    input  slot_t                       status_slot_i,
    output chan_status_t                status_o,
    output logic         [NumSlots-1:0] rec_pending_o,
    input  slot_t                       rec_slot_i,
    input  beat_rd_t                    rec_rd_i,
    input  logic                        rec_take_i,
    output logic         [        63:0] rec_beat_o,
    output logic                        rec_busy_o,
    output logic         [NumSlots-1:0] loop_pending_o,
    input  slot_t                       loop_slot_i,
    input  logic                        loop_take_i,
    output mbox_loop_t                  loop_entry_o,
    output logic                        loop_dump_valid_o,
    output slot_t                       loop_dump_slot_o,
    output snap_wr_t                    snap_o,
    output logic                        dump_lost_o
);

  localparam slot_t LastSlot = slot_t'(NumSlots - 1);
  localparam int unsigned LastStage = 6;

  // slot control and command path
  logic          [NumSlots-1:0]       enable;
  band_e         [NumSlots-1:0]       band;
  logic          [NumSlots-1:0]       rec_en;
  logic          [        31:0]       half_spacing;
  logic          [        31:0]       init_carr_fcw;
  logic          [        31:0]       init_code_fcw;
  update_t                            update;
  slot_cfg_t                          code_cfg;
  logic          [NumSlots-1:0]       restart;
  logic          [NumSlots-1:0]       kill;
  update_flags_t [NumSlots-1:0]       pending;
  gen_t          [NumSlots-1:0]       gen;
  logic          [NumSlots-1:0]       loop_mode;
  logic          [NumSlots-1:0][15:0] replaced;
  logic          [NumSlots-1:0][15:0] lost;

  logic                               s0_valid;
  slot_t                              s0_slot;
  logic                               s0_active;
  logic                               s0_apply;
  slot_t                              read_slot;
  logic                               code_read;
  slot_t                              code_slot;

  cph_corr_cmd u_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_slot_i    (cmd_slot_i),
      .cmd_i         (cmd_i),
      .post_valid_i  (post_valid_i),
      .post_slot_i   (post_slot_i),
      .post_i        (post_i),
      .visit_valid_i (s0_valid),
      .visit_slot_i  (s0_slot),
      .visit_apply_i (s0_apply),
      .read_slot_i   (read_slot),
      .code_read_i   (code_read),
      .code_slot_i   (code_slot),
      .enable_o      (enable),
      .band_o        (band),
      .rec_en_o      (rec_en),
      .half_spacing_o(half_spacing),
      .carr_fcw_o    (init_carr_fcw),
      .code_fcw_o    (init_code_fcw),
      .update_o      (update),
      .code_cfg_o    (code_cfg),
      .restart_o     (restart),
      .kill_o        (kill),
      .pending_o     (pending),
      .gen_o         (gen),
      .loop_mode_o   (loop_mode),
      .replaced_o    (replaced)
  );

  // epoch and dump select bits of every slot, kept in flops for the first stage
  logic  [NumSlots-1:0]      epoch_start_q;
  sec_t  [NumSlots-1:0]      epoch_sec_q;
  coh_e  [NumSlots-1:0]      coh_q;

  // epoch count modulo 20 and epochs since the last dump of every slot, for loop posts and the
  // loops' alignment fields
  sec_t  [NumSlots-1:0]      epoch_mod_q;
  logic  [NumSlots-1:0][4:0] span_q;

  // slot sequencer, slot s starts in cycle T+1+s
  logic                      frame_run_q;
  slot_t                     frame_slot_q;

  assign s0_valid = bus_i.valid || frame_run_q;
  assign s0_slot  = bus_i.valid ? '0 : frame_slot_q;

  logic        state_re;
  slot_state_t state_rdata;
  logic        state_we;
  slot_t       state_waddr;
  slot_state_t state_wdata;

  // The read runs one cycle ahead of the first stage. Between frames it keeps reading slot 0,
  // because the strobe of the next frame is not known a cycle early. Slot 0 was written back
  // by then, six cycles after its own first stage.
  assign state_re  = 1'b1;
  assign read_slot = (s0_valid && s0_slot < LastSlot) ? s0_slot + 1'b1 : '0;

  cph_ram_1r1w #(
      .Width($bits(slot_state_t)),
      .Depth(NumSlots)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (state_re),
      .raddr_i(read_slot),
      .rdata_o(state_rdata),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_run_q  <= 1'b0;
      frame_slot_q <= '0;
    end else if (bus_i.valid) begin
      frame_run_q  <= 1'b1;
      frame_slot_q <= slot_t'(1);
    end else if (frame_run_q) begin
      frame_run_q  <= frame_slot_q != LastSlot;
      frame_slot_q <= frame_slot_q + 1'b1;
    end
  end

  // S0: slot state read, epoch and update decision
  visit_t s0_visit;
  logic   s0_epoch;
  logic   s0_init;

  always_comb begin
    s0_visit  = '0;
    s0_init   = 1'b0;
    s0_epoch  = 1'b0;
    s0_active = 1'b0;
    s0_apply  = 1'b0;
    if (s0_valid && s0_slot <= LastSlot) begin
      s0_active = enable[s0_slot];
      s0_init = restart[s0_slot];
      s0_epoch = !s0_init && epoch_start_q[s0_slot];
      s0_visit.dump = s0_active && s0_epoch && coh_boundary(coh_q[s0_slot], epoch_sec_q[s0_slot]);
      s0_apply = s0_visit.dump && update.valid;

      s0_visit.slot = s0_slot;
      s0_visit.init = s0_init;
      s0_visit.apply = s0_apply;
      s0_visit.tic = bus_i.tic;
      s0_visit.rec_en = rec_en[s0_slot];
      s0_visit.loop_mode = loop_mode[s0_slot];
      s0_visit.gen = gen[s0_slot];
      s0_visit.rx_time = bus_i.rx_time;
      s0_visit.sample = (band[s0_slot] <= BandL5) ? bus_i.sample[band[s0_slot]] : '0;
      s0_visit.half_spacing = half_spacing;
      s0_visit.epoch_start = s0_epoch;

      if (s0_init) begin
        s0_visit.carr_fcw_next = init_carr_fcw;
        s0_visit.code_fcw_next = init_code_fcw;
      end else begin
        s0_visit.phase         = state_rdata.phase;
        s0_visit.frac          = state_rdata.frac;
        s0_visit.slew          = state_rdata.slew;
        s0_visit.carr_fcw_next = state_rdata.carr_fcw;
        s0_visit.code_fcw_next = state_rdata.code_fcw;
      end

      if (s0_apply) begin
        s0_visit.carr_fcw_next = update.carr_fcw;
        s0_visit.code_fcw_next = update.code_fcw;
        s0_visit.slew_frac     = update.slew_frac;
        s0_visit.slew_chips    = update.slew_chips;
        s0_visit.from_loop     = update.from_loop;
        s0_visit.coh_valid     = update.coh_valid;
        s0_visit.coh           = update.coh;
        s0_visit.sec_valid     = update.sec_valid;
        s0_visit.sec_phase     = update.sec_phase;
        // a loop post holds the index less the epoch count, and this visit starts an epoch
        if (update.from_loop) begin
          s0_visit.sec_phase =
              sec_add(update.sec_phase, sec_add(epoch_mod_q[s0_slot], sec_t'(1)));
        end
      end
    end
  end

  // pipeline registers; only the active bits are reset
  // each stage register carries the whole visit, and synthesis trims the fields no later stage reads
  /* verilator lint_off UNUSEDSIGNAL */
  visit_t               s1_q;
  visit_t               s2_q;
  visit_t               s3_q;
  visit_t               s4_q;
  visit_t               s5_q;
  visit_t               s6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  visit_t               s1_d;
  visit_t               s2_d;
  visit_t               s3_d;
  logic   [LastStage:1] active_q;
  logic   [LastStage:1] active_d;
  logic                 req_valid_q;
  logic                 req_valid_d;

  // S1 to S3: carrier and code NCOs, wipe-off
  cph_corr_nco u_nco (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_i(active_q[3:2]),
      .s1_i    (s1_q),
      .s2_i    (s2_q),
      .s3_i    (s3_q),
      .s1_o    (s1_d),
      .s2_o    (s2_d),
      .s3_o    (s3_d)
  );

  // a command that restarts the slot discards its visits in flight
  assign active_d[1] = s0_active;
  assign active_d[2] = active_q[1];
  assign active_d[3] = active_q[2];
  assign active_d[4] = active_q[3] && !kill[s3_q.slot];
  assign active_d[5] = active_q[4];
  assign active_d[6] = active_q[5];
  assign req_valid_d = active_d[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= '0;
      req_valid_q <= 1'b0;
    end else begin
      active_q    <= active_d;
      req_valid_q <= req_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= s0_visit;
    s2_q <= s1_d;
    s3_q <= s2_d;
    s4_q <= s3_d;
    s5_q <= s4_q;
    s6_q <= s5_q;
  end

  // S4: code generator request
  always_comb begin
    code_req_o            = '0;
    code_req_o.valid      = req_valid_q;
    code_req_o.slot       = s4_q.slot;
    code_req_o.init       = s4_q.init;
    code_req_o.step       = s4_q.step;
    code_req_o.early_next = s4_q.early_next;
    code_req_o.late_prev  = s4_q.late_prev;
    code_req_o.sec_load   = s4_q.apply && s4_q.sec_valid;
    code_req_o.sec_phase  = s4_q.sec_phase;
  end

  // code settings of the request, read in S3
  assign code_read  = active_q[3];
  assign code_slot  = s3_q.slot;
  assign code_cfg_o = code_cfg;

  // S6: accumulate, dump and write back
  logic             commit;
  logic             dump;
  logic             acc_re;
  sums_t            acc_old_q;
  dump_hdr_t        dump_hdr;
  logic      [63:0] prior_phase;
  logic      [31:0] prior_frac;
  logic      [31:0] s6_epoch;

  assign commit = active_q[6] && !kill[s6_q.slot];
  assign acc_re = active_q[5];
  assign dump   = commit && s6_q.dump;

  cph_corr_accum u_accum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (acc_re),
      .read_slot_i  (s5_q.slot),
      .active_i     (active_q[6]),
      .commit_i     (commit),
      .visit_i      (s6_q),
      .early_i      (code_rsp_i.early),
      .prompt_i     (code_rsp_i.prompt),
      .late_i       (code_rsp_i.late),
      .sums_o       (acc_old_q),
      .hdr_o        (dump_hdr),
      .prior_phase_o(prior_phase),
      .prior_frac_o (prior_frac),
      .epoch_o      (s6_epoch)
  );

  always_comb begin
    state_we             = commit;
    state_waddr          = s6_q.slot;
    state_wdata.phase    = s6_q.phase_next;
    state_wdata.frac     = s6_q.frac_next;
    state_wdata.slew     = s6_q.slew;
    state_wdata.carr_fcw = s6_q.carr_fcw_next;
    state_wdata.code_fcw = s6_q.code_fcw_next;
  end

  // the count, index and length below still hold the values that S0 of this visit read
  sec_t            epoch_mod;
  logic      [4:0] span;
  dump_hdr_t       mbox_hdr;

  always_comb begin
    epoch_mod = epoch_mod_q[s6_q.slot];
    span = span_q[s6_q.slot];
    if (s6_q.init) begin
      epoch_mod = '0;
      span = '0;
    end else if (s6_q.epoch_start) begin
      epoch_mod = sec_add(epoch_mod, sec_t'(1));
      span = s6_q.dump ? 5'd1 : span + 5'd1;
    end

    mbox_hdr                 = dump_hdr;
    mbox_hdr.align.epoch_mod = epoch_mod;
    mbox_hdr.align.sec_index = epoch_sec_q[s6_q.slot];
    mbox_hdr.align.coh       = coh_q[s6_q.slot];
    mbox_hdr.align.epochs    = span_q[s6_q.slot];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_start_q <= '0;
      epoch_sec_q   <= '0;
      coh_q         <= {NumSlots{Coh1}};
      epoch_mod_q   <= '0;
      span_q        <= '0;
    end else if (commit) begin
      epoch_mod_q[s6_q.slot]   <= epoch_mod;
      span_q[s6_q.slot]        <= span;
      epoch_start_q[s6_q.slot] <= code_rsp_i.wrap;
      if (code_rsp_i.wrap) begin
        epoch_sec_q[s6_q.slot] <= code_rsp_i.sec_next;
      end
      if (s6_q.init) begin
        coh_q[s6_q.slot] <= Coh1;
      end else if (s6_q.apply && s6_q.coh_valid) begin
        coh_q[s6_q.slot] <= s6_q.coh;
      end
    end
  end

  // dump mailbox
  cph_corr_mbox u_mbox (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (dump),
      .wr_slot_i        (s6_q.slot),
      .wr_hdr_i         (mbox_hdr),
      .wr_sums_i        (acc_old_q),
      .wr_rec_i         (s6_q.rec_en),
      .wr_loop_i        (s6_q.loop_mode),
      .rec_pending_o    (rec_pending_o),
      .rec_slot_i       (rec_slot_i),
      .rec_rd_i         (rec_rd_i),
      .rec_take_i       (rec_take_i),
      .rec_beat_o       (rec_beat_o),
      .rec_busy_o       (rec_busy_o),
      .loop_pending_o   (loop_pending_o),
      .loop_slot_i      (loop_slot_i),
      .loop_take_i      (loop_take_i),
      .loop_entry_o     (loop_entry_o),
      .loop_dump_valid_o(loop_dump_valid_o),
      .loop_dump_slot_o (loop_dump_slot_o),
      .dump_lost_o      (dump_lost_o),
      .lost_o           (lost)
  );

  // TIC snapshot
  snap_wr_t snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else begin
      snap_q.valid <= commit && s6_q.tic;
      snap_q.slot  <= s6_q.slot;
      if (commit && s6_q.tic) begin
        snap_q.snap.chip        <= code_rsp_i.chip;
        snap_q.snap.code_frac   <= prior_frac;
        snap_q.snap.epoch       <= s6_epoch;
        snap_q.snap.carr_cycles <= prior_phase[63:32];
        snap_q.snap.carr_phase  <= prior_phase[31:0];
        snap_q.snap.carr_fcw    <= s6_q.carr_fcw_next;
        snap_q.snap.code_fcw    <= s6_q.code_fcw_next;
        snap_q.snap.slewing     <= s6_q.slewing;
        snap_q.snap.loop_mode   <= s6_q.loop_mode;
      end
    end
  end

  assign snap_o = snap_q;

  logic unused_rsp;
  assign unused_rsp = ^{code_rsp_i.valid, code_rsp_i.slot, code_rsp_i.sec};

  // per-slot outputs
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    assign open_o[s]      = enable[s];
    assign loop_mode_o[s] = loop_mode[s];
    assign pending_o[s]   = pending[s].valid;
    assign gen_o[s]       = gen[s];
  end

  // status window
  cph_corr_status u_status (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .commit_i   (commit),
      .visit_i    (s6_q),
      .epoch_i    (s6_epoch),
      .enable_i   (enable),
      .loop_mode_i(loop_mode),
      .pending_i  (pending_o),
      .restart_i  (restart),
      .gen_i      (gen),
      .replaced_i (replaced),
      .lost_i     (lost),
      .slot_i     (status_slot_i),
      .status_o   (status_o)
  );

  // visits that still write back their slot
  logic  [ LastStage:0] stage_active;
  slot_t [ LastStage:0] stage_slot;
  logic  [NumSlots-1:0] in_flight;

  assign stage_active = {active_q, s0_active};
  assign stage_slot   = {s6_q.slot, s5_q.slot, s4_q.slot, s3_q.slot, s2_q.slot, s1_q.slot, s0_slot};

  always_comb begin
    in_flight = '0;
    for (int k = 0; k <= LastStage; k++) begin
      if (stage_active[k]) begin
        in_flight[stage_slot[k]] = 1'b1;
      end
    end
  end

  // register file hazards
  `CPH_ASSERT(write_back_before_read, state_re |-> !in_flight[read_slot])
  // an OPEN in the cycle of the code settings read discards the visit, so the read needs no
  // forwarding
  `CPH_ASSERT(
      code_read_not_opened,
      active_q[3] && cmd_valid_i && cmd_i.op == ChanOpen && cmd_slot_i == s3_q.slot |-> !active_d[4])

  // frame and pipeline checks
  `CPH_ASSERT(frame_spacing, bus_i.valid |-> !frame_run_q)
  `CPH_ASSERT(frame_slot_range, frame_run_q |-> frame_slot_q <= LastSlot)
  `CPH_ASSERT(code_rsp_valid, code_rsp_i.valid == $past(req_valid_q, CodeLatency))
  `CPH_ASSERT(code_rsp_slot, code_rsp_i.valid |-> code_rsp_i.slot == s6_q.slot)
  `CPH_ASSERT(commit_has_rsp, commit |-> code_rsp_i.valid)
  `CPH_ASSERT(apply_on_dump, s0_apply |-> s0_visit.dump && !s0_init)
  `CPH_ASSERT(init_no_epoch, s0_valid && s0_init |-> !s0_visit.dump)
  `CPH_ASSERT(wrap_needs_step, commit && code_rsp_i.wrap |-> s6_q.step)
  `CPH_ASSERT(dump_on_epoch, dump |-> s6_q.epoch_start)
  `CPH_ASSERT(dump_span_bound, dump |-> span_q[s6_q.slot] <= 5'(SecPeriod))

`ifndef SYNTHESIS
  // the count modulo 20 follows the epoch count until that wraps
  logic [NumSlots-1:0] epoch_wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_wrapped_q <= '0;
    end else if (commit) begin
      epoch_wrapped_q[s6_q.slot] <= !s6_q.init &&
          (epoch_wrapped_q[s6_q.slot] || (s6_q.epoch_start && s6_epoch == '0));
    end
  end

  `CPH_ASSERT(epoch_mod_count,
              commit && !epoch_wrapped_q[s6_q.slot] && !(s6_q.epoch_start && s6_epoch == '0)
              |-> 32'(epoch_mod) == s6_epoch % 32'(SecPeriod))

  // index loaded by an applied update, against the word that S0 read and the count modulo 20 of
  // the landing epoch as its mailbox entry reports it
  `CPH_ASSERT(loop_index_loaded,
              commit && s6_q.apply && s6_q.sec_valid && s6_q.from_loop
              |-> $past(code_req_o.valid && code_req_o.sec_load, CodeLatency) &&
                  32'($past(code_req_o.sec_phase, CodeLatency)) ==
                  (32'(epoch_mod) + 32'($past(update.sec_phase, LastStage))) % 32'(SecPeriod))
  `CPH_ASSERT(steer_index_loaded,
              commit && s6_q.apply && s6_q.sec_valid && !s6_q.from_loop
              |-> $past(code_req_o.valid && code_req_o.sec_load, CodeLatency) &&
                  $past(code_req_o.sec_phase, CodeLatency) == $past(update.sec_phase, LastStage))
`endif
  `CPH_ASSERT(visit_mode_with_gen,
              commit && s6_q.gen == gen[s6_q.slot] |-> s6_q.loop_mode == loop_mode[s6_q.slot])
  `CPH_ASSERT_KNOWN(code_req_known, code_req_o.valid)
  `CPH_ASSERT_KNOWN(snap_valid_known, snap_o.valid)
  `CPH_ASSERT(snap_held_between, $changed(snap_q.snap) |-> snap_q.valid)

  // update, slew and restart cases
  `CPH_COVER(update_applied, dump && s6_q.apply)
  `CPH_COVER(loop_phase_applied, dump && s6_q.apply && s6_q.from_loop && s6_q.sec_valid)
  `CPH_COVER(steer_misses_epoch,
             s0_visit.dump && cmd_valid_i && cmd_slot_i == s0_slot && cmd_i.op == ChanSteer)
  `CPH_COVER(tic_on_epoch, commit && s6_q.tic && s6_q.epoch_start)
  `CPH_COVER(loops_during_visit, commit && s6_q.loop_mode != loop_mode[s6_q.slot])
  `CPH_COVER(restart_discards_visit,
             active_q[3] && kill[s3_q.slot] || active_q[6] && kill[s6_q.slot])

endmodule
