module tb_holdoff;
  import cph_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic strobe;
  logic tic;
  logic cmd_valid;
  slot_t cmd_slot;
  logic [2:0] cmd_op;
  logic cmd_sec_valid;
  sec_t cmd_sec;
  logic post_valid;
  slot_t post_slot;
  gen_t post_gen;
  logic post_sec_valid;
  logic wrap;
  sec_t sec_next;
  int applies = 0;
  int loop_applies = 0;

  always #1 clk = ~clk;

  cph_corr_holdoff u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .strobe_i        (strobe),
      .tic_i           (tic),
      .cmd_valid_i     (cmd_valid),
      .cmd_slot_i      (cmd_slot),
      .cmd_op_i        (cmd_op),
      .cmd_sec_valid_i (cmd_sec_valid),
      .cmd_sec_i       (cmd_sec),
      .post_valid_i    (post_valid),
      .post_slot_i     (post_slot),
      .post_gen_i      (post_gen),
      .post_sec_valid_i(post_sec_valid),
      .wrap_i          (wrap),
      .sec_next_i      (sec_next)
  );

  // random stimulus, changed away from the sampling edge
  always @(negedge clk) begin
    strobe         <= $urandom_range(3) == 0;
    tic            <= $urandom_range(1) == 0;
    cmd_valid      <= $urandom_range(29) == 0;
    cmd_slot       <= slot_t'($urandom_range(NumSlots - 1));
    cmd_op         <= 3'($urandom_range(5));
    cmd_sec_valid  <= $urandom_range(1) == 0;
    cmd_sec        <= sec_t'($urandom_range(SecPeriod - 1));
    post_valid     <= $urandom_range(5) == 0;
    post_slot      <= slot_t'($urandom_range(NumSlots - 1));
    post_sec_valid <= $urandom_range(1) == 0;
    wrap           <= $urandom_range(2) == 0;
    sec_next       <= sec_t'($urandom_range(SecPeriod - 1));
  end

  // loop posts carry the current generation most of the time
  always_comb begin
    post_gen = u_harness.gen_q[post_slot];
    if (post_slot > slot_t'(NumSlots - 1) || tic) begin
      post_gen = 8'hA5;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.expect_apply) begin
      applies <= applies + 1;
      if (u_harness.post_loop_q[u_harness.visit_slot]) begin
        loop_applies <= loop_applies + 1;
      end
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (400000) @(posedge clk);
    $display("holdoff: %0d updates applied, %0d from the loops", applies, loop_applies);
    if (applies < 100 || loop_applies < 10) begin
      $error("holdoff: too few updates applied to be meaningful");
    end
    $finish;
  end

endmodule
