module cph_code_fv_tb;
  import cph_pkg::*;

  localparam int unsigned Cycles = 400000;
  localparam int unsigned MaxLen = 48;
  localparam slot_t WatchSlot = 4'd4;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  code_req_t req;
  slot_cfg_t cfg;
  logic      check;
  logic      match;

  cph_code_fv #(
      .WatchSlot(WatchSlot),
      .MaxLen   (MaxLen)
  ) u_fv (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .cfg_i  (cfg),
      .check_o(check),
      .match_o(match)
  );

  always #5 clk = !clk;

  slot_cfg_t slot_cfg   [NumSlots];
  logic      opened     [NumSlots];
  slot_t     last_slot;
  logic      last_valid;

  function automatic slot_cfg_t random_cfg(logic short_code);
    slot_cfg_t value;
    value = '0;
    value.enable = 1'b1;
    value.sig = sig_e'($urandom_range(2, 0));
    value.code0 = 27'($urandom);
    value.code1 = 27'($urandom);
    value.code2 = 13'($urandom);
    value.code_len = chip_t'($urandom_range(short_code ? MaxLen : 2000, 1));
    value.short_len = chip_t'($urandom_range(short_code ? MaxLen : 2000, 1));
    if (value.sig == SigL5 && value.short_len > value.code_len) begin
      value.short_len = value.code_len;
    end
    if (!short_code) begin
      value.nh_data  = 20'($urandom);
      value.nh_pilot = 20'($urandom);
    end
    return value;
  endfunction

  int unsigned checks = 0;
  int unsigned failures = 0;

  initial begin
    req = '0;
    cfg = '0;
    last_valid = 1'b0;
    last_slot = '0;
    for (int s = 0; s < NumSlots; s++) begin
      opened[s]   = 1'b0;
      slot_cfg[s] = '0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (check) begin
        checks++;
        if (!match) failures++;
      end

      req = '0;
      req.valid = $urandom_range(9, 0) != 0;
      req.slot = slot_t'($urandom_range(NumSlots - 1, 0));
      if (req.valid && last_valid && req.slot == last_slot) begin
        req.slot = (req.slot == slot_t'(NumSlots - 1)) ? '0 : req.slot + 1'b1;
      end
      if (req.valid && (!opened[req.slot] || $urandom_range(999, 0) == 0)) begin
        req.init = 1'b1;
        slot_cfg[req.slot] = random_cfg(req.slot == WatchSlot);
        opened[req.slot] = 1'b1;
      end
      req.step = !req.init && $urandom_range(3, 0) != 0;
      req.early_next = $urandom_range(1, 0) != 0;
      req.late_prev = $urandom_range(1, 0) != 0;
      req.sec_load = $urandom_range(15, 0) == 0;
      req.sec_phase = sec_t'($urandom_range(SecPeriod - 1, 0));
      cfg = slot_cfg[req.slot];
      last_valid = req.valid;
      last_slot = req.slot;
    end

    $display("cph_code_fv_tb: %0d watched replies checked, %0d mismatches", checks, failures);
    if (failures != 0 || checks < Cycles / 40) begin
      $fatal(1, "cph_code_fv_tb: chip continuity failed");
    end
    $finish;
  end

endmodule
