`include "cph_assert.svh"

module cph_code
  import cph_pkg::*;
#(
    parameter bit EnableL2c = 1'b1,
    parameter bit EnableL5  = 1'b1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  code_req_t req_i,
    input  slot_cfg_t cfg_i,
    output code_rsp_t rsp_o
);

  localparam int unsigned RegWidth = 27;
  localparam slot_t LastSlot = slot_t'(NumSlots - 1);
  localparam sec_t LastSec = sec_t'(SecPeriod - 1);

  // per-slot generator state, the active register pair runs one chip ahead of prompt
  typedef struct packed {
    logic [RegWidth-1:0] sr;
    logic [RegWidth-1:0] alt;
    chip_t               count;
    chip_t               alt_count;
    chip_t               chip;
    logic                cl_next;
    chip_pair_t          cur;
    chip_pair_t          prev;
    sec_t                sec;
  } slot_state_t;

  typedef struct packed {
    logic                valid;
    slot_t               slot;
    logic                init;
    logic                step;
    logic                early_next;
    logic                late_prev;
    sig_e                sig;
    slot_state_t         state;
    chip_t               count_inc;
    logic                count_last;
    logic                short_last;
    chip_t               chip_inc;
    logic                chip_last;
    logic                chip_first;
    sec_t                sec_inc;
    logic [1:0]          nh_cur;
    logic [1:0]          nh_next;
    logic [1:0]          nh_prev;
    logic [RegWidth-1:0] load_sr;
    logic [12:0]         load_alt;
  } visit_t;

  function automatic logic [RegWidth-1:0] initial_sr(sig_e sig, logic [26:0] code0,
                                                     logic [12:0] code1);
    unique case (sig)
      SigCa:   return {3'b0, code1[9:0], 4'b0, code0[9:0]};
      SigL2c:  return EnableL2c ? code0 : '0;
      SigL5:   return EnableL5 ? {code1[12:0], 1'b0, code0[12:0]} : '0;
      default: return '0;
    endcase
  endfunction

  function automatic logic [RegWidth-1:0] initial_alt(sig_e sig, logic [26:0] code1,
                                                      logic [12:0] code2);
    unique case (sig)
      SigCa:   return '0;
      SigL2c:  return EnableL2c ? code1 : '0;
      SigL5:   return EnableL5 ? {14'b0, code2} : '0;
      default: return '0;
    endcase
  endfunction

  function automatic logic [1:0] nh_bits(logic [SecPeriod-1:0] nh_data,
                                         logic [SecPeriod-1:0] nh_pilot, sec_t index);
    logic [31:0] data;
    logic [31:0] pilot;
    data  = {12'b0, nh_data};
    pilot = {12'b0, nh_pilot};
    return {pilot[index], data[index]};
  endfunction

  function automatic chip_val_t apply_nh(chip_val_t chip, logic nh);
    chip_val_t value;
    value.en   = chip.en;
    value.sign = chip.en && (chip.sign ^ nh);
    return value;
  endfunction

  function automatic chip_pair_t apply_nh_pair(chip_pair_t chip, logic [1:0] nh);
    chip_pair_t value;
    value.data  = apply_nh(chip.data, nh[0]);
    value.pilot = apply_nh(chip.pilot, nh[1]);
    return value;
  endfunction

  slot_state_t state_q     [NumSlots];
  visit_t      visit_d;
  visit_t      visit_q;
  code_rsp_t   rsp_d;
  code_rsp_t   rsp_q;

  // visit setup: state read, OPEN load, counter compares
  slot_state_t read_state;
  slot_state_t start_state;
  logic        l2c_read;
  sec_t        sec_now;
  chip_t       active_len;
  chip_t       epoch_len;

  assign l2c_read = EnableL2c && cfg_i.sig == SigL2c;

  always_comb begin
    read_state = '0;
    if (req_i.slot <= LastSlot) begin
      read_state = state_q[req_i.slot];
    end

    start_state     = '0;
    start_state.sr  = initial_sr(cfg_i.sig, cfg_i.code0, cfg_i.code1[12:0]);
    start_state.alt = initial_alt(cfg_i.sig, cfg_i.code1, cfg_i.code2);
  end

  always_comb begin
    visit_d            = '0;
    visit_d.valid      = req_i.valid;
    visit_d.slot       = req_i.slot;
    visit_d.init       = req_i.init;
    visit_d.step       = req_i.step;
    visit_d.early_next = req_i.early_next;
    visit_d.late_prev  = req_i.late_prev;
    visit_d.sig        = cfg_i.sig;
    visit_d.state      = req_i.init ? start_state : read_state;

    sec_now            = visit_d.state.sec;
    if (req_i.sec_load) begin
      sec_now = req_i.sec_phase;
    end
    visit_d.state.sec = sec_now;
    visit_d.sec_inc = (sec_now >= LastSec) ? '0 : sec_now + 1'b1;
    visit_d.nh_cur = nh_bits(cfg_i.nh_data, cfg_i.nh_pilot, sec_now);
    visit_d.nh_next = nh_bits(cfg_i.nh_data, cfg_i.nh_pilot, visit_d.sec_inc);
    visit_d.nh_prev =
        nh_bits(cfg_i.nh_data, cfg_i.nh_pilot, (sec_now == '0) ? LastSec : sec_now - 1'b1);

    active_len = (l2c_read && !visit_d.state.cl_next) ? cfg_i.short_len : cfg_i.code_len;
    epoch_len = (cfg_i.sig == SigL2c) ? chip_t'(L2cEpochChips) : cfg_i.code_len;
    visit_d.count_inc = visit_d.state.count + 1'b1;
    visit_d.count_last = visit_d.count_inc == active_len;
    visit_d.short_last = visit_d.count_inc == cfg_i.short_len;
    visit_d.chip_inc = visit_d.state.chip + 1'b1;
    visit_d.chip_last = visit_d.chip_inc == epoch_len;
    visit_d.chip_first = visit_d.state.chip == '0;

    visit_d.load_sr = initial_sr(cfg_i.sig, cfg_i.code0, cfg_i.code1[12:0]);
    if (l2c_read && visit_d.state.cl_next) begin
      visit_d.load_sr = cfg_i.code1;
    end
    visit_d.load_alt = cfg_i.code2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_q <= '0;
    end else begin
      visit_q <= visit_d;
    end
  end

  // step through the shared registers
  chip_pair_t                next_chip;
  chip_pair_t                next_chip_after;
  logic       [RegWidth-1:0] step_sr;
  logic       [RegWidth-1:0] step_alt;

  cph_code_step #(
      .EnableL2c(EnableL2c),
      .EnableL5 (EnableL5)
  ) u_step (
      .sig_i       (visit_q.sig),
      .cl_i        (visit_q.state.cl_next),
      .sr_i        (visit_q.state.sr),
      .alt_i       (visit_q.state.alt),
      .reload_i    (visit_q.count_last),
      .short_i     (visit_q.short_last),
      .load_sr_i   (visit_q.load_sr),
      .load_alt_i  (visit_q.load_alt),
      .chip_o      (next_chip),
      .chip_after_o(next_chip_after),
      .sr_o        (step_sr),
      .alt_o       (step_alt)
  );

  logic        l2c_visit;
  logic        wrap;
  slot_state_t stepped;
  chip_pair_t  reply_cur;
  chip_pair_t  reply_prev;
  chip_pair_t  reply_next;
  slot_state_t state_d;

  assign l2c_visit = EnableL2c && visit_q.sig == SigL2c;
  assign wrap = visit_q.step && !visit_q.init && visit_q.chip_last;

  always_comb begin
    stepped      = visit_q.state;
    stepped.sr   = step_sr;
    stepped.alt  = step_alt;
    stepped.prev = visit_q.state.cur;
    stepped.cur  = next_chip;
    stepped.chip = (visit_q.init || visit_q.chip_last) ? '0 : visit_q.chip_inc;
    if (l2c_visit) begin
      stepped.count     = visit_q.state.alt_count;
      stepped.alt_count = visit_q.count_last ? '0 : visit_q.count_inc;
      stepped.cl_next   = !visit_q.state.cl_next;
    end else begin
      stepped.count = visit_q.count_last ? '0 : visit_q.count_inc;
    end

    // OPEN primes the history with chip 0, so the start sample replies after that step
    reply_cur = visit_q.init ? stepped.cur : visit_q.state.cur;
    reply_prev = visit_q.init ? stepped.prev : visit_q.state.prev;
    reply_next = visit_q.init ? next_chip_after : next_chip;

    state_d = (visit_q.init || visit_q.step) ? stepped : visit_q.state;
    if (wrap) begin
      state_d.sec = visit_q.sec_inc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: '0};
    end else if (visit_q.valid && visit_q.slot <= LastSlot) begin
      state_q[visit_q.slot] <= state_d;
    end
  end

  // replicas
  always_comb begin
    rsp_d          = '0;
    rsp_d.valid    = visit_q.valid;
    rsp_d.slot     = visit_q.slot;
    rsp_d.prompt   = apply_nh_pair(reply_cur, visit_q.nh_cur);
    rsp_d.early    = rsp_d.prompt;
    rsp_d.late     = rsp_d.prompt;
    rsp_d.chip     = visit_q.state.chip;
    rsp_d.sec      = visit_q.state.sec;
    rsp_d.wrap     = wrap;
    rsp_d.sec_next = visit_q.sec_inc;
    if (visit_q.early_next) begin
      rsp_d.early = apply_nh_pair(reply_next, visit_q.chip_last ? visit_q.nh_next : visit_q.nh_cur);
    end
    if (visit_q.late_prev) begin
      rsp_d.late = apply_nh_pair(reply_prev, visit_q.chip_first ? visit_q.nh_prev : visit_q.nh_cur);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_o = rsp_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.band, cfg_i.rec_en, cfg_i.half_spacing};

  // request contract
  `CPH_ASSERT_KNOWN(req_valid_known, req_i.valid)
  `CPH_ASSERT(req_slot_range, req_i.valid |-> req_i.slot <= LastSlot)
  `CPH_ASSERT(req_slot_in_flight, req_i.valid && visit_q.valid |-> req_i.slot != visit_q.slot)
  `CPH_ASSERT(req_init_no_step, req_i.valid && req_i.init |-> !req_i.step)
  `CPH_ASSERT(req_sec_range, req_i.valid && req_i.sec_load |-> req_i.sec_phase <= LastSec)

  // fixed latency
  `CPH_ASSERT(rsp_after_visit, rsp_o.valid == $past(visit_q.valid))
  `CPH_ASSERT(rsp_slot_order, rsp_o.valid |-> rsp_o.slot == $past(visit_q.slot))
  `CPH_ASSERT(rsp_latency, rsp_o.valid |-> $past(req_i.valid, CodeLatency))
  `CPH_ASSERT_KNOWN(rsp_valid_known, rsp_o.valid)

  // state invariants
  `CPH_ASSERT(sec_in_range, visit_q.valid |-> visit_q.state.sec <= LastSec)
  `CPH_ASSERT(start_late_zero,
              visit_q.valid && visit_q.init && visit_q.late_prev |-> rsp_d.late == '0)
  `CPH_ASSERT(wrap_to_chip_zero, visit_q.valid && wrap |-> state_d.chip == '0)

  // reload cases
  `CPH_COVER(
      xa_short_cycle,
      visit_q.valid && visit_q.step && !visit_q.init && EnableL5 && visit_q.sig == SigL5 && visit_q.short_last && !visit_q.count_last)
  // both L2C counts are zero in the epoch step only when CM and CL have just reloaded
  `CPH_COVER(
      cl_reload_on_epoch,
      visit_q.valid && wrap && l2c_visit && visit_q.state.count == '0 && visit_q.state.alt_count == '0)

endmodule
