module tb_aj #(
    parameter int unsigned AdcWords = 1 << 18,
    parameter int unsigned CmdWords = 1 << 14,
    parameter int unsigned OutWords = 1 << 18
) (
    input logic clk,
    input logic rst_n,

    input  logic [11:0] s_apb_paddr,
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    input  logic [ 2:0] s_apb_pprot,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pready,
    output logic        s_apb_pslverr,

    output logic       irq,
    output logic       sample_strobe,
    output logic [7:0] sample_l1,
    output logic [7:0] sample_l2,
    output logic [7:0] sample_l5,

    // adc player, one strobe per memory word from play_cycle on
    input  logic        load,
    input  logic        play,
    input  logic [63:0] play_cycle,
    input  logic [31:0] play_count,
    output logic        play_busy,
    output logic [31:0] play_index,

    // scheduled apb accesses, each with its setup phase in its own cycle or as soon as the bus is free
    input  logic        cmd_load,
    input  logic        cmd_run,
    input  logic [31:0] cmd_count,
    output logic        cmd_busy,
    output logic [31:0] cmd_index,

    // logs written to files on dump, and emptied by log_clear
    input  logic        dump,
    input  logic        log_clear,
    output logic [31:0] out_count,
    output logic [31:0] irq_changes,

    output logic [63:0] cycle,
    output logic [31:0] check_errors,
    output logic [63:0] check_first_error
);

  // memories
  logic [127:0] cmd_mem[CmdWords];
  logic [191:0] cmd_log[CmdWords];
  logic [87:0] out_log[OutWords];
  logic [127:0] irq_log[CmdWords];
  string cmd_file;
  string out_file;
  string log_file;
  string irq_file;

  always @(posedge cmd_load) begin
    if (!$value$plusargs("cmd_file=%s", cmd_file)) cmd_file = "cmd.hex";
    $readmemh(cmd_file, cmd_mem);
  end

  always @(posedge dump) begin
    if (!$value$plusargs("out_file=%s", out_file)) out_file = "out.hex";
    if (!$value$plusargs("log_file=%s", log_file)) log_file = "log.hex";
    if (!$value$plusargs("irq_file=%s", irq_file)) irq_file = "irq.hex";
    if (out_count != 0) $writememh(out_file, out_log, 0, out_count - 1);
    if (cmd_index != 0) $writememh(log_file, cmd_log, 0, cmd_index - 1);
    if (irq_changes != 0) $writememh(irq_file, irq_log, 0, irq_changes - 1);
  end

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  // adc player
  logic        adc_strobe;
  logic [23:0] adc_l1;
  logic [23:0] adc_l2;
  logic [23:0] adc_l5;

  cph_tb_player #(
      .LaneWidth(24),
      .Words(AdcWords),
      .WordGaps(1'b1),
      .FileOption("adc_file=%s"),
      .DefaultFile("adc.hex"),
      .IdleXorL1(24'h5A5A5A),
      .IdleStepL2(24'h012345),
      .IdleXorL5('1)
  ) player (
      .clk_i(clk),
      .cycle_i(cycle),
      .load_i(load),
      .play_i(play),
      .play_cycle_i(play_cycle),
      .play_count_i(play_count),
      .play_spacing_i(8'd0),
      .extra_after_i(32'd0),
      .extra_gap_i(8'd0),
      .extra_en_i(1'b0),
      .busy_o(play_busy),
      .index_o(play_index),
      .first_strobe_cycle_o(),
      .strobe_o(adc_strobe),
      .l1_o(adc_l1),
      .l2_o(adc_l2),
      .l5_o(adc_l5)
  );

  // apb sequencer
  typedef enum logic [1:0] {
    SeqIdle,
    SeqWait,
    SeqSetup,
    SeqAccess
  } seq_state_e;

  seq_state_e        seq_state;
  logic              cmd_run_q;
  logic              s_apb_pready_int;
  logic       [63:0] setup_cycle;
  logic       [11:0] apb_paddr;
  logic              apb_psel;
  logic              apb_penable;
  logic              apb_pwrite;
  logic       [31:0] apb_pwdata;
  logic       [63:0] next_cycle;

  // a command whose cycle has come goes straight to its setup phase, so accesses can run back to back
  assign next_cycle = cmd_mem[cmd_index+1][127:64];

  initial begin
    seq_state = SeqIdle;
    // cmd_run may be random at time zero, so a run needs it low first
    cmd_run_q = 1'b1;
    cmd_index = '0;
    setup_cycle = '0;
  end

  always @(posedge clk) begin
    cmd_run_q <= cmd_run;
    unique case (seq_state)
      SeqIdle:
      if (cmd_run && !cmd_run_q) begin
        cmd_index <= '0;
        if (cmd_count != 0) seq_state <= SeqWait;
      end
      SeqWait:
      if (cycle + 64'd1 >= cmd_mem[cmd_index][127:64]) begin
        seq_state   <= SeqSetup;
        setup_cycle <= cycle + 64'd1;
      end
      SeqSetup: seq_state <= SeqAccess;
      SeqAccess:
      if (s_apb_pready_int) begin
        cmd_log[cmd_index] <= {setup_cycle, cycle, s_apb_prdata, 31'd0, s_apb_pslverr};
        cmd_index <= cmd_index + 1;
        if (cmd_index + 1 == cmd_count) begin
          seq_state <= SeqIdle;
        end else if (cycle + 64'd1 >= next_cycle) begin
          seq_state   <= SeqSetup;
          setup_cycle <= cycle + 64'd1;
        end else begin
          seq_state <= SeqWait;
        end
      end
      default: seq_state <= SeqIdle;
    endcase
  end

  assign cmd_busy = seq_state != SeqIdle;

  always_comb begin
    if (seq_state == SeqSetup || seq_state == SeqAccess) begin
      apb_paddr = cmd_mem[cmd_index][43:32];
      apb_psel = 1'b1;
      apb_penable = seq_state == SeqAccess;
      apb_pwrite = cmd_mem[cmd_index][48];
      apb_pwdata = cmd_mem[cmd_index][31:0];
    end else begin
      apb_paddr = s_apb_paddr;
      apb_psel = s_apb_psel;
      apb_penable = s_apb_penable;
      apb_pwrite = s_apb_pwrite;
      apb_pwdata = s_apb_pwdata;
    end
  end

  // output and interrupt logs
  logic irq_q;

  initial begin
    out_count = '0;
    irq_changes = '0;
    irq_q = 1'b0;
  end

  always @(posedge clk) begin
    irq_q <= irq;
    if (log_clear) begin
      out_count   <= '0;
      irq_changes <= '0;
    end else if (sample_strobe && out_count < OutWords) begin
      out_log[out_count] <= {cycle, sample_l5, sample_l2, sample_l1};
      out_count <= out_count + 1;
    end
    if (!log_clear && irq != irq_q && irq_changes < CmdWords) begin
      irq_log[irq_changes] <= {cycle, 63'd0, irq};
      irq_changes <= irq_changes + 1;
    end
  end

  // reference of the strobe rule: the internal reset ends on the second edge after rst_n rises,
  // and a strobe is accepted when none was accepted in the eight cycles before it
  logic [1:0] ref_sync;
  logic       ref_rst_n;
  logic [3:0] ref_since;
  logic       ref_accept;
  logic [5:0] ref_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_sync <= '0;
    else ref_sync <= {ref_sync[0], 1'b1};
  end

  assign ref_rst_n  = ref_sync[1];
  assign ref_accept = adc_strobe && ref_rst_n && ref_since >= 4'd8;

  always_ff @(posedge clk or negedge ref_rst_n) begin
    if (!ref_rst_n) begin
      ref_since <= 4'd15;
      ref_pipe  <= '0;
    end else begin
      ref_since <= ref_accept ? 4'd0 : (ref_since == 4'd15 ? ref_since : ref_since + 4'd1);
      ref_pipe  <= {ref_pipe[4:0], ref_accept};
    end
  end

  // checks
  initial begin
    check_errors = '0;
    check_first_error = '0;
  end

  task automatic check_failed(string name);
    if (check_errors == 0) check_first_error = cycle;
    check_errors = check_errors + 1;
    $display("tb_aj: check %s failed in cycle %0d", name, cycle);
  endtask

  // outputs held low through reset, also between edges
  always @(negedge clk) begin
    if (!rst_n && (sample_strobe || s_apb_pready || s_apb_pslverr || irq)) check_failed("ResetOutputsLow");
  end

  OutStrobeDelay :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sample_strobe == ref_pipe[5])
  else check_failed("OutStrobeDelay");

  OutDataHeld :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !sample_strobe |-> $stable({sample_l1, sample_l2, sample_l5}))
  else check_failed("OutDataHeld");

  ResetOutputsLow :
  assert property (@(posedge clk) disable iff ($time == 0)
    !rst_n |-> !sample_strobe && !s_apb_pready && !s_apb_pslverr && !irq)
  else check_failed("ResetOutputsLow");

  InternalResetNoReady :
  assert property (@(posedge clk) disable iff ($time == 0) !ref_rst_n |-> !s_apb_pready)
  else check_failed("InternalResetNoReady");

  NoWaitState :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    apb_psel && apb_penable && ref_rst_n |-> s_apb_pready)
  else check_failed("NoWaitState");

  cph_aj_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .adc_strobe_i(adc_strobe),
      .adc_l1_i(adc_l1),
      .adc_l2_i(adc_l2),
      .adc_l5_i(adc_l5),
      .sample_strobe_o(sample_strobe),
      .sample_l1_o(sample_l1),
      .sample_l2_o(sample_l2),
      .sample_l5_o(sample_l5),
      .paddr_i(apb_paddr),
      .psel_i(apb_psel),
      .penable_i(apb_penable),
      .pwrite_i(apb_pwrite),
      .pwdata_i(apb_pwdata),
      .pstrb_i(s_apb_pstrb),
      .pprot_i(s_apb_pprot),
      .prdata_o(s_apb_prdata),
      .pready_o(s_apb_pready_int),
      .pslverr_o(s_apb_pslverr),
      .irq_o(irq)
  );

  assign s_apb_pready = s_apb_pready_int;

endmodule
