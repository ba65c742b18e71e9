`include "cph_assert.svh"

module cph_loop_sync
  import cph_pkg::*;
  import cph_loop_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  core_state_e       step_i,
    input  sig_e              sig_i,
    input  logic              sync_enable_i,
    input  coh_e              coh_target_i,
    input  logic        [7:0] interval_i,
    input  logic              sign_i,
    input  logic              applied_i,
    input  logic              from_loop_i,
    input  sec_t              remainder_i,
    input  loop_state_t       state_i,
    output loop_state_t       state_o,
    output logic              lengthen_o,
    output logic              coh_valid_o,
    output coh_e              coh_o,
    output logic              sec_valid_o,
    output sec_t              sec_phase_o
);

  typedef struct packed {
    logic found;
    logic inverse;
    sec_t shift;
  } nh_match_t;

  function automatic sec_t wrap20(logic [5:0] value);
    return (value >= 6'(SecPeriod)) ? sec_t'(value - 6'(SecPeriod)) : sec_t'(value);
  endfunction

  // epochs modulo 20
  function automatic sec_t mod20(logic [7:0] value);
    logic [7:0] rest;
    rest = value;
    for (int k = 3; k >= 0; k--) begin
      if (rest >= 8'(SecPeriod << k)) begin
        rest = rest - 8'(SecPeriod << k);
      end
    end
    return sec_t'(rest);
  endfunction

  // index one epoch after base, then moved on by step (at most 20)
  function automatic sec_t sec_after(sec_t base, logic [5:0] step);
    return wrap20(6'(wrap20(6'(base) + 6'd1)) + step);
  endfunction

  function automatic logic [SecPeriod-1:0] rotate(logic [SecPeriod-1:0] code, int unsigned k);
    logic [SecPeriod-1:0] result;
    for (int j = 0; j < SecPeriod; j++) begin
      result[j] = code[(j+k)%SecPeriod];
    end
    return result;
  endfunction

  // window against every rotation of the code, lowest rotation wins
  function automatic nh_match_t nh_search(logic [SecPeriod-1:0] window);
    nh_match_t result;
    result = '0;
    for (int k = SecPeriod - 1; k >= 0; k--) begin
      if (window == rotate(Nh20, k) || window == ~rotate(Nh20, k)) begin
        result.found   = 1'b1;
        result.inverse = (window == ~rotate(Nh20, k));
        result.shift   = sec_t'(k);
      end
    end
    return result;
  endfunction

  // every bin except the counted one is at most the limit
  function automatic logic others_low(logic [SecPeriod-1:0][HistWidth-1:0] hist, sec_t bin);
    for (int b = 0; b < SecPeriod; b++) begin
      if (sec_t'(b) != bin && hist[b] > HistWidth'(BitSyncOther)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic bit_sync_mode;
  logic nh_sync_mode;
  logic applied_loop;

  assign bit_sync_mode = (sig_i == SigCa) && sync_enable_i;
  assign nh_sync_mode  = (sig_i == SigL5) && sync_enable_i;
  assign applied_loop  = applied_i && from_loop_i;

  sec_t steps;
  logic [4:0] next_length;
  sec_t edge_phase;
  logic [4:0] bin_count;
  nh_match_t match;
  logic period_end;
  logic lock_settled;

  // A skipped dump leaves an interval of several lengths, so the epoch count and the secondary
  // index move on by the whole interval.
  assign steps = mod20(interval_i);

  // the epoch count passes a multiple of 20 within this dump's interval
  assign period_end = (6'(state_i.bin) + 6'(steps) >= 6'(SecPeriod)) || (interval_i >= 8'(SecPeriod));
  assign lock_settled = state_i.phase_lock && (state_i.lock_age >= LockAgeWidth'(LockSettle));

  // The C/A phase puts index 0 on the bit edges from the next dump epoch on. A phase posted again
  // after a skipped dump lost its applied flag may already land at the long length.
  assign next_length = state_i.long_sums ? 5'(coh_epochs(coh_target_i)) : 5'd1;
  assign edge_phase = wrap20(
      6'(wrap20(6'(state_i.bin) + 6'(next_length))) + 6'(SecPeriod) - 6'(state_i.bit_phase)
  );

  assign bin_count = 5'(state_i.hist[state_i.bin]) + 5'd1;
  assign match = nh_search(state_i.window);

  // update posted with the result
  logic lengthen_d, lengthen_q;
  logic coh_valid_d, coh_valid_q;
  coh_e coh_d, coh_q;
  logic sec_valid_d, sec_valid_q;
  sec_t sec_phase_d, sec_phase_q;

  // the other fields of the state pass through unchanged
  always_comb begin
    state_o = state_i;
    lengthen_d = lengthen_q;
    coh_valid_d = coh_valid_q;
    coh_d = coh_q;
    sec_valid_d = sec_valid_q;
    sec_phase_d = sec_phase_q;

    unique case (step_i)
      CoreLoad: begin
        lengthen_d = 1'b0;
        coh_valid_d = 1'b0;
        coh_d = Coh1;
        sec_valid_d = 1'b0;
        sec_phase_d = '0;
      end

      CoreSeedSet: begin
        state_o.bin = remainder_i;
        state_o.lock_age = '0;
        state_o.hist = '0;
        state_o.window = '0;
        state_o.window_fill = '0;
        state_o.sec_known = 1'b0;
        state_o.sec_index = '0;
        state_o.posted_sec = nh_sync_mode;
        state_o.posted_phase = '0;
        state_o.long_posted = !(bit_sync_mode || nh_sync_mode);
        state_o.polarity = 1'b0;
        state_o.bit_sync = 1'b0;
        state_o.sec_sync = 1'b0;
        state_o.bit_phase = '0;
        coh_valid_d = 1'b1;
        coh_d = (bit_sync_mode || nh_sync_mode) ? Coh1 : coh_target_i;
        sec_valid_d = nh_sync_mode;
        sec_phase_d = '0;
      end

      // secondary index, bit and secondary sync
      CoreSyncUpdate: begin
        state_o.bin = wrap20(6'(state_i.bin) + 6'(steps));
        if (!state_i.phase_lock) begin
          state_o.lock_age = '0;
        end else if (period_end && state_i.lock_age != '1) begin
          state_o.lock_age = state_i.lock_age + LockAgeWidth'(1);
        end
        state_o.posted_sec = 1'b0;

        if (state_i.posted_sec && applied_loop) begin
          state_o.sec_index = state_i.posted_phase;
          state_o.sec_known = 1'b1;
        end else if (applied_i && !from_loop_i) begin
          state_o.sec_known = 1'b0;
        end else begin
          state_o.sec_index = wrap20(6'(state_i.sec_index) + 6'(steps));
        end
        if (state_i.posted_sec && !applied_loop && state_i.sec_sync) begin
          state_o.sec_sync = 1'b0;
        end

        // only a dump one epoch after the last counts, and a skipped dump keeps the histogram
        if (bit_sync_mode && !state_i.bit_sync && state_i.have_prev && interval_i == 8'd1) begin
          if (sign_i != state_i.prev_sign) begin
            if (bin_count >= 5'(BitSyncCount) && others_low(state_i.hist, state_i.bin)) begin
              state_o.bit_sync  = 1'b1;
              state_o.bit_phase = state_i.bin;
            end else if (bin_count >= 5'(BitSyncCount)) begin
              state_o.hist = '0;
            end else begin
              state_o.hist[state_i.bin] = HistWidth'(bin_count);
            end
          end
        end

        if (nh_sync_mode && !state_i.sec_sync) begin
          if (state_i.sec_known && interval_i == 8'd1) begin
            state_o.window[state_i.sec_index] = sign_i ^ Nh20[state_i.sec_index];
            state_o.window_fill = (state_i.window_fill >= 5'(SecPeriod)) ? 5'(SecPeriod) :
                state_i.window_fill + 5'd1;
          end else begin
            state_o.window_fill = '0;
          end
        end
      end

      // The long length waits for phase lock. NH20 sync can come within 20 dumps of a handover,
      // while the lock detector fires within a few and the 1 ms loop still rings from an FLL step,
      // so L5 posts its length apart from the secondary phase, once the lock has held.
      CoreSyncPost: begin
        if (nh_sync_mode && !state_i.sec_sync && state_i.window_fill == 5'(SecPeriod) &&
            match.found && state_i.sec_known) begin
          state_o.sec_sync = 1'b1;
          state_o.polarity = match.inverse;
          state_o.posted_sec = 1'b1;
          state_o.posted_phase = sec_after(state_i.sec_index, 6'(match.shift));
          sec_valid_d = 1'b1;
          sec_phase_d = sec_after(state_i.sec_index, 6'(match.shift));
        end else if (nh_sync_mode && !state_i.sec_known) begin
          state_o.posted_sec = 1'b1;
          state_o.posted_phase = '0;
          sec_valid_d = 1'b1;
          sec_phase_d = '0;
        end else if (nh_sync_mode && state_i.sec_sync && !state_i.long_posted && lock_settled) begin
          state_o.long_posted = 1'b1;
          lengthen_d = 1'b1;
          coh_valid_d = 1'b1;
          coh_d = coh_target_i;
        end
        if (bit_sync_mode && state_i.bit_sync && !state_i.posted_sec && !state_i.sec_known &&
            state_i.phase_lock) begin
          state_o.posted_sec = 1'b1;
          state_o.posted_phase = edge_phase;
          state_o.long_posted = 1'b1;
          lengthen_d = !state_i.long_posted;
          sec_valid_d = 1'b1;
          sec_phase_d = edge_phase;
          coh_valid_d = 1'b1;
          coh_d = coh_target_i;
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lengthen_q <= 1'b0;
      coh_valid_q <= 1'b0;
      coh_q <= Coh1;
      sec_valid_q <= 1'b0;
      sec_phase_q <= '0;
    end else begin
      lengthen_q <= lengthen_d;
      coh_valid_q <= coh_valid_d;
      coh_q <= coh_d;
      sec_valid_q <= sec_valid_d;
      sec_phase_q <= sec_phase_d;
    end
  end

  assign lengthen_o = lengthen_q;
  assign coh_valid_o = coh_valid_q;
  assign coh_o = coh_q;
  assign sec_valid_o = sec_valid_q;
  assign sec_phase_o = sec_phase_q;

  `CPH_ASSERT(SyncBinRange, step_i == CoreDone |-> state_i.bin < sec_t'(SecPeriod))
  `CPH_ASSERT(SyncSecRange, step_i == CoreDone |-> state_i.sec_index < sec_t'(SecPeriod))

endmodule
