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
  logic      cfg_small;
  logic      env_ok;

  assign watched = req_i.valid && req_i.slot == WatchSlot;

  always_comb begin
    cfg_small = cfg_i.sig != sig_e'(2'd3) && cfg_i.code_len != '0 && cfg_i.short_len != '0 &&
        cfg_i.code_len <= chip_t'(MaxLen) && cfg_i.short_len <= chip_t'(MaxLen) &&
        cfg_i.nh_data == '0 && cfg_i.nh_pilot == '0;
    if (cfg_i.sig == SigL5) begin
      cfg_small = cfg_small && cfg_i.short_len <= cfg_i.code_len;
    end
    env_ok = 1'b1;
    if (req_i.valid) begin
      env_ok = req_i.slot <= LastSlot && !(req_i.init && req_i.step) &&
          !(req_i.sec_load && req_i.sec_phase > LastSec) &&
          !(last_valid_q && last_slot_q == req_i.slot);
    end
    if (watched && req_i.init) begin
      env_ok = env_ok && cfg_small;
    end
    if (watched && !req_i.init && ref_armed_q) begin
      env_ok = env_ok && cfg_i == ref_cfg_q;
    end
  end

  // reference generator, stepped once per chip with the prompt chip at its outputs
  logic [9:0] g1_q, g2_q;
  logic [12:0] xa_q, xbi_q, xbq_q;
  logic [26:0] cm_q, cl_q;
  chip_t count_q, cm_count_q, cl_count_q;
  logic on_cl_q;
  chip_t composite_q;
  chip_pair_t prev_q;

  logic [9:0] g1, g2, g1_step, g2_step;
  logic [12:0] xa, xbi, xbq, xa_step, xbi_step, xbq_step;
  logic [26:0] cm, cl, cm_step, cl_step;
  chip_t count, cm_count, cl_count, count_step, cm_count_step, cl_count_step;
  logic on_cl;
  chip_t composite, composite_step;
  chip_pair_t prev;
  slot_cfg_t  cfg;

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

  function automatic chip_pair_t chips(sig_e sig, logic [9:0] g1v, logic [9:0] g2v,
                                       logic [12:0] xav, logic [12:0] xbiv, logic [12:0] xbqv,
                                       logic [26:0] cmv, logic [26:0] clv, logic cl_turn);
    chip_pair_t value;
    value = '0;
    unique case (sig)
      SigCa: begin
        value.data = '{en: 1'b1, sign: g1v[9] ^ g2v[9]};
      end
      SigL2c: begin
        if (cl_turn) begin
          value.pilot = '{en: 1'b1, sign: clv[26]};
        end else begin
          value.data = '{en: 1'b1, sign: cmv[26]};
        end
      end
      SigL5: begin
        value.data  = '{en: 1'b1, sign: xav[12] ^ xbiv[12]};
        value.pilot = '{en: 1'b1, sign: xav[12] ^ xbqv[12]};
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  always_comb begin
    cfg = req_i.init ? cfg_i : ref_cfg_q;
    if (req_i.init) begin
      g1 = cfg_i.code0[9:0];
      g2 = cfg_i.code1[9:0];
      xa = cfg_i.code0[12:0];
      xbi = cfg_i.code1[12:0];
      xbq = cfg_i.code2;
      cm = cfg_i.code0;
      cl = cfg_i.code1;
      count = '0;
      cm_count = '0;
      cl_count = '0;
      on_cl = 1'b0;
      composite = '0;
      prev = '0;
    end else begin
      g1 = g1_q;
      g2 = g2_q;
      xa = xa_q;
      xbi = xbi_q;
      xbq = xbq_q;
      cm = cm_q;
      cl = cl_q;
      count = count_q;
      cm_count = cm_count_q;
      cl_count = cl_count_q;
      on_cl = on_cl_q;
      composite = composite_q;
      prev = prev_q;
    end

    g1_step = {g1[8:0], g1[2] ^ g1[9]};
    g2_step = {g2[8:0], g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]};
    xa_step = {xa[11:0], xa[8] ^ xa[9] ^ xa[11] ^ xa[12]};
    xbi_step = xb_shift(xbi);
    xbq_step = xb_shift(xbq);
    count_step = count + 1'b1;
    if (count == cfg.code_len - 1'b1) begin
      g1_step = cfg.code0[9:0];
      g2_step = cfg.code1[9:0];
      xa_step = cfg.code0[12:0];
      xbi_step = cfg.code1[12:0];
      xbq_step = cfg.code2;
      count_step = '0;
    end else if (count == cfg.short_len - 1'b1) begin
      xa_step = cfg.code0[12:0];
    end

    cm_step = cm;
    cl_step = cl;
    cm_count_step = cm_count;
    cl_count_step = cl_count;
    if (on_cl) begin
      cl_step = (cl_count == cfg.code_len - 1'b1) ? cfg.code1 : l2c_shift(cl);
      cl_count_step = (cl_count == cfg.code_len - 1'b1) ? '0 : cl_count + 1'b1;
    end else begin
      cm_step = (cm_count == cfg.short_len - 1'b1) ? cfg.code0 : l2c_shift(cm);
      cm_count_step = (cm_count == cfg.short_len - 1'b1) ? '0 : cm_count + 1'b1;
    end
    composite_step = (composite == chip_t'(L2cEpochChips - 1)) ? '0 : composite + 1'b1;
  end

  chip_pair_t prompt, next;
  chip_t index;

  assign prompt = chips(cfg.sig, g1, g2, xa, xbi, xbq, cm, cl, on_cl);
  assign next = chips(
      cfg.sig, g1_step, g2_step, xa_step, xbi_step, xbq_step, cm_step, cl_step, !on_cl
  );
  assign index = (cfg.sig == SigL2c) ? composite : count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_armed_q <= 1'b0;
      ref_cfg_q <= '0;
      g1_q <= '0;
      g2_q <= '0;
      xa_q <= '0;
      xbi_q <= '0;
      xbq_q <= '0;
      cm_q <= '0;
      cl_q <= '0;
      count_q <= '0;
      cm_count_q <= '0;
      cl_count_q <= '0;
      on_cl_q <= 1'b0;
      composite_q <= '0;
      prev_q <= '0;
    end else if (watched && (req_i.init || ref_armed_q)) begin
      ref_armed_q <= 1'b1;
      ref_cfg_q <= cfg;
      g1_q <= req_i.step ? g1_step : g1;
      g2_q <= req_i.step ? g2_step : g2;
      xa_q <= req_i.step ? xa_step : xa;
      xbi_q <= req_i.step ? xbi_step : xbi;
      xbq_q <= req_i.step ? xbq_step : xbq;
      cm_q <= req_i.step ? cm_step : cm;
      cl_q <= req_i.step ? cl_step : cl;
      count_q <= req_i.step ? count_step : count;
      cm_count_q <= req_i.step ? cm_count_step : cm_count;
      cl_count_q <= req_i.step ? cl_count_step : cl_count;
      on_cl_q <= req_i.step ? !on_cl : on_cl;
      composite_q <= req_i.step ? composite_step : composite;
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
      if (cfg.sig == SigL2c ? on_cl && cl_count == cfg.code_len - 1'b1 :
          count == cfg.code_len - 1'b1) begin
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

endmodule
