`include "cph_assert.svh"

module cph_corr_engine
  import cph_pkg::*;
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

  typedef struct packed {
    slot_t              slot;
    logic               init;
    logic               dump;
    logic               apply;
    logic               tic;
    logic               rec_en;
    rx_time_t           rx_time;
    sample_t sample;
    logic [31:0]        half_spacing;
    logic [63:0]        phase;
    logic [63:0]        phase_next;
    logic               phase_carry;
    logic [31:0]        frac;
    logic [31:0]        frac_next;
    logic               slew_carry;
    logic               code_carry;
    logic signed [31:0] slew;
    logic               slewing;
    logic               step;
    logic               early_next;
    logic               late_prev;
    logic [31:0]        carr_fcw_next;
    logic [31:0]        code_fcw_next;
    logic [31:0]        slew_frac;
    logic signed [31:0] slew_chips;
    logic               from_loop;
    logic               coh_valid;
    coh_e               coh;
    logic               sec_valid;
    sec_t               sec_phase;
    logic               epoch_start;
    logic signed [7:0]  mix_i;
    logic signed [7:0]  mix_q;
  } visit_t;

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
  logic  [NumSlots-1:0] epoch_start_q;
  sec_t  [NumSlots-1:0] epoch_sec_q;
  coh_e  [NumSlots-1:0] coh_q;

  // slot sequencer, slot s starts in cycle T+1+s
  logic                 frame_run_q;
  slot_t                frame_slot_q;

  assign s0_valid = bus_i.valid || frame_run_q;
  assign s0_slot  = bus_i.valid ? '0 : frame_slot_q;

  // NCO state, written by the pipeline only
  typedef struct packed {
    logic [63:0]        phase;
    logic [31:0]        frac;
    logic signed [31:0] slew;
    logic [31:0]        carr_fcw;
    logic [31:0]        code_fcw;
  } slot_state_t;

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
      end
    end
  end

  // pipeline registers; only the active bits are reset
  // each stage register carries the whole visit, and synthesis trims the fields no later stage reads
  /* verilator lint_off UNUSEDSIGNAL */
  visit_t             s1_q;
  visit_t             s2_q;
  visit_t             s3_q;
  visit_t             s4_q;
  visit_t             s5_q;
  visit_t             s6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  visit_t             s1_d;
  visit_t             s2_d;
  visit_t             s3_d;
  logic        [ 6:1] active_q;
  logic        [ 6:1] active_d;
  logic               req_valid_q;
  logic               req_valid_d;

  // S1: low phase add, slew fraction, wipe-off, early and late select
  logic signed [ 7:0] cos_value;
  logic signed [ 7:0] sin_value;
  logic signed [ 7:0] sample_i;
  logic signed [ 7:0] sample_q;
  logic        [31:0] early_sum;

  always_comb begin
    s1_d = s1_q;

    unique case (s1_q.phase[31:29])
      3'd0: begin
        cos_value = 8'sd2;
        sin_value = 8'sd1;
      end
      3'd1: begin
        cos_value = 8'sd1;
        sin_value = 8'sd2;
      end
      3'd2: begin
        cos_value = -8'sd1;
        sin_value = 8'sd2;
      end
      3'd3: begin
        cos_value = -8'sd2;
        sin_value = 8'sd1;
      end
      3'd4: begin
        cos_value = -8'sd2;
        sin_value = -8'sd1;
      end
      3'd5: begin
        cos_value = -8'sd1;
        sin_value = -8'sd2;
      end
      3'd6: begin
        cos_value = 8'sd1;
        sin_value = -8'sd2;
      end
      default: begin
        cos_value = 8'sd2;
        sin_value = -8'sd1;
      end
    endcase
    sample_i = {{4{s1_q.sample.i[3]}}, s1_q.sample.i};
    sample_q = {{4{s1_q.sample.q[3]}}, s1_q.sample.q};
    s1_d.mix_i = sample_i * cos_value + sample_q * sin_value;
    s1_d.mix_q = sample_q * cos_value - sample_i * sin_value;

    {s1_d.phase_carry, s1_d.phase_next[31:0]} = {1'b0, s1_q.phase[31:0]} +
                                                 {1'b0, s1_q.carr_fcw_next};
    {s1_d.slew_carry, s1_d.frac_next} = {1'b0, s1_q.frac} + {1'b0, s1_q.slew_frac};
    s1_d.slew = s1_q.slew + s1_q.slew_chips;

    {s1_d.early_next, early_sum} = {1'b0, s1_q.frac} + {1'b0, s1_q.half_spacing};
    s1_d.late_prev = s1_q.frac < s1_q.half_spacing;
  end

  // S2: high phase add, code NCO add, slew carry
  always_comb begin
    s2_d = s2_q;
    s2_d.phase_next[63:32] = s2_q.phase[63:32] + {32{s2_q.carr_fcw_next[31]}} +
                             32'(s2_q.phase_carry);
    {s2_d.code_carry, s2_d.frac_next} = {1'b0, s2_q.frac_next} + {1'b0, s2_q.code_fcw_next};
    s2_d.slew = s2_q.slew + 32'(s2_q.slew_carry);
  end

  // S3: step decision against the outstanding slew
  logic s3_ahead;
  logic s3_behind;

  always_comb begin
    s3_d = s3_q;
    s3_d.slewing = s3_q.slew != '0;
    s3_ahead = s3_d.slewing && !s3_q.slew[31];
    s3_behind = s3_q.slew[31];
    s3_d.step = !s3_q.init && (s3_ahead || (s3_q.code_carry && !s3_behind));
    if (s3_ahead && !s3_q.code_carry) begin
      s3_d.slew = s3_q.slew - 1'b1;
    end else if (s3_behind && s3_q.code_carry) begin
      s3_d.slew = s3_q.slew + 1'b1;
    end
  end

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
  logic                    commit;
  logic                    dump;
  chip_val_t [NumSums-1:0] replica;
  logic                    acc_re;
  sums_t                   acc_old_q;
  sums_t                   acc_base;
  sums_t                   acc_new;
  dump_hdr_t               dump_hdr;

  assign commit = active_q[6] && !kill[s6_q.slot];
  assign acc_re = active_q[5];
  assign dump   = commit && s6_q.dump;

  assign replica[SumDataEarly]   = code_rsp_i.early.data;
  assign replica[SumDataPrompt]  = code_rsp_i.prompt.data;
  assign replica[SumDataLate]    = code_rsp_i.late.data;
  assign replica[SumPilotEarly]  = code_rsp_i.early.pilot;
  assign replica[SumPilotPrompt] = code_rsp_i.prompt.pilot;
  assign replica[SumPilotLate]   = code_rsp_i.late.pilot;

  logic signed [7:0] term_i[NumSums];
  logic signed [7:0] term_q[NumSums];

  always_comb begin
    acc_base = (s6_q.init || s6_q.dump) ? '0 : acc_old_q;
    for (int k = 0; k < NumSums; k++) begin
      term_i[k] = '0;
      term_q[k] = '0;
      if (replica[k].en) begin
        term_i[k] = replica[k].sign ? -s6_q.mix_i : s6_q.mix_i;
        term_q[k] = replica[k].sign ? -s6_q.mix_q : s6_q.mix_q;
      end
      acc_new[k].i = acc_base[k].i + {{24{term_i[k][7]}}, term_i[k]};
      acc_new[k].q = acc_base[k].q + {{24{term_q[k][7]}}, term_q[k]};
    end
  end

  // The state that the last visit of the slot left is read again in S5 for the dump, the
  // snapshot and the epoch count, which keeps it out of the pipeline registers.
  typedef struct packed {
    logic [63:0] phase;
    logic [31:0] frac;
    logic [31:0] carr_fcw;
    logic [31:0] code_fcw;
    logic [31:0] epoch;
    logic        slew_seen;
    logic        first;
  } prior_state_t;

  prior_state_t        prior_rdata;
  prior_state_t        prior_wdata;
  prior_state_t        prior;
  logic         [31:0] s6_epoch;

  cph_ram_1r1w #(
      .Width($bits(prior_state_t)),
      .Depth(NumSlots)
  ) u_prior_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (acc_re),
      .raddr_i(s5_q.slot),
      .rdata_o(prior_rdata),
      .we_i   (commit),
      .waddr_i(s6_q.slot),
      .wdata_i(prior_wdata)
  );

  assign s6_epoch = prior.epoch + 32'(s6_q.epoch_start);

  always_comb begin
    prior = prior_rdata;
    if (s6_q.init) begin
      prior          = '0;
      prior.carr_fcw = s6_q.carr_fcw_next;
      prior.code_fcw = s6_q.code_fcw_next;
      prior.first    = 1'b1;
    end
  end

  always_comb begin
    prior_wdata.phase     = s6_q.phase_next;
    prior_wdata.frac      = s6_q.frac_next;
    prior_wdata.carr_fcw  = s6_q.carr_fcw_next;
    prior_wdata.code_fcw  = s6_q.code_fcw_next;
    prior_wdata.epoch     = s6_epoch;
    prior_wdata.slew_seen = (prior.slew_seen && !s6_q.dump) || s6_q.slewing;
    prior_wdata.first     = prior.first && !s6_q.dump;
  end

  always_comb begin
    dump_hdr               = '0;
    dump_hdr.epoch         = s6_epoch;
    dump_hdr.rx_time       = s6_q.rx_time;
    dump_hdr.carr_fcw_used = prior.carr_fcw;
    dump_hdr.code_fcw_used = prior.code_fcw;
    dump_hdr.carr_fcw_next = s6_q.carr_fcw_next;
    dump_hdr.code_fcw_next = s6_q.code_fcw_next;
    dump_hdr.gen           = gen[s6_q.slot];
    dump_hdr.flags.applied = s6_q.apply;
    dump_hdr.flags.loop    = s6_q.apply && s6_q.from_loop;
    dump_hdr.flags.slew    = prior.slew_seen;
    dump_hdr.flags.first   = prior.first;
  end

  // the sums of the slot in S5 are read for S6
  cph_ram_1r1w #(
      .Width($bits(sums_t)),
      .Depth(NumSlots)
  ) u_acc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (acc_re),
      .raddr_i(s5_q.slot),
      .rdata_o(acc_old_q),
      .we_i   (commit),
      .waddr_i(s6_q.slot),
      .wdata_i(acc_new)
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_start_q <= '0;
      epoch_sec_q   <= '0;
      coh_q         <= {NumSlots{Coh1}};
    end else if (commit) begin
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
      .wr_hdr_i         (dump_hdr),
      .wr_sums_i        (acc_old_q),
      .wr_rec_i         (s6_q.rec_en),
      .wr_loop_i        (loop_mode[s6_q.slot]),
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
        snap_q.snap.code_frac   <= prior.frac;
        snap_q.snap.epoch       <= s6_epoch;
        snap_q.snap.carr_cycles <= prior.phase[63:32];
        snap_q.snap.carr_phase  <= prior.phase[31:0];
        snap_q.snap.carr_fcw    <= s6_q.carr_fcw_next;
        snap_q.snap.code_fcw    <= s6_q.code_fcw_next;
        snap_q.snap.slewing     <= s6_q.slewing;
        snap_q.snap.loop_mode   <= loop_mode[s6_q.slot];
      end
    end
  end

  assign snap_o = snap_q;

  logic unused_rsp;
  assign unused_rsp = ^{code_rsp_i.valid, code_rsp_i.slot, code_rsp_i.sec, early_sum};

  // per-slot outputs and status
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    assign open_o[s]      = enable[s];
    assign loop_mode_o[s] = loop_mode[s];
    assign pending_o[s]   = pending[s].valid;
    assign gen_o[s]       = gen[s];
  end

  // status window
  // The window reads copies of the slot state that are written with it, so status_o follows
  // status_slot_i by one cycle. A read in the cycle of a write-back returns the state before it.
  typedef struct packed {
    logic               slewing;
    logic signed [31:0] slew;
    logic [31:0]        epoch;
    logic [31:0]        carr_fcw;
    logic [31:0]        code_fcw;
  } status_copy_t;

  logic                status_re;
  status_copy_t        status_wdata;
  status_copy_t        status_rdata;
  logic                applied_we;
  logic         [31:0] applied_rdata;
  logic                start_we;
  rx_time_t            start_rdata;

  assign status_re  = status_slot_i <= LastSlot;
  assign applied_we = commit && s6_q.apply;
  assign start_we   = commit && s6_q.init;

  always_comb begin
    status_wdata.slewing  = s6_q.slew != '0;
    status_wdata.slew     = s6_q.slew;
    status_wdata.epoch    = s6_epoch;
    status_wdata.carr_fcw = s6_q.carr_fcw_next;
    status_wdata.code_fcw = s6_q.code_fcw_next;
  end

  cph_ram_1r1w #(
      .Width($bits(status_copy_t)),
      .Depth(NumSlots)
  ) u_status_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (status_re),
      .raddr_i(status_slot_i),
      .rdata_o(status_rdata),
      .we_i   (commit),
      .waddr_i(s6_q.slot),
      .wdata_i(status_wdata)
  );

  cph_ram_1r1w #(
      .Width(32),
      .Depth(NumSlots)
  ) u_applied_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (status_re),
      .raddr_i(status_slot_i),
      .rdata_o(applied_rdata),
      .we_i   (applied_we),
      .waddr_i(s6_q.slot),
      .wdata_i(s6_epoch)
  );

  cph_ram_1r1w #(
      .Width($bits(rx_time_t)),
      .Depth(NumSlots)
  ) u_start_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (status_re),
      .raddr_i(status_slot_i),
      .rdata_o(start_rdata),
      .we_i   (start_we),
      .waddr_i(s6_q.slot),
      .wdata_i(s6_q.rx_time)
  );

  // the copies read as zero until the slot's first write-back, which is its restart visit
  logic         [NumSlots-1:0] written_q;
  logic         [NumSlots-1:0] applied_written_q;
  chan_status_t                status_q;
  logic                        status_written_q;
  logic                        status_applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q         <= '0;
      applied_written_q <= '0;
      status_q          <= '0;
      status_written_q  <= 1'b0;
      status_applied_q  <= 1'b0;
    end else begin
      if (commit) begin
        written_q[s6_q.slot] <= 1'b1;
      end
      if (applied_we) begin
        applied_written_q[s6_q.slot] <= 1'b1;
      end

      status_q         <= '0;
      status_written_q <= 1'b0;
      status_applied_q <= 1'b0;
      if (status_re) begin
        status_q.open      <= enable[status_slot_i];
        status_q.loop_mode <= loop_mode[status_slot_i];
        status_q.pending   <= pending[status_slot_i].valid;
        status_q.restart   <= restart[status_slot_i];
        status_q.gen       <= gen[status_slot_i];
        status_q.replaced  <= replaced[status_slot_i];
        status_q.lost      <= lost[status_slot_i];
        status_written_q   <= written_q[status_slot_i];
        status_applied_q   <= applied_written_q[status_slot_i];
      end
    end
  end

  always_comb begin
    status_o = status_q;
    if (status_written_q) begin
      status_o.slewing   = status_rdata.slewing;
      status_o.slew_left = status_rdata.slew;
      status_o.epoch     = status_rdata.epoch;
      status_o.carr_fcw  = status_rdata.carr_fcw;
      status_o.code_fcw  = status_rdata.code_fcw;
      status_o.start     = start_rdata;
    end
    if (status_applied_q) begin
      status_o.applied_epoch = applied_rdata;
    end
  end

  // visits that still write back their slot
  logic [NumSlots-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    if (s0_active) begin
      in_flight[s0_slot] = 1'b1;
    end
    if (active_q[1]) begin
      in_flight[s1_q.slot] = 1'b1;
    end
    if (active_q[2]) begin
      in_flight[s2_q.slot] = 1'b1;
    end
    if (active_q[3]) begin
      in_flight[s3_q.slot] = 1'b1;
    end
    if (active_q[4]) begin
      in_flight[s4_q.slot] = 1'b1;
    end
    if (active_q[5]) begin
      in_flight[s5_q.slot] = 1'b1;
    end
    if (active_q[6]) begin
      in_flight[s6_q.slot] = 1'b1;
    end
  end

  // register file hazards
  `CPH_ASSERT(write_back_before_read, state_re |-> !in_flight[read_slot])
  `CPH_ASSERT(acc_write_back_before_read, acc_re && active_q[6] |-> s6_q.slot != s5_q.slot)
  `CPH_ASSERT(prior_matches_visit,
              active_q[6] && !s6_q.init |-> prior.phase == s6_q.phase && prior.frac == s6_q.frac)
  `CPH_ASSERT(first_write_back_restarts, commit && !written_q[s6_q.slot] |-> s6_q.init)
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
  `CPH_ASSERT(step_from_slew,
              active_q[3] && s3_q.slew != '0 && !s3_q.slew[31] |-> s3_d.step || s3_q.init)
  `CPH_ASSERT(
      slew_toward_zero,
      active_q[3] && !s3_q.init |-> (s3_q.slew[31] ? s3_d.slew[31] || s3_d.slew == '0 : !s3_d.slew[31]))
  `CPH_ASSERT(wrap_needs_step, commit && code_rsp_i.wrap |-> s6_q.step)
  `CPH_ASSERT(dump_on_epoch, dump |-> s6_q.epoch_start)
  `CPH_ASSERT_KNOWN(code_req_known, code_req_o.valid)
  `CPH_ASSERT_KNOWN(snap_valid_known, snap_o.valid)
  `CPH_ASSERT(snap_held_between, $changed(snap_q.snap) |-> snap_q.valid)

  // update, slew and restart cases
  `CPH_COVER(update_applied, dump && s6_q.apply)
  `CPH_COVER(steer_misses_epoch,
             s0_visit.dump && cmd_valid_i && cmd_slot_i == s0_slot && cmd_i.op == ChanSteer)
  `CPH_COVER(slew_ahead_carry, active_q[2] && s2_q.apply && s2_q.slew_carry && !s2_q.slew_chips[31])
  `CPH_COVER(slew_behind_carry, active_q[2] && s2_q.apply && s2_q.slew_carry && s2_q.slew_chips[31])
  `CPH_COVER(slew_extra_step, active_q[3] && !s3_q.init && s3_ahead && !s3_q.code_carry)
  `CPH_COVER(slew_held_step, active_q[3] && !s3_q.init && s3_behind && s3_q.code_carry)
  `CPH_COVER(tic_on_epoch, commit && s6_q.tic && s6_q.epoch_start)
  `CPH_COVER(restart_discards_visit,
             active_q[3] && kill[s3_q.slot] || active_q[6] && kill[s6_q.slot])

endmodule
