module tb_ring_fv;
  import cph_pkg::*;

  localparam int unsigned BLatency = 8;
  localparam int unsigned Cycles = 1000000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        tic_start;
  logic  [1:0] tic_count;
  logic        tic_gap;
  logic  [3:0] tic_tag;
  logic        mark_new;
  logic  [3:0] mark_tag;
  logic        acq_new;
  logic  [3:0] acq_tag;
  logic        dump;
  slot_t       dump_slot;
  logic  [3:0] entry_tag;
  logic        fw_ctrl;
  logic        fw_enable;
  logic        fw_rd;
  logic        fw_rd_all;
  logic        fw_clear;
  logic        awready;
  logic        wready;
  logic        bvalid = 1'b0;
  logic  [1:0] bresp;
  logic        pick;

  always #1 clk = ~clk;

  cph_ring_fv #(
      .BLatency(BLatency)
  ) u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tic_start_i(tic_start),
      .tic_count_i(tic_count),
      .tic_gap_i  (tic_gap),
      .tic_tag_i  (tic_tag),
      .mark_new_i (mark_new),
      .mark_tag_i (mark_tag),
      .acq_new_i  (acq_new),
      .acq_tag_i  (acq_tag),
      .dump_i     (dump),
      .dump_slot_i(dump_slot),
      .entry_tag_i(entry_tag),
      .fw_ctrl_i  (fw_ctrl),
      .fw_enable_i(fw_enable),
      .fw_rd_i    (fw_rd),
      .fw_rd_all_i(fw_rd_all),
      .fw_clear_i (fw_clear),
      .awready_i  (awready),
      .wready_i   (wready),
      .bvalid_i   (bvalid),
      .bresp_i    (bresp),
      .pick_i     (pick)
  );

  // phases: a stalling memory with errors, or a memory that keeps up, and firmware that polls
  // RING_RD in every APB access or now and then
  int   phase_left = 0;
  logic calm_phase = 1'b0;
  logic poll_phase = 1'b0;
  int   error_odds = 40;
  int   recover = 0;

  always @(negedge clk) begin
    if (phase_left == 0) begin
      phase_left = $urandom_range(3000, 300);
      calm_phase = $urandom_range(1) == 0;
      poll_phase = $urandom_range(2) == 0;
      error_odds = calm_phase ? 2000 : $urandom_range(200, 20);
    end
    phase_left--;

    tic_start <= $urandom_range(29) == 0;
    tic_count <= 2'($urandom_range(3));
    tic_gap   <= $urandom_range(3) == 0;
    tic_tag   <= 4'($urandom);
    mark_new  <= $urandom_range(49) == 0;
    mark_tag  <= 4'($urandom);
    acq_new   <= $urandom_range(79) == 0;
    acq_tag   <= 4'($urandom);
    dump      <= $urandom_range(7) == 0;
    dump_slot <= slot_t'($urandom_range(NumSlots));
    entry_tag <= 4'($urandom);
    pick      <= $urandom_range(2) == 0;

    // firmware: consume records, recover from errors, toggle the ring now and then
    fw_ctrl   <= 1'b0;
    fw_enable <= 1'b1;
    fw_rd     <= 1'b0;
    fw_rd_all <= $urandom_range(3) == 0;
    fw_clear  <= 1'b0;
    if ((!u_harness.ctrl_enable || u_harness.stopped_q) && u_harness.rd_q != '0) begin
      fw_rd     <= 1'b1;
      fw_rd_all <= 1'b1;
    end else if (!u_harness.ctrl_enable && $urandom_range(19) == 0) begin
      fw_ctrl <= 1'b1;
    end else if (u_harness.error_flag_q) begin
      recover++;
      fw_clear <= recover > 20;
    end else if (u_harness.stopped_q) begin
      fw_ctrl <= 1'b1;
      recover = 0;
    end else if ($urandom_range(2999) == 0) begin
      fw_ctrl   <= 1'b1;
      fw_enable <= $urandom_range(1) == 0;
    end else if (poll_phase || $urandom_range(5) == 0) begin
      fw_rd <= 1'b1;
    end

    // slave channels
    awready <= calm_phase || $urandom_range(2) != 0;
    wready  <= calm_phase || $urandom_range(3) != 0;
    if (!rst_n) begin
      bvalid <= 1'b0;
    end else if (bvalid && !u_harness.bready) begin
      bvalid <= 1'b1;
    end else if (u_harness.aw_open_q != '0 && u_harness.w_open_q != '0) begin
      bvalid <= calm_phase ? (u_harness.age_q[0] >= 4'(BLatency - 1)) || $urandom_range(
          3
      ) == 0 : $urandom_range(
          5
      ) == 0;
      // fail now and then inside a TIC set that has partly landed
      if (u_harness.track_hold_q && u_harness.track_landed_q && !u_harness.track_shown_q) begin
        bresp <= ($urandom_range(error_odds / 20) == 0) ? 2'b10 : 2'b00;
      end else begin
        bresp <= ($urandom_range(error_odds) == 0) ? 2'($urandom_range(3, 2)) :
            2'($urandom_range(1));
      end
    end else begin
      bvalid <= 1'b0;
    end
  end

  // event counts, and the longest waits seen while the memory kept up
  int records = 0;
  int shown = 0;
  int sets_shown = 0;
  int set_errors = 0;
  int errors = 0;
  int calm_offers = 0;
  int longest_wait = 0;
  int longest_issue = 0;

  function automatic int shorter(int a, int b);
    return (a < b) ? a : b;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.track_w && u_harness.wlast) begin
        records <= records + 1;
      end
      if (u_harness.track_pass) begin
        shown <= shown + 1;
      end
      if (u_harness.track_pass && u_harness.track_head_q) begin
        sets_shown <= sets_shown + 1;
      end
      if (u_harness.track_q && u_harness.track_hold_q && u_harness.track_landed_q &&
          !u_harness.track_shown_q && u_harness.new_error) begin
        set_errors <= set_errors + 1;
      end
      if (u_harness.new_error) begin
        errors <= errors + 1;
      end
      if (u_harness.decided && u_harness.calm) begin
        calm_offers <= calm_offers + 1;
      end
      if (u_harness.waiting && u_harness.calm) begin
        longest_wait <= (longest_wait > shorter(u_harness.stall_q, u_harness.calm_q) + 1) ?
            longest_wait : shorter(u_harness.stall_q, u_harness.calm_q) + 1;
      end
      if (u_harness.track_wait && u_harness.calm) begin
        longest_issue <= (longest_issue > shorter(u_harness.track_age_q, u_harness.calm_q) + 1) ?
            longest_issue : shorter(u_harness.track_age_q, u_harness.calm_q) + 1;
      end
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    $display("ring: %0d tracked records written, %0d made visible, %0d whole TIC sets visible",
             records, shown, sets_shown);
    $display("ring: %0d error responses, %0d of them inside a partly landed TIC set", errors,
             set_errors);
    $display("ring: %0d offers decided while the memory kept up, longest wait %0d cycles",
             calm_offers, longest_wait);
    $display("ring: longest wait from acceptance to the burst address %0d cycles", longest_issue);
    if (records < 1000 || shown < 500 || sets_shown < 10 || set_errors < 3 ||
        calm_offers < 1000) begin
      $error("ring: too few events to be meaningful");
    end
    $finish;
  end

endmodule
