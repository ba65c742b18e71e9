`include "cph_assert.svh"

module cph_aj_regs
  import cph_aj_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic         [ApbAddrWidth-1:0]                  paddr_i,
    input  logic                                             psel_i,
    input  logic                                             penable_i,
    input  logic                                             pwrite_i,
    input  logic         [            31:0]                  pwdata_i,
    input  logic         [             3:0]                  pstrb_i,
    input  logic         [             2:0]                  pprot_i,
    output logic         [            31:0]                  prdata_o,
    output logic                                             pready_o,
    output logic                                             pslverr_o,
    output logic                                             irq_o,
    input  logic                                             frame_i,
    input  index_t                                           frame_index_i,
    input  logic                                             overrun_i,
    output band_cfg_t    [    NumBands-1:0]                  cfg_o,
    output frame_ctrl_t                                      frame_ctrl_o,
    input  in_stats_t    [    NumBands-1:0]                  in_stats_i,
    input  blank_stats_t [    NumBands-1:0]                  blank_stats_i,
    input  logic         [    NumBands-1:0]                  continuous_i,
    input  notch_stats_t [    NumBands-1:0]                  notch_stats_i,
    input  notch_event_t                                     event_i,
    input  logic         [    NumBands-1:0][NumSections-1:0] engaged_i,
    input  quant_stats_t [    NumBands-1:0]                  quant_stats_i,
    input  logic         [    NumBands-1:0][  GainWidth-1:0] gain_i,
    input  index_t                                           out_count_i
);

  localparam logic [4:0] WindowReset = 5'd16;
  localparam int unsigned PositionWidth = int'(WindowMax);
  localparam int unsigned TimerWidth = $clog2(StatsLatchCycles);
  localparam logic [TimerWidth-1:0] TimerLatch = TimerWidth'(StatsLatchCycles - 1);
  localparam int unsigned CountWidth = 8;
  localparam logic [6:0] EventRowBase = 7'(RegEventBase >> 5);
  localparam logic [7:0] GlobalLast = RegStatsIndexHi[7:0];
  localparam logic [5:0] StatsLast = StatsZeroBase + 6'(8 * (NumSections - 1) + 4);

  typedef enum logic [2:0] {
    RegionNone,
    RegionGlobal,
    RegionBand,
    RegionStats,
    RegionEvent
  } region_e;

  typedef struct packed {
    region_e    region;
    section_t   index;
    logic [7:0] offset;
  } target_t;

  typedef struct packed {
    in_stats_t    in;
    blank_stats_t blank;
    notch_stats_t notch;
    quant_stats_t quant;
  } band_stats_t;

  typedef struct packed {
    logic                  engage;
    logic [CountWidth-1:0] count;
    zero_t                 z;
    index_t                index;
  } event_record_t;

  function automatic logic [31:0] extend_zero(logic signed [ZeroWidth-1:0] value);
    return 32'(value);
  endfunction

  // address decode
  function automatic target_t decode(logic [ApbAddrWidth-1:0] addr);
    target_t    target;
    logic [6:0] row;

    target.region = RegionNone;
    target.index  = '0;
    target.offset = {addr[7:2], 2'b00};
    row           = addr[11:5] - EventRowBase;

    if (addr[11:8] == RegId[11:8]) begin
      if (target.offset <= GlobalLast) begin
        target.region = RegionGlobal;
      end
    end else if (addr[11:8] == RegBandBase[11:8]) begin
      if ((32'(addr[7:6]) < NumBands) && (target.offset[5:0] <= BandState)) begin
        target.region = RegionBand;
        target.index  = section_t'(addr[7:6]);
        target.offset = {2'b00, target.offset[5:0]};
      end
    end else if (addr[11:8] == RegStatsBase[11:8]) begin
      if ((32'(addr[7:6]) < NumBands) && (target.offset[5:0] <= StatsLast)) begin
        target.region = RegionStats;
        target.index  = section_t'(addr[7:6]);
        target.offset = {2'b00, target.offset[5:0]};
      end
    end else if (addr >= RegEventBase) begin
      if ((32'(row) < NumNotches) && (target.offset[4:0] <= EventIndexHi)) begin
        target.region = RegionEvent;
        target.index  = section_t'(row);
        target.offset = {3'b000, target.offset[4:0]};
      end
    end
    return target;
  endfunction

  function automatic logic writable(region_e region, logic [7:0] offset);
    unique case (region)
      RegionGlobal: begin
        return (offset == RegStatus[7:0]) || (offset == RegIrqEnable[7:0]) ||
            (offset == RegCommit[7:0]) || (offset == RegStatsWindow[7:0]) ||
            (offset == RegBlankFracThreshold[7:0]);
      end
      RegionBand: return offset[5:0] != BandState;
      default: return 1'b0;
    endcase
  endfunction

  function automatic band_cfg_t write_band(band_cfg_t cfg, logic [5:0] offset, logic [31:0] data);
    band_cfg_t next;

    next = cfg;
    unique case (offset)
      BandCtrl:       next.ctrl = band_ctrl_t'(data[7:0]);
      BandDc:         next.dc_shift = data[4:0];
      BandBlankThreshold: begin
        next.factor          = data[7:0];
        next.fixed_threshold = data[19:8];
        next.floor_shift     = data[27:24];
      end
      BandBlankExtend: begin
        next.pre     = data[3:0];
        next.post    = data[15:8];
        next.max_run = data[31:16];
      end
      BandNotch: begin
        next.pole_shift    = data[3:0];
        next.mu_shift      = data[11:8];
        next.pow_shift     = data[15:12];
        next.engage_ratio  = data[23:16];
        next.release_ratio = data[31:24];
      end
      BandNotchDwell: next.min_dwell = data[15:0];
      BandGain:       next.gain = data[7:0];
      BandGainLoop: begin
        next.gain_window   = data[3:0];
        next.mag_threshold = data[6:4];
        next.target        = data[15:8];
      end
      default:        ;
    endcase
    return next;
  endfunction

  // apb phases
  // The response registers have no reset, so an access whose setup phase falls in reset captures
  // its response and completes in the first cycle after reset.
  logic    capture;
  logic    access_done;
  logic    write_done;
  target_t read_target;
  logic    read_error;

  assign pready_o = rst_ni;
  assign capture = psel_i && !(penable_i && pready_o);
  assign access_done = psel_i && penable_i && pready_o;
  assign read_target = decode(paddr_i);
  assign read_error = (read_target.region == RegionNone) || (pwrite_i && !writable(
      read_target.region, read_target.offset
  ));

  logic    [31:0] read_data;
  logic    [31:0] rdata_q;
  logic           pslverr_q;
  target_t        write_target_q;
  logic           write_ok_q;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      rdata_q        <= (pwrite_i || read_error) ? '0 : read_data;
      write_target_q <= read_target;
      write_ok_q     <= !read_error;
    end
    pslverr_q <= capture && read_error;
  end

  assign prdata_o   = rdata_q;
  assign pslverr_o  = pslverr_q && pready_o;
  assign write_done = access_done && pwrite_i && write_ok_q;

  logic global_write;
  logic band_write;

  assign global_write = write_done && (write_target_q.region == RegionGlobal);
  assign band_write   = write_done && (write_target_q.region == RegionBand);

  // global registers
  logic [NumStatus-1:0] status_q;
  logic [NumStatus-1:0] status_set;
  logic [NumStatus-1:0] status_clear;
  logic [NumStatus-1:0] irq_enable_q;
  logic [          4:0] window_q;
  logic [         31:0] blank_frac_threshold_q;
  logic [         31:0] out_index_hi_q;
  logic                 latch;
  logic                 blank_frac;

  always_comb begin
    blank_frac = 1'b0;
    for (int b = 0; b < NumBands; b++) begin
      blank_frac |= blank_stats_i[b].blanked > blank_frac_threshold_q;
    end

    status_set               = '0;
    status_set[StStatsReady] = latch;
    status_set[StEngage]     = event_i.valid && event_i.engage;
    status_set[StRelease]    = event_i.valid && !event_i.engage;
    status_set[StBlankFrac]  = latch && blank_frac;
    status_set[StOverrun]    = overrun_i;
    status_set[StContinuous] = |continuous_i;

    status_clear             = '0;
    if (global_write && (write_target_q.offset == RegStatus[7:0])) begin
      status_clear = pwdata_i[NumStatus-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q               <= '0;
      irq_enable_q           <= '0;
      window_q               <= WindowReset;
      blank_frac_threshold_q <= '1;
      out_index_hi_q         <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
      if (global_write) begin
        unique case (write_target_q.offset)
          RegIrqEnable[7:0]:          irq_enable_q <= pwdata_i[NumStatus-1:0];
          RegStatsWindow[7:0]:        window_q <= pwdata_i[4:0];
          RegBlankFracThreshold[7:0]: blank_frac_threshold_q <= pwdata_i;
          default:                    ;
        endcase
      end
      if (capture && !pwrite_i && (read_target.region == RegionGlobal) &&
          (read_target.offset == RegOutIndexLo[7:0])) begin
        out_index_hi_q <= out_count_i[63:32];
      end
    end
  end

  assign irq_o = |(status_q & irq_enable_q);

  // staging
  band_cfg_t [NumBands-1:0] staged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= {NumBands{BandCfgReset}};
    end else begin
      for (int b = 0; b < NumBands; b++) begin
        if (band_write && (32'(write_target_q.index) == b)) begin
          staged_q[b] <= write_band(staged_q[b], write_target_q.offset[5:0], pwdata_i);
        end
      end
    end
  end

  // commits and window restarts
  // A request written in cycle x sits one cycle in the _new register before it joins the pending
  // set, so the frame pulse in cycle a + 1 applies only what was written before cycle a.
  logic                commit_write;
  logic                window_write;
  logic [NumBands-1:0] commit_new_q;
  logic [NumBands-1:0] load_new_q;
  logic                restart_new_q;
  logic [NumBands-1:0] commit_pending_q;
  logic [NumBands-1:0] load_pending_q;
  logic                restart_pending_q;

  assign commit_write = global_write && (write_target_q.offset == RegCommit[7:0]);
  assign window_write = global_write && (write_target_q.offset == RegStatsWindow[7:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_new_q      <= '0;
      load_new_q        <= '0;
      restart_new_q     <= 1'b0;
      commit_pending_q  <= '0;
      load_pending_q    <= '0;
      restart_pending_q <= 1'b0;
    end else begin
      commit_new_q  <= commit_write ? pwdata_i[NumBands-1:0] : '0;
      load_new_q    <= (commit_write && pwdata_i[4]) ? pwdata_i[NumBands-1:0] : '0;
      restart_new_q <= window_write;
      if (frame_i) begin
        commit_pending_q  <= commit_new_q;
        load_pending_q    <= load_new_q;
        restart_pending_q <= restart_new_q;
      end else begin
        commit_pending_q  <= commit_pending_q | commit_new_q;
        load_pending_q    <= load_pending_q | load_new_q;
        restart_pending_q <= restart_pending_q || restart_new_q;
      end
    end
  end

  // frame control
  band_cfg_t   [     NumBands-1:0] cfg_q;
  frame_ctrl_t                     frame_ctrl_q;
  logic        [PositionWidth-1:0] position_q;
  logic        [PositionWidth-1:0] position;
  logic        [PositionWidth-1:0] last_position;
  logic        [              4:0] window_shift;
  logic                            window_last;

  assign window_shift  = restart_pending_q ? clamp_window(window_q) : frame_ctrl_q.window_shift;
  assign position      = restart_pending_q ? '0 : position_q;
  assign last_position = ~({PositionWidth{1'b1}} << window_shift);
  assign window_last   = position == last_position;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= {NumBands{BandCfgReset}};
      frame_ctrl_q <= '{window_shift: WindowReset, default: '0};
      position_q   <= '0;
    end else if (frame_i) begin
      for (int b = 0; b < NumBands; b++) begin
        if (commit_pending_q[b]) begin
          cfg_q[b] <= staged_q[b];
        end
      end
      frame_ctrl_q.commit         <= commit_pending_q;
      frame_ctrl_q.load_gain      <= load_pending_q;
      frame_ctrl_q.window_restart <= restart_pending_q;
      frame_ctrl_q.window_last    <= window_last;
      frame_ctrl_q.window_shift   <= window_shift;
      position_q                  <= window_last ? '0 : position + PositionWidth'(1);
    end
  end

  assign cfg_o        = cfg_q;
  assign frame_ctrl_o = frame_ctrl_q;

  // statistics latch
  logic        [TimerWidth-1:0] timer_q;
  index_t                       latch_index_q;
  logic        [          31:0] stats_seq_q;
  index_t                       stats_index_q;
  band_stats_t [  NumBands-1:0] stats_q;

  assign latch = timer_q == TimerLatch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q       <= '0;
      latch_index_q <= '0;
      stats_seq_q   <= '0;
      stats_index_q <= '0;
      stats_q       <= '0;
    end else begin
      if (frame_i && window_last) begin
        timer_q       <= TimerWidth'(1);
        latch_index_q <= frame_index_i;
      end else if (latch) begin
        timer_q <= '0;
      end else if (timer_q != '0) begin
        timer_q <= timer_q + TimerWidth'(1);
      end

      if (latch) begin
        stats_seq_q   <= stats_seq_q + 32'd1;
        stats_index_q <= latch_index_q;
        for (int b = 0; b < NumBands; b++) begin
          stats_q[b].in    <= in_stats_i[b];
          stats_q[b].blank <= blank_stats_i[b];
          stats_q[b].notch <= notch_stats_i[b];
          stats_q[b].quant <= quant_stats_i[b];
        end
      end
    end
  end

  // section events
  event_record_t [NumNotches-1:0] event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else if (event_i.valid) begin
      for (int s = 0; s < NumNotches; s++) begin
        if (32'(event_i.section) == s) begin
          event_q[s].engage <= event_i.engage;
          event_q[s].count  <= event_q[s].count + CountWidth'(1);
          event_q[s].z      <= event_i.z;
          event_q[s].index  <= event_i.index;
        end
      end
    end
  end

  // read data
  band_cfg_t                       read_cfg;
  band_stats_t                     read_stats;
  logic          [NumSections-1:0] read_engaged;
  logic          [  GainWidth-1:0] read_gain;
  event_record_t                   read_event;
  logic                            read_event_engaged;
  logic          [ NumNotches-1:0] engaged_all;
  logic          [ NumNotches-1:0] event_engaged_q;

  // The engaged bit of EVENT is delayed by one cycle, because the event record lands here one
  // cycle after the section's en. A read then never sees the new en with the old record.
  assign engaged_all = engaged_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_engaged_q <= '0;
    end else begin
      event_engaged_q <= engaged_all;
    end
  end

  always_comb begin
    read_cfg           = '0;
    read_stats         = '0;
    read_engaged       = '0;
    read_gain          = '0;
    read_event         = '0;
    read_event_engaged = 1'b0;
    for (int b = 0; b < NumBands; b++) begin
      if (32'(read_target.index) == b) begin
        read_cfg     = staged_q[b];
        read_stats   = stats_q[b];
        read_engaged = engaged_i[b];
        read_gain    = gain_i[b];
      end
    end
    for (int s = 0; s < NumNotches; s++) begin
      if (32'(read_target.index) == s) begin
        read_event         = event_q[s];
        read_event_engaged = event_engaged_q[s];
      end
    end
  end

  always_comb begin
    read_data = '0;
    unique case (read_target.region)
      RegionGlobal: begin
        unique case (read_target.offset)
          RegId[7:0]:                 read_data = {IdMagic, IdVersion, 8'(Latency)};
          RegStatus[7:0]:             read_data[NumStatus-1:0] = status_q;
          RegIrqEnable[7:0]:          read_data[NumStatus-1:0] = irq_enable_q;
          RegStatsWindow[7:0]:        read_data[4:0] = window_q;
          RegBlankFracThreshold[7:0]: read_data = blank_frac_threshold_q;
          RegOutIndexLo[7:0]:         read_data = out_count_i[31:0];
          RegOutIndexHi[7:0]:         read_data = out_index_hi_q;
          RegStatsSeq[7:0]:           read_data = stats_seq_q;
          RegStatsIndexLo[7:0]:       read_data = stats_index_q[31:0];
          RegStatsIndexHi[7:0]:       read_data = stats_index_q[63:32];
          default:                    ;
        endcase
      end

      RegionBand: begin
        unique case (read_target.offset[5:0])
          BandCtrl:       read_data[7:0] = read_cfg.ctrl;
          BandDc:         read_data[4:0] = read_cfg.dc_shift;
          BandBlankThreshold: begin
            read_data[7:0]   = read_cfg.factor;
            read_data[19:8]  = read_cfg.fixed_threshold;
            read_data[27:24] = read_cfg.floor_shift;
          end
          BandBlankExtend: begin
            read_data[3:0]   = read_cfg.pre;
            read_data[15:8]  = read_cfg.post;
            read_data[31:16] = read_cfg.max_run;
          end
          BandNotch: begin
            read_data[3:0]   = read_cfg.pole_shift;
            read_data[11:8]  = read_cfg.mu_shift;
            read_data[15:12] = read_cfg.pow_shift;
            read_data[23:16] = read_cfg.engage_ratio;
            read_data[31:24] = read_cfg.release_ratio;
          end
          BandNotchDwell: read_data[15:0] = read_cfg.min_dwell;
          BandGain:       read_data[7:0] = read_cfg.gain;
          BandGainLoop: begin
            read_data[3:0]  = read_cfg.gain_window;
            read_data[6:4]  = read_cfg.mag_threshold;
            read_data[15:8] = read_cfg.target;
          end
          BandState: begin
            read_data[NumSections-1:0] = read_engaged;
            read_data[15:8]            = read_gain;
          end
          default:        ;
        endcase
      end

      RegionStats: begin
        unique case (read_target.offset[5:0])
          StatsInPower:    read_data = read_stats.in.in_power;
          StatsClipped:    read_data = read_stats.in.clipped;
          StatsBlanked:    read_data = read_stats.blank.blanked;
          StatsPulses:     read_data = read_stats.blank.pulses;
          StatsNotchPower: read_data = read_stats.quant.notch_power;
          StatsOutPower:   read_data = read_stats.quant.out_power;
          StatsGainState: begin
            read_data[GainWidth-1:0] = read_stats.quant.gain;
            read_data[10:8]          = read_stats.notch.engaged;
          end
          default: begin
            for (int k = 0; k < NumSections; k++) begin
              if (read_target.offset[5:0] == StatsZeroBase + 6'(8 * k)) begin
                read_data = extend_zero(read_stats.notch.z[k].i);
              end
              if (read_target.offset[5:0] == StatsZeroBase + 6'(8 * k + 4)) begin
                read_data = extend_zero(read_stats.notch.z[k].q);
              end
            end
          end
        endcase
      end

      RegionEvent: begin
        unique case (read_target.offset[4:0])
          EventState: begin
            read_data[0]    = read_event_engaged;
            read_data[1]    = read_event.engage;
            read_data[15:8] = read_event.count;
          end
          EventZeroI:   read_data = extend_zero(read_event.z.i);
          EventZeroQ:   read_data = extend_zero(read_event.z.q);
          EventIndexLo: read_data = read_event.index[31:0];
          EventIndexHi: read_data = read_event.index[63:32];
          default:      ;
        endcase
      end

      default: ;
    endcase
  end

  logic unused;
  assign unused = ^{pstrb_i, pprot_i};

  // apb protocol
  `CPH_ASSUME(ApbEnableAfterSetup, psel_i && penable_i |-> $past(psel_i))
  `CPH_ASSUME(ApbStableRequest, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                                && $stable(pwdata_i))
  `CPH_ASSUME(ApbSetupFirst, psel_i && !$past(psel_i) |-> !penable_i)
  `CPH_ASSERT(ApbNoErrorIdle, !access_done |-> !pslverr_o)
  `CPH_ASSERT_KNOWN(ReadyKnown, pready_o)
  `CPH_ASSERT_KNOWN(ErrorKnown, pslverr_o)
  `CPH_ASSERT_KNOWN(IrqKnown, irq_o)

  // frames, commits and the latch
  logic [CyclesPerSample-2:0] frame_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_history_q <= '0;
    end else begin
      frame_history_q <= {frame_history_q[CyclesPerSample-3:0], frame_i};
    end
  end

  `CPH_ASSERT(FrameSpacing, frame_i |-> frame_history_q == '0)
  `CPH_ASSERT(ActiveOnlyAtFrame, !$past(frame_i) |-> $stable(cfg_q) && $stable(frame_ctrl_q))
  `CPH_ASSERT(LatchFree, frame_i && window_last |-> timer_q == '0)
  `CPH_ASSERT(WindowShiftRange,
              frame_ctrl_q.window_shift >= WindowMin && frame_ctrl_q.window_shift <= WindowMax)
  `CPH_ASSERT(LoadWithCommit, (load_pending_q & ~commit_pending_q) == '0)
  `CPH_ASSERT(EventInRange, event_i.valid |-> 32'(event_i.section) < NumNotches)
  `CPH_ASSERT(StatusSetSticks, |(status_set & status_clear) |=> (status_q & $past
                               (status_set & status_clear)) == $past(status_set & status_clear))

  `CPH_COVER(CommitAtStrobe, frame_i && $past(commit_write))
  `CPH_COVER(CommitAtFrame, commit_write && frame_i)
  `CPH_COVER(RestartWhileLatching, window_write && timer_q != '0)
  `CPH_COVER(ClearMeetsSet, |(status_set & status_clear))

endmodule
