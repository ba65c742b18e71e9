`include "cph_assert.svh"

module cph_code_fv
  import cph_pkg::*;
#(
    parameter slot_t       WatchSlot = 4'd4,
    parameter int unsigned MaxLen    = 5
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  code_req_t req_i,
    input  slot_cfg_t cfg_i,
    output logic      check_o,
    output logic      match_o
);

  localparam slot_t LastSlot = slot_t'(NumSlots - 1);
  localparam sec_t LastSec = sec_t'(SecPeriod - 1);

  code_rsp_t rsp;

  cph_code u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_i),
      .cfg_i (cfg_i),
      .rsp_o (rsp)
  );

  // environment
  logic  last_valid_q;
  slot_t last_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_slot_q  <= '0;
    end else begin
      last_valid_q <= req_i.valid;
      last_slot_q  <= req_i.slot;
    end
  end

  logic      watched;
  logic      ref_armed_q;
  slot_cfg_t ref_cfg_q;
  logic      env_ok;

  assign watched = req_i.valid && req_i.slot == WatchSlot;

  function automatic logic cfg_fits(slot_cfg_t c);
    logic fits;
    fits = c.sig != sig_e'(2'd3) && c.code_len != '0 && c.short_len != '0 &&
        c.code_len <= chip_t'(MaxLen) && c.short_len <= chip_t'(MaxLen) && c.nh_data == '0 &&
        c.nh_pilot == '0;
    if (c.sig == SigL5) begin
      fits = fits && c.short_len <= c.code_len;
    end
    return fits;
  endfunction

  always_comb begin
    env_ok = 1'b1;
    if (req_i.valid) begin
      env_ok = req_i.slot <= LastSlot && !(req_i.init && req_i.step) &&
          !(req_i.sec_load && req_i.sec_phase > LastSec) &&
          !(last_valid_q && last_slot_q == req_i.slot);
    end
    if (watched && req_i.init) begin
      env_ok = env_ok && cfg_fits(cfg_i);
    end
    if (watched && !req_i.init && ref_armed_q) begin
      env_ok = env_ok && cfg_i == ref_cfg_q;
    end
  end

  // reference generator, stepped once per chip with the prompt chip at its outputs
  typedef struct packed {
    logic [9:0]  g1;
    logic [9:0]  g2;
    logic [12:0] xa;
    logic [12:0] xbi;
    logic [12:0] xbq;
    logic [26:0] cm;
    logic [26:0] cl;
    chip_t       count;
    chip_t       cm_count;
    chip_t       cl_count;
    logic        on_cl;
    chip_t       composite;
  } ref_state_t;

  function automatic logic [26:0] l2c_shift(logic [26:0] s);
    logic [26:0] n;
    n = {s[25:0], s[26]};
    n[3] ^= s[26];
    n[6] ^= s[26];
    n[8] ^= s[26];
    n[11] ^= s[26];
    n[14] ^= s[26];
    n[16] ^= s[26];
    n[18] ^= s[26];
    n[21] ^= s[26];
    n[22] ^= s[26];
    n[23] ^= s[26];
    n[24] ^= s[26];
    return n;
  endfunction

  function automatic logic [12:0] xb_shift(logic [12:0] s);
    return {s[11:0], s[0] ^ s[2] ^ s[3] ^ s[5] ^ s[6] ^ s[7] ^ s[11] ^ s[12]};
  endfunction

  function automatic ref_state_t ref_load(slot_cfg_t c);
    ref_state_t st;
    st     = '0;
    st.g1  = c.code0[9:0];
    st.g2  = c.code1[9:0];
    st.xa  = c.code0[12:0];
    st.xbi = c.code1[12:0];
    st.xbq = c.code2;
    st.cm  = c.code0;
    st.cl  = c.code1;
    return st;
  endfunction

  function automatic ref_state_t ref_step(ref_state_t st, slot_cfg_t c);
    ref_state_t n;
    n       = st;
    n.g1    = {st.g1[8:0], st.g1[2] ^ st.g1[9]};
    n.g2    = {st.g2[8:0], st.g2[1] ^ st.g2[2] ^ st.g2[5] ^ st.g2[7] ^ st.g2[8] ^ st.g2[9]};
    n.xa    = {st.xa[11:0], st.xa[8] ^ st.xa[9] ^ st.xa[11] ^ st.xa[12]};
    n.xbi   = xb_shift(st.xbi);
    n.xbq   = xb_shift(st.xbq);
    n.count = st.count + 1'b1;
    if (st.count == c.code_len - 1'b1) begin
      n.g1    = c.code0[9:0];
      n.g2    = c.code1[9:0];
      n.xa    = c.code0[12:0];
      n.xbi   = c.code1[12:0];
      n.xbq   = c.code2;
      n.count = '0;
    end else if (st.count == c.short_len - 1'b1) begin
      n.xa = c.code0[12:0];
    end

    if (st.on_cl) begin
      n.cl       = (st.cl_count == c.code_len - 1'b1) ? c.code1 : l2c_shift(st.cl);
      n.cl_count = (st.cl_count == c.code_len - 1'b1) ? '0 : st.cl_count + 1'b1;
    end else begin
      n.cm       = (st.cm_count == c.short_len - 1'b1) ? c.code0 : l2c_shift(st.cm);
      n.cm_count = (st.cm_count == c.short_len - 1'b1) ? '0 : st.cm_count + 1'b1;
    end
    n.on_cl     = !st.on_cl;
    n.composite = (st.composite == chip_t'(L2cEpochChips - 1)) ? '0 : st.composite + 1'b1;
    return n;
  endfunction

  function automatic chip_pair_t chips(sig_e sig, ref_state_t st);
    chip_pair_t value;
    value = '0;
    unique case (sig)
      SigCa: begin
        value.data = '{en: 1'b1, sign: st.g1[9] ^ st.g2[9]};
      end
      SigL2c: begin
        if (st.on_cl) begin
          value.pilot = '{en: 1'b1, sign: st.cl[26]};
        end else begin
          value.data = '{en: 1'b1, sign: st.cm[26]};
        end
      end
      SigL5: begin
        value.data  = '{en: 1'b1, sign: st.xa[12] ^ st.xbi[12]};
        value.pilot = '{en: 1'b1, sign: st.xa[12] ^ st.xbq[12]};
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  ref_state_t ref_q;
  chip_pair_t prev_q;
  ref_state_t cur;
  ref_state_t cur_step;
  chip_pair_t prev;
  slot_cfg_t  cfg;

  always_comb begin
    cfg      = req_i.init ? cfg_i : ref_cfg_q;
    cur      = req_i.init ? ref_load(cfg_i) : ref_q;
    prev     = req_i.init ? '0 : prev_q;
    cur_step = ref_step(cur, cfg);
  end

  chip_pair_t prompt;
  chip_pair_t next;
  chip_t      index;

  assign prompt = chips(cfg.sig, cur);
  assign next   = chips(cfg.sig, cur_step);
  assign index  = (cfg.sig == SigL2c) ? cur.composite : cur.count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_armed_q <= 1'b0;
      ref_cfg_q <= '0;
      ref_q <= '0;
      prev_q <= '0;
    end else if (watched && (req_i.init || ref_armed_q)) begin
      ref_armed_q <= 1'b1;
      ref_cfg_q <= cfg;
      ref_q <= req_i.step ? cur_step : cur;
      prev_q <= req_i.step ? prompt : prev;
    end
  end

  // the watched slot has passed a full-length reload
  logic reloaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reloaded_q <= 1'b0;
    end else if (watched && req_i.init) begin
      reloaded_q <= 1'b0;
    end else if (watched && ref_armed_q && req_i.step) begin
      if (cfg.sig == SigL2c ? cur.on_cl && cur.cl_count == cfg.code_len - 1'b1 :
          cur.count == cfg.code_len - 1'b1) begin
        reloaded_q <= 1'b1;
      end
    end
  end

  // expected reply, aligned to the generator latency
  typedef struct packed {
    logic       valid;
    chip_pair_t early;
    chip_pair_t prompt;
    chip_pair_t late;
    chip_t      chip;
  } expect_t;

  expect_t expect_d;
  expect_t expect_q [CodeLatency];

  always_comb begin
    expect_d        = '0;
    expect_d.valid  = watched && (req_i.init || ref_armed_q);
    expect_d.prompt = prompt;
    expect_d.early  = req_i.early_next ? next : prompt;
    expect_d.late   = req_i.late_prev ? prev : prompt;
    expect_d.chip   = index;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '{default: '0};
    end else begin
      expect_q[0] <= expect_d;
      expect_q[1] <= expect_q[0];
    end
  end

  assign check_o = expect_q[CodeLatency-1].valid;
  assign match_o = rsp.valid && rsp.slot == WatchSlot &&
      rsp.prompt == expect_q[CodeLatency-1].prompt &&
      rsp.early == expect_q[CodeLatency-1].early && rsp.late == expect_q[CodeLatency-1].late &&
      rsp.chip == expect_q[CodeLatency-1].chip;

  // induction helpers, the watched slot state against the reference
  logic       [26:0] slot_sr;
  logic       [26:0] slot_alt;
  chip_t             slot_count;
  chip_t             slot_alt_count;
  chip_t             slot_chip;
  logic              slot_cl_next;
  chip_pair_t        slot_cur;
  chip_pair_t        slot_prev;
  logic              watched_in_flight;

  assign slot_sr = u_dut.state_q[WatchSlot].sr;
  assign slot_alt = u_dut.state_q[WatchSlot].alt;
  assign slot_count = u_dut.state_q[WatchSlot].count;
  assign slot_alt_count = u_dut.state_q[WatchSlot].alt_count;
  assign slot_chip = u_dut.state_q[WatchSlot].chip;
  assign slot_cl_next = u_dut.state_q[WatchSlot].cl_next;
  assign slot_cur = u_dut.state_q[WatchSlot].cur;
  assign slot_prev = u_dut.state_q[WatchSlot].prev;
  assign watched_in_flight = u_dut.visit_q.valid && u_dut.visit_q.slot == WatchSlot;

  ref_state_t held;
  logic       ref_in_range;
  logic       state_matches;

  // the slot registers run one chip ahead, so they hold the reference after one more step
  always_comb begin
    held = ref_step(ref_q, ref_cfg_q);
    ref_in_range = cfg_fits(ref_cfg_q) && ref_q.count < ref_cfg_q.code_len &&
        ref_q.cm_count < ref_cfg_q.short_len && ref_q.cl_count < ref_cfg_q.code_len &&
        ref_q.composite < chip_t'(L2cEpochChips) && (prev_q.data.en || !prev_q.data.sign) &&
        (prev_q.pilot.en || !prev_q.pilot.sign);
    state_matches = slot_cur == chips(ref_cfg_q.sig, ref_q) && slot_prev == prev_q &&
        slot_chip == ((ref_cfg_q.sig == SigL2c) ? ref_q.composite : ref_q.count);
    // unused register stages fill with shifted-out bits that no tap reads, so they are skipped
    case (ref_cfg_q.sig)
      SigCa: begin
        state_matches = state_matches && slot_sr[9:0] == held.g1 && slot_sr[23:14] == held.g2 &&
            slot_count == held.count;
      end
      SigL2c: begin
        state_matches = state_matches && slot_cl_next == !ref_q.on_cl &&
            slot_sr == (ref_q.on_cl ? held.cm : held.cl) &&
            slot_alt == (ref_q.on_cl ? held.cl : held.cm) &&
            slot_count == (ref_q.on_cl ? held.cm_count : held.cl_count) &&
            slot_alt_count == (ref_q.on_cl ? held.cl_count : held.cm_count);
      end
      SigL5: begin
        state_matches = state_matches && slot_sr[12:0] == held.xa &&
            slot_sr[26:14] == held.xbi && slot_alt[12:0] == held.xbq && slot_count == held.count;
      end
      default: state_matches = 1'b0;
    endcase
  end

`ifdef FORMAL
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_cycle_q);
    assume (env_ok);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!check_o || match_o);
      assert (!ref_armed_q || ref_in_range);
      assert (!ref_armed_q || watched_in_flight || state_matches);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (check_o && reloaded_q && ref_cfg_q.sig == SigCa);
      cover (check_o && reloaded_q && ref_cfg_q.sig == SigL2c);
      cover (check_o && reloaded_q && ref_cfg_q.sig == SigL5 &&
             ref_cfg_q.short_len < ref_cfg_q.code_len);
    end
  end
`endif

  `CPH_ASSUME(environment_legal, env_ok)
  `CPH_ASSERT(watched_chips_match, check_o |-> match_o)
  `CPH_ASSERT(reference_in_range, ref_armed_q |-> ref_in_range)
  `CPH_ASSERT(watched_state_matches, ref_armed_q && !watched_in_flight |-> state_matches)

endmodule
