`include "cph_assert.svh"

module cph_corr_nco
  import cph_corr_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic   [3:2] active_i,
    input  visit_t       s1_i,
    input  visit_t       s2_i,
    input  visit_t       s3_i,
    output visit_t       s1_o,
    output visit_t       s2_o,
    output visit_t       s3_o
);

  // S1: low phase add, slew fraction, wipe-off, early and late select
  logic signed [ 7:0] cos_value;
  logic signed [ 7:0] sin_value;
  logic signed [ 7:0] in_phase;
  logic signed [ 7:0] quadrature;
  logic        [31:0] early_sum;

  always_comb begin
    s1_o = s1_i;

    unique case (s1_i.phase[31:29])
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
    in_phase = {{4{s1_i.sample.i[3]}}, s1_i.sample.i};
    quadrature = {{4{s1_i.sample.q[3]}}, s1_i.sample.q};
    s1_o.mix_i = in_phase * cos_value + quadrature * sin_value;
    s1_o.mix_q = quadrature * cos_value - in_phase * sin_value;

    {s1_o.phase_carry, s1_o.phase_next[31:0]} = {1'b0, s1_i.phase[31:0]} +
                                                 {1'b0, s1_i.carr_fcw_next};
    {s1_o.slew_carry, s1_o.frac_next} = {1'b0, s1_i.frac} + {1'b0, s1_i.slew_frac};
    s1_o.slew = s1_i.slew + s1_i.slew_chips;

    {s1_o.early_next, early_sum} = {1'b0, s1_i.frac} + {1'b0, s1_i.half_spacing};
    s1_o.late_prev = s1_i.frac < s1_i.half_spacing;
  end

  // S2: high phase add, code NCO add, slew carry
  always_comb begin
    s2_o = s2_i;
    s2_o.phase_next[63:32] = s2_i.phase[63:32] + {32{s2_i.carr_fcw_next[31]}} +
                             32'(s2_i.phase_carry);
    {s2_o.code_carry, s2_o.frac_next} = {1'b0, s2_i.frac_next} + {1'b0, s2_i.code_fcw_next};
    s2_o.slew = s2_i.slew + 32'(s2_i.slew_carry);
  end

  // S3: step decision against the outstanding slew
  logic s3_ahead;
  logic s3_behind;

  always_comb begin
    s3_o = s3_i;
    s3_o.slewing = s3_i.slew != '0;
    s3_ahead = s3_o.slewing && !s3_i.slew[31];
    s3_behind = s3_i.slew[31];
    s3_o.step = !s3_i.init && (s3_ahead || (s3_i.code_carry && !s3_behind));
    if (s3_ahead && !s3_i.code_carry) begin
      s3_o.slew = s3_i.slew - 1'b1;
    end else if (s3_behind && s3_i.code_carry) begin
      s3_o.slew = s3_i.slew + 1'b1;
    end
  end

  logic unused_sum;
  assign unused_sum = ^early_sum;

  // slew and step rules
  `CPH_ASSERT(step_from_slew,
              active_i[3] && s3_i.slew != '0 && !s3_i.slew[31] |-> s3_o.step || s3_i.init)
  `CPH_ASSERT(
      slew_toward_zero,
      active_i[3] && !s3_i.init |-> (s3_i.slew[31] ? s3_o.slew[31] || s3_o.slew == '0 : !s3_o.slew[31]))
  `CPH_ASSERT(restart_holds_code, active_i[3] && s3_i.init |-> !s3_o.step)

  `CPH_COVER(slew_ahead_carry, active_i[2] && s2_i.apply && s2_i.slew_carry && !s2_i.slew_chips[31])
  `CPH_COVER(slew_behind_carry, active_i[2] && s2_i.apply && s2_i.slew_carry && s2_i.slew_chips[31])
  `CPH_COVER(slew_extra_step, active_i[3] && !s3_i.init && s3_ahead && !s3_i.code_carry)
  `CPH_COVER(slew_held_step, active_i[3] && !s3_i.init && s3_behind && s3_i.code_carry)

endmodule
