`include "cph_assert.svh"

module cph_loop #(
    parameter  int unsigned NumEngines  = cph_pkg::MaxEngines,
    localparam int unsigned NumChannels = NumEngines * cph_pkg::NumSlots,
    localparam int unsigned StatusPorts = 2
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                  [ NumEngines-1:0] dump_valid_i,
    input  cph_pkg::slot_t        [ NumEngines-1:0] dump_slot_i,
    input  logic                                    take_ready_i,
    output cph_pkg::chan_t                          take_sel_o,
    output logic                                    take_o,
    input  cph_pkg::mbox_loop_t                     entry_i,
    input  cph_pkg::gen_t         [NumChannels-1:0] gen_i,
    input  logic                                    cfg_valid_i,
    input  cph_pkg::chan_t                          cfg_chan_i,
    input  logic                                    cfg_enable_i,
    input  cph_pkg::reg_req_t                       reg_i,
    output logic                  [           31:0] reg_rdata_o,
    output cph_pkg::loop_post_t                     post_o,
    input  cph_pkg::chan_t        [StatusPorts-1:0] status_sel_i,
    output cph_pkg::loop_status_t [StatusPorts-1:0] status_o
);

  import cph_pkg::*;
  import cph_loop_pkg::*;

  localparam int unsigned ChanAddrWidth = $clog2(NumChannels);
  localparam int unsigned AddrWidth = ChanAddrWidth + 1;

  if (LoopStatusLatency != 1) begin : g_latency_check
    $error("cph_loop answers a status select after exactly one cycle");
  end

  // the fields of loop_cfg_t that the core reads
  typedef struct packed {
    logic [31:1] ctrl;
    coef_t [LoopCoefs-2:0] coef;
    logic [31:0] code_base;
  } cfg_word_t;
  localparam int unsigned StateWidth = $bits(loop_state_t);
  localparam int unsigned CfgWidth = $bits(cfg_word_t);
  localparam int unsigned RamWidth = (StateWidth > CfgWidth) ? StateWidth : CfgWidth;
  typedef enum logic [2:0] {
    LoopIdle,
    LoopTake,
    LoopStart,
    LoopRun,
    LoopCommit
  } loop_state_e;
  typedef enum logic {
    RegionState = 1'b0,
    RegionCfg   = 1'b1
  } region_e;

  loop_state_e state_q;
  chan_t chan_q;
  logic abort_q;
  logic [NumChannels-1:0] mode_q;
  logic [NumChannels-1:0] seed_q;
  logic [NumChannels-1:0] status_valid_q;
  cfg_word_t cfg_q;
  loop_cfg_t cfg;

  // captured dump
  cplx_t early_q;
  cplx_t prompt_q;
  cplx_t late_q;
  logic [LoopEpochWidth-1:0] epoch_q;
  logic [31:0] carr_fcw_next_q;
  logic [31:0] code_fcw_next_q;
  gen_t gen_q;
  dump_align_t align_q;
  logic seed_run_q;

  // dump intake
  logic fifo_empty;
  chan_t fifo_head;
  logic fifo_pop;

  cph_loop_intake #(
      .NumEngines(NumEngines)
  ) u_intake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dump_valid_i),
      .slot_i (dump_slot_i),
      .ready_i(take_ready_i),
      .pop_i  (fifo_pop),
      .empty_o(fifo_empty),
      .head_o (fifo_head)
  );

  // State and configuration share one single-port RAM, the configuration in the upper half.
  // A LOOPS write takes the port in its own cycle, and the pop, the state read at the core start
  // and the commit wait for a free cycle.
  logic cfg_write;
  logic state_read;
  logic commit;
  logic commit_ok;
  logic ram_en;
  logic ram_we;
  logic [AddrWidth-1:0] ram_addr;
  logic [RamWidth-1:0] ram_wdata;
  logic [RamWidth-1:0] ram_rdata;
  cfg_word_t cfg_word_in;
  cfg_word_t cfg_word_out;
  loop_state_t state_rdata;
  loop_state_t state_wdata;

  assign cfg_write  = cfg_valid_i && cfg.ctrl[CtrlEnable];
  assign fifo_pop   = (state_q == LoopIdle) && !fifo_empty && !cfg_write;
  assign state_read = (state_q == LoopStart) && !cfg_write;
  assign commit     = (state_q == LoopCommit) && commit_ok && !cfg_write;

  always_comb begin
    cfg_word_in.ctrl = cfg.ctrl[31:1];
    for (int k = 0; k < LoopCoefs - 1; k++) begin
      cfg_word_in.coef[k] = coef_t'(cfg.coef[k][$bits(coef_t)-1:0]);
    end
    cfg_word_in.code_base = cfg.coef[CoefCodeBase];
  end

  always_comb begin
    if (cfg_write) begin
      ram_addr = {RegionCfg, ChanAddrWidth'(cfg_chan_i)};
    end else if (fifo_pop) begin
      ram_addr = {RegionCfg, ChanAddrWidth'(fifo_head)};
    end else begin
      ram_addr = {RegionState, ChanAddrWidth'(chan_q)};
    end
  end

  assign ram_en    = cfg_write || fifo_pop || state_read || commit;
  assign ram_we    = cfg_write || commit;
  assign ram_wdata = cfg_write ? RamWidth'(cfg_word_in) : RamWidth'(state_wdata);

  cph_ram_sp #(
      .Width(RamWidth),
      .Depth(2 ** AddrWidth)
  ) u_state_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign cfg_word_out = cfg_word_t'(ram_rdata[CfgWidth-1:0]);
  assign state_rdata  = loop_state_t'(ram_rdata[StateWidth-1:0]);

  // the configuration read at the pop is held for the run
  always_ff @(posedge clk_i) begin
    if (state_q == LoopTake) begin
      cfg_q <= cfg_word_out;
    end
  end

  loop_cfg_t core_cfg;

  always_comb begin
    core_cfg = '0;
    core_cfg.ctrl = {cfg_q.ctrl, 1'b1};
    for (int k = 0; k < LoopCoefs - 1; k++) begin
      core_cfg.coef[k] = 32'(cfg_q.coef[k]);
    end
    core_cfg.coef[CoefCodeBase] = cfg_q.code_base;
  end

  // core
  logic core_busy;
  logic core_done;
  logic [31:0] core_carr_fcw;
  logic [31:0] core_code_fcw;
  logic core_coh_valid;
  coh_e core_coh;
  logic core_sec_valid;
  sec_t core_sec_offset;

  cph_loop_core u_core (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(state_read),
      .seed_i(seed_run_q),
      .early_i(early_q),
      .prompt_i(prompt_q),
      .late_i(late_q),
      .epoch_i(epoch_q),
      .carr_fcw_next_i(carr_fcw_next_q),
      .code_fcw_next_i(code_fcw_next_q),
      .align_i(align_q),
      .state_i(state_rdata),
      .cfg_i(core_cfg),
      .busy_o(core_busy),
      .done_o(core_done),
      .state_o(state_wdata),
      .carr_fcw_o(core_carr_fcw),
      .code_fcw_o(core_code_fcw),
      .coh_valid_o(core_coh_valid),
      .coh_o(core_coh),
      .sec_valid_o(core_sec_valid),
      .sec_offset_o(core_sec_offset)
  );

  // a LOOPS command for the channel in process cancels its result
  logic cfg_hit;
  assign cfg_hit   = cfg_valid_i && (cfg_chan_i == chan_q);
  assign commit_ok = !abort_q && !cfg_hit && mode_q[chan_q] && (gen_q == gen_i[chan_q]);

  sig_e take_sig;
  assign take_sig = sig_e'(cfg_word_out.ctrl[CtrlSigLsb+:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LoopIdle;
      chan_q <= '0;
      abort_q <= 1'b0;
      seed_run_q <= 1'b0;
    end else begin
      unique case (state_q)
        LoopIdle: begin
          if (fifo_pop) begin
            state_q <= LoopTake;
            chan_q  <= fifo_head;
            abort_q <= 1'b0;
          end
        end
        LoopTake: begin
          state_q <= mode_q[chan_q] ? LoopStart : LoopIdle;
          seed_run_q <= seed_q[chan_q];
          abort_q <= cfg_hit;
        end
        LoopStart: begin
          if (state_read) begin
            state_q <= LoopRun;
          end
          abort_q <= abort_q || cfg_hit;
        end
        LoopRun: begin
          abort_q <= abort_q || cfg_hit;
          if (core_done) begin
            state_q <= LoopCommit;
          end
        end
        LoopCommit: begin
          if (commit || !commit_ok) begin
            state_q <= LoopIdle;
          end
        end
        default: state_q <= LoopIdle;
      endcase
    end
  end

  // C/A tracks the data sums, L2C and L5 the pilot sums
  always_ff @(posedge clk_i) begin
    if (state_q == LoopTake) begin
      if (take_sig == SigCa) begin
        early_q  <= entry_i.sums[SumDataEarly];
        prompt_q <= entry_i.sums[SumDataPrompt];
        late_q   <= entry_i.sums[SumDataLate];
      end else begin
        early_q  <= entry_i.sums[SumPilotEarly];
        prompt_q <= entry_i.sums[SumPilotPrompt];
        late_q   <= entry_i.sums[SumPilotLate];
      end
      epoch_q <= entry_i.epoch;
      carr_fcw_next_q <= entry_i.carr_fcw_next;
      code_fcw_next_q <= entry_i.code_fcw_next;
      gen_q <= entry_i.gen;
      align_q <= entry_i.align;
    end
  end

  // the mailbox is read in the cycle of the pop and its entry is captured in LoopTake
  assign take_sel_o = fifo_head;
  assign take_o = fifo_pop;

  // channel mode, seed request and status
  loop_status_t status_next;

  always_comb begin
    status_next = '0;
    status_next.cn0 = state_wdata.cn0;
    status_next.phase_lock = state_wdata.phase_lock;
    status_next.code_lock = state_wdata.code_lock;
    status_next.bit_sync = state_wdata.bit_sync;
    status_next.sec_sync = state_wdata.sec_sync;
    status_next.fll_on = state_wdata.fll_on;
    status_next.bit_phase = state_wdata.bit_phase;
    status_next.pilot_inv = state_wdata.sec_sync && state_wdata.polarity;
  end

  // A status is valid from the commit of its channel to the next LOOPS command for the channel,
  // and reads as zero otherwise.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q         <= '0;
      seed_q         <= '0;
      status_valid_q <= '0;
    end else begin
      if (commit) begin
        seed_q[chan_q]         <= 1'b0;
        status_valid_q[chan_q] <= 1'b1;
      end
      if (cfg_valid_i) begin
        mode_q[cfg_chan_i]         <= cfg.ctrl[CtrlEnable];
        seed_q[cfg_chan_i]         <= cfg.ctrl[CtrlEnable];
        status_valid_q[cfg_chan_i] <= 1'b0;
      end
    end
  end

  // Every read port has its own copy of the status words, written together at the commit. A
  // read in the commit cycle returns the old word, as the valid flag read beside it is also old.
  for (genvar p = 0; p < StatusPorts; p++) begin : g_status_port
    logic read_en;
    logic read_valid_q;
    loop_status_t read_word;

    assign read_en = 32'(status_sel_i[p]) < NumChannels;

    cph_ram_1r1w #(
        .Width($bits(loop_status_t)),
        .Depth(NumChannels)
    ) u_status_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (read_en),
        .raddr_i(ChanAddrWidth'(status_sel_i[p])),
        .rdata_o(read_word),
        .we_i   (commit),
        .waddr_i(ChanAddrWidth'(chan_q)),
        .wdata_i(status_next)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q <= 1'b0;
      end else begin
        read_valid_q <= read_en && status_valid_q[status_sel_i[p]];
      end
    end

    assign status_o[p] = read_valid_q ? read_word : '0;
  end

  // post, tagged with the generation of the dump
  always_comb begin
    post_o = '0;
    post_o.valid = commit;
    post_o.chan = chan_q;
    post_o.gen = gen_q;
    post_o.carr_fcw = core_carr_fcw;
    post_o.code_fcw = core_code_fcw;
    post_o.coh_valid = core_coh_valid;
    post_o.coh = core_coh;
    post_o.sec_valid = core_sec_valid;
    post_o.sec_offset = core_sec_offset;
  end

  // staged configuration, taken into the channel's RAM word on a LOOPS command
  cph_loop_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_i      (reg_i),
      .reg_rdata_o(reg_rdata_o),
      .enable_i   (cfg_enable_i),
      .cfg_o      (cfg)
  );

  `CPH_ASSERT(LoopChanRange, state_q != LoopIdle |-> chan_q < chan_t'(NumChannels))
  `CPH_ASSERT(LoopCfgChanRange, cfg_valid_i |-> cfg_chan_i < chan_t'(NumChannels))
  `CPH_ASSERT(LoopTakeOne, take_o |=> !take_o)
  `CPH_ASSERT(LoopPostGen, post_o.valid |-> post_o.gen == gen_i[post_o.chan])
  `CPH_ASSERT(LoopPostMode, post_o.valid |-> mode_q[post_o.chan])
  `CPH_ASSERT(LoopCoreFree, state_read |-> !core_busy)
  `CPH_ASSERT(LoopCoreDoneRun, core_done |-> state_q == LoopRun)
  `CPH_ASSERT(LoopRamOneUser, $onehot0({cfg_write, fifo_pop, state_read, commit}))
  // a commit held back by a LOOPS write relies on the core holding its results
  `CPH_ASSERT(
      LoopCommitHeld,
      state_q == LoopCommit && !commit && commit_ok |=> $stable(state_wdata) && $stable
      ({core_carr_fcw, core_code_fcw, core_coh_valid, core_coh, core_sec_valid, core_sec_offset}))
  `CPH_ASSERT_KNOWN(LoopPostValidKnown, post_o.valid)
  `CPH_ASSERT_KNOWN(LoopTakeKnown, take_o)

  `CPH_COVER(LoopPostStale,
             state_q == LoopCommit && !abort_q && mode_q[chan_q] && gen_q != gen_i[chan_q])
  `CPH_COVER(LoopCommitWaits, state_q == LoopCommit && commit_ok && cfg_write)
  `CPH_COVER(LoopStartWaits, state_q == LoopStart && cfg_write)

endmodule
