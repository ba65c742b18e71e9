package cph_corr_pkg;

  import cph_pkg::*;

  // one slot visit as it moves down the engine pipeline
  typedef struct packed {
    slot_t              slot;
    logic               init;
    logic               dump;
    logic               apply;
    logic               tic;
    logic               rec_en;
    logic               loop_mode;
    gen_t               gen;
    rx_time_t           rx_time;
    sample_t            sample;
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

  // NCO state, written by the pipeline only
  typedef struct packed {
    logic [63:0]        phase;
    logic [31:0]        frac;
    logic signed [31:0] slew;
    logic [31:0]        carr_fcw;
    logic [31:0]        code_fcw;
  } slot_state_t;

  // state that the last visit of a slot left, read again for the dump and the snapshot
  typedef struct packed {
    logic [63:0] phase;
    logic [31:0] frac;
    logic [31:0] carr_fcw;
    logic [31:0] code_fcw;
    logic [31:0] epoch;
    logic        slew_seen;
    logic        first;
  } prior_state_t;

  // status window copy of the slot state
  typedef struct packed {
    logic               slewing;
    logic signed [31:0] slew;
    logic [31:0]        epoch;
    logic [31:0]        carr_fcw;
    logic [31:0]        code_fcw;
  } status_copy_t;

endpackage
