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
    input  dump_align_t       align_i,
    input  sec_t              dump_offset_i,
    input  loop_state_t       state_i,
    output loop_state_t       state_o,
    output logic              lengthen_o,
    output logic              coh_valid_o,
    output coh_e              coh_o,
    output logic              sec_valid_o,
    output sec_t              sec_offset_o
);

  typedef struct packed {
    logic found;
    logic inverse;
    sec_t shift;
  } nh_match_t;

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

  assign bit_sync_mode = (sig_i == SigCa) && sync_enable_i;
  assign nh_sync_mode  = (sig_i == SigL5) && sync_enable_i;

  sec_t dumped_index;
  logic [4:0] bin_count;
  nh_match_t match;
  logic period_end;
  logic lock_settled;
  logic sec_in_effect;
  coh_e coh_wanted;

  // the core decides the first long dump from the epochs of the interval
  logic unused_epochs;
  assign unused_epochs = ^align_i.epochs;

  assign dumped_index = sec_sub(align_i.sec_index, sec_t'(1));
  assign period_end = (align_i.epoch_mod < state_i.bin) || (interval_i >= 8'(SecPeriod));
  assign lock_settled = state_i.phase_lock && (state_i.lock_age >= LockAgeWidth'(LockSettle));
  assign bin_count = 5'(state_i.hist[state_i.bin]) + 5'd1;
  assign match = nh_search(state_i.window);

  // A post can be replaced before it lands, so the phase and the length go with every post until a
  // dump shows them in effect.
  assign sec_in_effect = state_i.sec_off == state_i.sec_target;
  assign coh_wanted = state_i.long_posted ? coh_target_i : Coh1;

  // update posted with the result
  logic lengthen_d, lengthen_q;
  logic coh_valid_d, coh_valid_q;
  coh_e coh_d, coh_q;
  logic sec_valid_d, sec_valid_q;
  sec_t sec_offset_d, sec_offset_q;

  // the other fields of the state pass through unchanged
  always_comb begin
    state_o = state_i;
    lengthen_d = lengthen_q;
    coh_valid_d = coh_valid_q;
    coh_d = coh_q;
    sec_valid_d = sec_valid_q;
    sec_offset_d = sec_offset_q;

    unique case (step_i)
      CoreLoad: begin
        lengthen_d = 1'b0;
        coh_valid_d = 1'b0;
        coh_d = Coh1;
        sec_valid_d = 1'b0;
        sec_offset_d = '0;
      end

      CoreSeedSet: begin
        state_o.bin = align_i.epoch_mod;
        state_o.sec_off = dump_offset_i;
        state_o.lock_age = '0;
        state_o.hist = '0;
        state_o.window = '0;
        state_o.window_fill = '0;
        state_o.sec_target = '0;
        state_o.long_posted = !(bit_sync_mode || nh_sync_mode);
        state_o.polarity = 1'b0;
        state_o.bit_sync = 1'b0;
        state_o.sec_sync = 1'b0;
        state_o.bit_phase = '0;
        coh_valid_d = 1'b1;
        coh_d = (bit_sync_mode || nh_sync_mode) ? Coh1 : coh_target_i;
      end

      // epoch count and offset of this dump, bit and secondary sync
      CoreSyncUpdate: begin
        state_o.bin = align_i.epoch_mod;
        state_o.sec_off = dump_offset_i;
        if (!state_i.phase_lock) begin
          state_o.lock_age = '0;
        end else if (period_end && state_i.lock_age != '1) begin
          state_o.lock_age = state_i.lock_age + LockAgeWidth'(1);
        end

        // only a dump one epoch after the last counts, and a skipped dump keeps the histogram
        if (bit_sync_mode && !state_i.bit_sync && state_i.have_prev && interval_i == 8'd1) begin
          if (sign_i != state_i.prev_sign) begin
            if (bin_count >= 5'(BitSyncCount) && others_low(state_i.hist, state_i.bin)) begin
              state_o.bit_sync   = 1'b1;
              state_o.bit_phase  = state_i.bin;
              state_o.sec_target = sec_sub('0, state_i.bin);
            end else if (bin_count >= 5'(BitSyncCount)) begin
              state_o.hist = '0;
            end else begin
              state_o.hist[state_i.bin] = HistWidth'(bin_count);
            end
          end
        end

        // a window holds dumps of one offset only
        if (nh_sync_mode && !state_i.sec_sync) begin
          if (interval_i == 8'd1 && dump_offset_i == state_i.sec_off) begin
            state_o.window[dumped_index] = sign_i ^ Nh20[dumped_index];
            state_o.window_fill = (state_i.window_fill >= 5'(SecPeriod)) ? 5'(SecPeriod) :
                state_i.window_fill + 5'd1;
          end else begin
            state_o.window_fill = '0;
          end
        end
      end

      // The long length waits for phase lock. NH20 sync can come within 20 dumps of a handover,
      // while the lock detector fires within a few and the 1 ms loop still rings from an FLL step,
      // so L5 posts its length after the secondary phase, once the lock has held.
      CoreSyncPost: begin
        if (align_i.coh != coh_wanted) begin
          coh_valid_d = 1'b1;
          coh_d = coh_wanted;
        end

        if (nh_sync_mode && !state_i.sec_sync) begin
          if (state_i.window_fill == 5'(SecPeriod) && match.found) begin
            state_o.sec_sync = 1'b1;
            state_o.polarity = match.inverse;
            state_o.sec_target = sec_add(state_i.sec_off, match.shift);
            sec_valid_d = match.shift != '0;
            sec_offset_d = sec_add(state_i.sec_off, match.shift);
          end
        end else if (nh_sync_mode && !sec_in_effect) begin
          sec_valid_d  = 1'b1;
          sec_offset_d = state_i.sec_target;
        end else if (nh_sync_mode && !state_i.long_posted && lock_settled) begin
          state_o.long_posted = 1'b1;
          lengthen_d = 1'b1;
          coh_valid_d = 1'b1;
          coh_d = coh_target_i;
        end

        // the first C/A post waits for phase lock, the later ones do not
        if (bit_sync_mode && state_i.bit_sync && (state_i.phase_lock || state_i.long_posted) &&
            !(state_i.long_posted && sec_in_effect)) begin
          state_o.long_posted = 1'b1;
          lengthen_d = !state_i.long_posted;
          sec_valid_d = 1'b1;
          sec_offset_d = state_i.sec_target;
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
      sec_offset_q <= '0;
    end else begin
      lengthen_q <= lengthen_d;
      coh_valid_q <= coh_valid_d;
      coh_q <= coh_d;
      sec_valid_q <= sec_valid_d;
      sec_offset_q <= sec_offset_d;
    end
  end

  assign lengthen_o = lengthen_q;
  assign coh_valid_o = coh_valid_q;
  assign coh_o = coh_q;
  assign sec_valid_o = sec_valid_q;
  assign sec_offset_o = sec_offset_q;

  `CPH_COVER(SyncPhaseReposted,
             step_i == CoreSyncPost && bit_sync_mode && state_i.long_posted && !sec_in_effect)
  `CPH_COVER(SyncLengthReposted,
             step_i == CoreSyncPost && state_i.long_posted && align_i.coh != coh_wanted)

  `CPH_ASSERT(SyncBinRange, step_i == CoreDone |-> state_i.bin < sec_t'(SecPeriod))
  `CPH_ASSERT(SyncOffsetRange, step_i == CoreDone |-> state_i.sec_off < sec_t'(SecPeriod))
  `CPH_ASSERT(SyncTargetRange, step_i == CoreDone |-> state_i.sec_target < sec_t'(SecPeriod))

endmodule
