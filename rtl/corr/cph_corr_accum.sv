`include "cph_assert.svh"

module cph_corr_accum
  import cph_pkg::*;
  import cph_corr_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              read_i,
    input  slot_t             read_slot_i,
    input  logic              active_i,
    input  logic              commit_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  visit_t            visit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  chip_pair_t        early_i,
    input  chip_pair_t        prompt_i,
    input  chip_pair_t        late_i,
    output sums_t             sums_o,
    output dump_hdr_t         hdr_o,
    output logic       [63:0] prior_phase_o,
    output logic       [31:0] prior_frac_o,
    output logic       [31:0] epoch_o
);

  // accumulate
  chip_val_t [NumSums-1:0] replica;
  sums_t                   acc_old_q;
  sums_t                   acc_base;
  sums_t                   acc_new;

  assign replica[SumDataEarly]   = early_i.data;
  assign replica[SumDataPrompt]  = prompt_i.data;
  assign replica[SumDataLate]    = late_i.data;
  assign replica[SumPilotEarly]  = early_i.pilot;
  assign replica[SumPilotPrompt] = prompt_i.pilot;
  assign replica[SumPilotLate]   = late_i.pilot;

  logic signed [7:0] in_phase_term  [NumSums];
  logic signed [7:0] quadrature_term[NumSums];

  always_comb begin
    acc_base = (visit_i.init || visit_i.dump) ? '0 : acc_old_q;
    for (int k = 0; k < NumSums; k++) begin
      in_phase_term[k]   = '0;
      quadrature_term[k] = '0;
      if (replica[k].en) begin
        in_phase_term[k]   = replica[k].sign ? -visit_i.mix_i : visit_i.mix_i;
        quadrature_term[k] = replica[k].sign ? -visit_i.mix_q : visit_i.mix_q;
      end
      acc_new[k].i = acc_base[k].i + {{24{in_phase_term[k][7]}}, in_phase_term[k]};
      acc_new[k].q = acc_base[k].q + {{24{quadrature_term[k][7]}}, quadrature_term[k]};
    end
  end

  // the sums of the slot in S5 are read for S6
  cph_ram_1r1w #(
      .Width($bits(sums_t)),
      .Depth(NumSlots)
  ) u_acc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read_i),
      .raddr_i(read_slot_i),
      .rdata_o(acc_old_q),
      .we_i   (commit_i),
      .waddr_i(visit_i.slot),
      .wdata_i(acc_new)
  );

  assign sums_o = acc_old_q;

  // The state that the last visit of the slot left is read again in S5 for the dump, the
  // snapshot and the epoch count, which keeps it out of the pipeline registers.
  prior_state_t        prior_rdata;
  prior_state_t        prior_wdata;
  prior_state_t        prior;
  logic         [31:0] epoch;

  cph_ram_1r1w #(
      .Width($bits(prior_state_t)),
      .Depth(NumSlots)
  ) u_prior_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read_i),
      .raddr_i(read_slot_i),
      .rdata_o(prior_rdata),
      .we_i   (commit_i),
      .waddr_i(visit_i.slot),
      .wdata_i(prior_wdata)
  );

  assign epoch = prior.epoch + 32'(visit_i.epoch_start);

  always_comb begin
    prior = prior_rdata;
    if (visit_i.init) begin
      prior          = '0;
      prior.carr_fcw = visit_i.carr_fcw_next;
      prior.code_fcw = visit_i.code_fcw_next;
      prior.first    = 1'b1;
    end
  end

  always_comb begin
    prior_wdata.phase     = visit_i.phase_next;
    prior_wdata.frac      = visit_i.frac_next;
    prior_wdata.carr_fcw  = visit_i.carr_fcw_next;
    prior_wdata.code_fcw  = visit_i.code_fcw_next;
    prior_wdata.epoch     = epoch;
    prior_wdata.slew_seen = (prior.slew_seen && !visit_i.dump) || visit_i.slewing;
    prior_wdata.first     = prior.first && !visit_i.dump;
  end

  assign prior_phase_o = prior.phase;
  assign prior_frac_o = prior.frac;
  assign epoch_o = epoch;

  // dump header
  always_comb begin
    hdr_o               = '0;
    hdr_o.epoch         = epoch;
    hdr_o.rx_time       = visit_i.rx_time;
    hdr_o.carr_fcw_used = prior.carr_fcw;
    hdr_o.code_fcw_used = prior.code_fcw;
    hdr_o.carr_fcw_next = visit_i.carr_fcw_next;
    hdr_o.code_fcw_next = visit_i.code_fcw_next;
    hdr_o.gen           = visit_i.gen;
    hdr_o.flags.applied = visit_i.apply;
    hdr_o.flags.loop    = visit_i.apply && visit_i.from_loop;
    hdr_o.flags.slew    = prior.slew_seen;
    hdr_o.flags.first   = prior.first;
  end

  // register file hazards
  `CPH_ASSERT(acc_write_back_before_read, read_i && active_i |-> visit_i.slot != read_slot_i)
  `CPH_ASSERT(
      prior_matches_visit,
      active_i && !visit_i.init |-> prior.phase == visit_i.phase && prior.frac == visit_i.frac)
  `CPH_ASSERT(commit_is_active, commit_i |-> active_i)

endmodule
