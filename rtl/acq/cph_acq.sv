`include "cph_assert.svh"

module cph_acq #(
    parameter int unsigned AcqCorrelators = 256
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cph_pkg::sample_bus_t        bus_i,
    input  logic                        start_i,
    input  logic                        abort_i,
    input  cph_pkg::reg_req_t           reg_i,
    output logic                 [31:0] reg_rdata_o,
    output logic                        busy_o,
    output logic                        snapshot_valid_o,
    output logic                        done_o,
    output logic                        rec_valid_o,
    output cph_pkg::rec_meta_t          rec_meta_o,
    input  cph_pkg::beat_rd_t           rec_rd_i,
    output logic                 [63:0] rec_beat_o,
    input  logic                        rec_ready_i
);

  import cph_pkg::*;

  localparam int unsigned CodeBins = 4000;
  localparam int unsigned SamplesPerMs = 4000;
  localparam int unsigned SnapWords = 4000;
  localparam int unsigned AddrWidth = 12;
  localparam int unsigned SampleWidth = 14;
  localparam int unsigned BinWidth = 12;
  localparam int unsigned AccWidth = 20;
  localparam int unsigned XWidth = 6;
  localparam int unsigned CellWidth = 32;
  localparam int unsigned MagShift = 6;
  localparam int unsigned Exclusion = 4;
  localparam int unsigned Passes = (CodeBins + AcqCorrelators - 1) / AcqCorrelators;
  localparam int unsigned PassWidth = (Passes > 1) ? $clog2(Passes) : 1;
  localparam int unsigned IndexWidth = $clog2(AcqCorrelators);
  localparam int unsigned DoppWidth = 7;

  typedef enum logic [2:0] {
    AcqIdle,
    AcqCapture,
    AcqSearch,
    AcqFinish,
    AcqAbort
  } acq_state_e;
  typedef struct packed {
    logic first;
    logic last;
    logic pass_first;
    logic interval_first;
    logic interval_last;
  } tag_t;
  typedef struct packed {
    logic [PassWidth-1:0] pass;
    logic [DoppWidth-1:0] dopp;
    logic [31:0] fcw;
  } pass_ctx_t;

  // sin/cos by phase sector
  function automatic logic signed [2:0] cos_of(logic [2:0] sector);
    logic signed [2:0] table_cos[8];
    table_cos = '{3'sd2, 3'sd1, -3'sd1, -3'sd2, -3'sd2, -3'sd1, 3'sd1, 3'sd2};
    return table_cos[sector];
  endfunction
  function automatic logic signed [2:0] sin_of(logic [2:0] sector);
    logic signed [2:0] table_sin[8];
    table_sin = '{3'sd1, 3'sd2, 3'sd2, 3'sd1, -3'sd1, -3'sd2, -3'sd2, -3'sd1};
    return table_sin[sector];
  endfunction

  acq_state_e state_q;
  band_e band_q;
  logic [3:0] shift_q;
  logic [9:0] g2_init_q;
  logic [31:0] dopp_step_q;
  sample_t cap_sample;
  logic unused_tic;
  logic [SampleWidth-1:0] coh_last_q;
  logic [1:0] interval_last_q;
  logic [DoppWidth-1:0] dopp_last_q;
  logic snapshot_valid_q;
  rx_time_t capture_start_q;
  logic [31:0] search_cycles_q;
  logic counting_q;
  logic done_q;
  logic flush;
  logic start;

  // issue counters
  logic [SampleWidth-1:0] sample_q;
  logic [SampleWidth-1:0] coh_count_q;
  logic [1:0] interval_q;
  logic [PassWidth-1:0] pass_q;
  logic [DoppWidth-1:0] dopp_q;
  logic [31:0] fcw_q;
  logic [31:0] phase_q;
  logic issue;
  logic pass_open;
  logic pass_last;
  tag_t issue_tag;

  // sample pipeline
  logic b_valid_q;
  logic b_fresh_q;
  logic [1:0] b_lane_q;
  logic [2:0] b_sector_q;
  tag_t b_tag_q;
  logic [31:0] word_q;
  logic [31:0] word;
  logic c_valid_q;
  sample_t c_sample_q;
  logic [2:0] c_sector_q;
  tag_t c_tag_q;
  logic d_valid_q;
  logic signed [XWidth-1:0] d_x_i_q;
  logic signed [XWidth-1:0] d_x_q_q;
  tag_t d_tag_q;
  logic signed [XWidth-1:0] wipe_i;
  logic signed [XWidth-1:0] wipe_q;
  pass_ctx_t issue_ctx;
  pass_ctx_t cells_ctx_q;

  // snapshot memory
  logic cap_start;
  logic cap_we;
  logic [AddrWidth-1:0] cap_addr;
  logic [31:0] cap_wdata;
  logic cap_first;
  logic cap_done;
  logic [31:0] snap_rdata;

  // correlators and drain
  logic fill;
  logic fill_chip;
  logic replica_ready;
  logic replica_chip;
  logic dump_q;
  logic dump_first_q;
  logic dump_last_q;
  pass_ctx_t drain_ctx_q;
  logic drain_first_q;
  logic drain_last_q;
  logic drain_active_q;
  logic drain_odd_q;
  logic [IndexWidth-1:0] drain_index_q;
  logic drain_tick;
  logic signed [AccWidth-1:0] bank_i;
  logic signed [AccWidth-1:0] bank_q;

  logic mag_valid;
  logic mag_first;
  logic mag_last;
  logic [IndexWidth-1:0] mag_index;
  logic [CellWidth-1:0] mag;
  logic nc_valid;
  logic [IndexWidth-1:0] nc_index;
  logic [CellWidth-1:0] nc_value;
  logic [BinWidth:0] nc_bin;

  // tracker and record
  logic trk_valid_q;
  logic trk_start_q;
  logic trk_final_q;
  logic [BinWidth-1:0] trk_bin_q;
  logic [CellWidth-1:0] trk_value_q;
  logic trk_busy;
  logic trk_result;
  logic [BinWidth-1:0] peak_bin;
  logic [BinWidth-1:0] second_bin;
  logic [CellWidth-1:0] peak;
  logic [CellWidth-1:0] second;
  logic [CellWidth-1:0] mean;
  logic [DoppWidth-1:0] rec_dopp_q;
  logic [31:0] rec_fcw_q;
  logic rec_valid_q;
  record_t rec_q;
  rec_hdr_t rec_hdr;
  logic rec_take;
  logic record_busy;

  acq_cfg_t cfg;
  logic [1:0] coh_eff;
  logic [2:0] intervals;
  logic [2:0] intervals_max;

  // clamp settings the host should have rejected
  assign coh_eff = (cfg.coh == 2'd3) ? 2'd2 : cfg.coh;
  assign intervals_max = 3'd4 >> coh_eff;
  assign intervals = (cfg.ncoh == '0) ? 3'd1 :
                     (cfg.ncoh > intervals_max) ? intervals_max : cfg.ncoh;

  assign start = state_q == AcqIdle && start_i && (cfg.capture || snapshot_valid_q);
  assign flush = state_q != AcqIdle && state_q != AcqAbort && abort_i;
  assign cap_start = start && cfg.capture;
  assign rec_take = rec_valid_q && rec_ready_i;
  assign record_busy = rec_valid_q || trk_busy;

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AcqIdle;
      band_q <= BandL1;
      shift_q <= '0;
      g2_init_q <= '0;
      dopp_step_q <= '0;
      coh_last_q <= '0;
      interval_last_q <= '0;
      dopp_last_q <= '0;
      snapshot_valid_q <= 1'b0;
      capture_start_q <= '0;
      search_cycles_q <= '0;
      counting_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;

      // Search time runs from the first sample of the first pass to the acceptance of the last
      // record, which is its first beat read, or its ready when the ring drops it.
      if (issue) begin
        counting_q <= 1'b1;
      end
      if (state_q == AcqFinish && rec_valid_q && rec_q[0][10+AcqFlagLast] &&
          (rec_rd_i.valid || rec_ready_i)) begin
        counting_q <= 1'b0;
      end
      if ((state_q == AcqSearch || state_q == AcqFinish) && (issue || counting_q)) begin
        search_cycles_q <= search_cycles_q + 1'b1;
      end
      if (cap_first) begin
        capture_start_q <= bus_i.rx_time;
      end

      unique case (state_q)
        AcqIdle: begin
          if (start) begin
            band_q <= cfg.band;
            shift_q <= cfg.shift;
            g2_init_q <= cfg.g2_init;
            dopp_step_q <= cfg.dopp_step;
            coh_last_q <= SampleWidth'((SamplesPerMs << coh_eff) - 1);
            interval_last_q <= 2'(intervals - 3'd1);
            dopp_last_q <= (cfg.dopp_count == '0) ? '0 : cfg.dopp_count - 1'b1;
            search_cycles_q <= '0;
            counting_q <= 1'b0;
            if (cfg.capture) begin
              state_q <= AcqCapture;
              snapshot_valid_q <= 1'b0;
            end else begin
              state_q <= AcqSearch;
            end
          end
        end
        AcqCapture: begin
          if (cap_done) begin
            state_q <= AcqSearch;
            snapshot_valid_q <= 1'b1;
          end
        end
        AcqSearch: begin
          if (issue && pass_last && pass_q == PassWidth'(Passes - 1) && dopp_q == dopp_last_q) begin
            state_q <= AcqFinish;
          end
        end
        AcqFinish: begin
          if (rec_take && rec_q[0][10+AcqFlagLast]) begin
            state_q <= AcqIdle;
            done_q  <= 1'b1;
          end
        end
        AcqAbort: begin
          if (!rec_valid_q || rec_ready_i) begin
            state_q <= AcqIdle;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= AcqIdle;
      endcase

      if (flush) begin
        state_q <= AcqAbort;
      end
    end
  end

  // pass issue, one snapshot sample per cycle
  // the last pass of a Doppler bin waits for the record slot, so its
  // result never finds the previous record still waiting
  assign pass_open = sample_q != '0 || (replica_ready &&
      !(pass_q == PassWidth'(Passes - 1) && record_busy));
  assign issue = state_q == AcqSearch && pass_open;
  assign pass_last = coh_count_q == coh_last_q && interval_q == interval_last_q;
  assign issue_tag = '{
          first: coh_count_q == '0,
          last: coh_count_q == coh_last_q,
          pass_first: sample_q == '0,
          interval_first: interval_q == '0,
          interval_last: interval_q == interval_last_q
      };
  assign issue_ctx = '{pass: pass_q, dopp: dopp_q, fcw: fcw_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      coh_count_q <= '0;
      interval_q <= '0;
      pass_q <= '0;
      dopp_q <= '0;
      fcw_q <= '0;
      phase_q <= '0;
    end else if (start) begin
      sample_q <= '0;
      coh_count_q <= '0;
      interval_q <= '0;
      pass_q <= '0;
      dopp_q <= '0;
      fcw_q <= cfg.dopp_start;
      phase_q <= '0;
    end else if (issue) begin
      if (pass_last) begin
        sample_q <= '0;
        coh_count_q <= '0;
        interval_q <= '0;
        phase_q <= '0;
        if (pass_q == PassWidth'(Passes - 1)) begin
          pass_q <= '0;
          dopp_q <= dopp_q + 1'b1;
          fcw_q  <= fcw_q + dopp_step_q;
        end else begin
          pass_q <= pass_q + 1'b1;
        end
      end else begin
        sample_q <= sample_q + 1'b1;
        phase_q  <= phase_q + fcw_q;
        if (issue_tag.last) begin
          coh_count_q <= '0;
          interval_q  <= interval_q + 1'b1;
        end else begin
          coh_count_q <= coh_count_q + 1'b1;
        end
      end
    end
  end

  assign unused_tic = bus_i.tic;

  // capture and snapshot, band 3 is read as L1
  assign cap_sample = (band_q == BandL2) ? bus_i.sample[BandL2] :
                      (band_q == BandL5) ? bus_i.sample[BandL5] : bus_i.sample[BandL1];

  cph_acq_capture #(
      .SnapWords(SnapWords),
      .AddrWidth(AddrWidth)
  ) u_capture (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i (bus_i.valid),
      .sample_i(cap_sample),
      .start_i(cap_start),
      .flush_i(flush),
      .shift_i(shift_q),
      .we_o   (cap_we),
      .addr_o (cap_addr),
      .wdata_o(cap_wdata),
      .first_o(cap_first),
      .done_o (cap_done)
  );

  cph_acq_snapshot #(
      .AddrWidth(AddrWidth)
  ) u_snapshot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (cap_we),
      .waddr_i(cap_addr),
      .wdata_i(cap_wdata),
      .re_i   (issue && sample_q[1:0] == 2'd0),
      .raddr_i(AddrWidth'(sample_q >> 2)),
      .rdata_o(snap_rdata)
  );

  // unpack and wipe
  assign word = b_fresh_q ? snap_rdata : word_q;

  always_comb begin
    logic signed [XWidth-1:0] cosine;
    logic signed [XWidth-1:0] sine;
    logic signed [XWidth-1:0] in_i;
    logic signed [XWidth-1:0] in_q;
    cosine = XWidth'(cos_of(c_sector_q));
    sine   = XWidth'(sin_of(c_sector_q));
    in_i   = XWidth'(c_sample_q.i);
    in_q   = XWidth'(c_sample_q.q);
    wipe_i = in_i * cosine + in_q * sine;
    wipe_q = in_q * cosine - in_i * sine;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      dump_q <= 1'b0;
    end else begin
      b_valid_q <= issue && !flush;
      c_valid_q <= b_valid_q && !flush;
      d_valid_q <= c_valid_q && !flush;
      dump_q <= d_valid_q && d_tag_q.last && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    b_fresh_q <= sample_q[1:0] == 2'd0;
    b_lane_q <= sample_q[1:0];
    b_sector_q <= phase_q[31:29];
    b_tag_q <= issue_tag;
    if (b_valid_q) begin
      word_q <= word;
    end

    c_sample_q <= word[8*b_lane_q+:8];
    c_sector_q <= b_sector_q;
    c_tag_q <= b_tag_q;

    d_x_i_q <= wipe_i;
    d_x_q_q <= wipe_q;
    d_tag_q <= c_tag_q;

    if (d_valid_q && d_tag_q.pass_first) begin
      cells_ctx_q <= issue_ctx;
    end
    dump_first_q <= d_tag_q.interval_first;
    dump_last_q  <= d_tag_q.interval_last;
  end

  // correlators
  cph_acq_replica #(
      .Correlators(AcqCorrelators)
  ) u_replica (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_i     (start),
      .flush_i    (flush),
      .g2_init_i  (start ? cfg.g2_init : g2_init_q),
      .fill_o     (fill),
      .fill_chip_o(fill_chip),
      .ready_o    (replica_ready),
      .consume_i  (d_valid_q && d_tag_q.pass_first),
      .step_i     (d_valid_q),
      .chip_o     (replica_chip)
  );

  cph_acq_bank #(
      .Correlators(AcqCorrelators),
      .AccWidth   (AccWidth),
      .XWidth     (XWidth)
  ) u_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (d_valid_q),
      .first_i    (d_tag_q.first),
      .load_i     (d_valid_q && d_tag_q.pass_first),
      .x_i_i      (d_x_i_q),
      .x_q_i      (d_x_q_q),
      .chip_i     (replica_chip),
      .fill_i     (fill),
      .fill_chip_i(fill_chip),
      .dump_i     (dump_q),
      .shift_i    (drain_tick),
      .out_i_o    (bank_i),
      .out_q_o    (bank_q)
  );

  // drain the dump bank every other cycle
  assign drain_tick = drain_active_q && !drain_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q <= 1'b0;
      drain_odd_q <= 1'b0;
      drain_index_q <= '0;
    end else begin
      if (drain_active_q) begin
        drain_odd_q <= !drain_odd_q;
      end
      if (drain_tick) begin
        drain_index_q <= drain_index_q + 1'b1;
        if (drain_index_q == IndexWidth'(AcqCorrelators - 1)) begin
          drain_active_q <= 1'b0;
        end
      end
      if (dump_q) begin
        drain_active_q <= 1'b1;
        drain_odd_q <= 1'b0;
        drain_index_q <= '0;
      end
      if (flush) begin
        drain_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_q) begin
      drain_ctx_q   <= cells_ctx_q;
      drain_first_q <= dump_first_q;
      drain_last_q  <= dump_last_q;
    end
  end

  cph_acq_mag #(
      .AccWidth  (AccWidth),
      .IndexWidth(IndexWidth),
      .MagShift  (MagShift),
      .CellWidth (CellWidth)
  ) u_mag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .valid_i(drain_tick),
      .index_i(drain_index_q),
      .first_i(drain_first_q),
      .last_i (drain_last_q),
      .in_i_i (bank_i),
      .in_q_i (bank_q),
      .valid_o(mag_valid),
      .index_o(mag_index),
      .first_o(mag_first),
      .last_o (mag_last),
      .mag_o  (mag)
  );

  cph_acq_noncoh #(
      .Correlators(AcqCorrelators),
      .CellWidth  (CellWidth)
  ) u_noncoh (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .valid_i(mag_valid),
      .index_i(mag_index),
      .first_i(mag_first),
      .last_i (mag_last),
      .mag_i  (mag),
      .valid_o(nc_valid),
      .index_o(nc_index),
      .value_o(nc_value)
  );

  // peak tracking over the 4000 code bins
  assign nc_bin = (BinWidth + 1)'(drain_ctx_q.pass) * (BinWidth + 1)'(AcqCorrelators) +
      (BinWidth + 1)'(nc_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q <= 1'b0;
    end else begin
      trk_valid_q <= nc_valid && nc_bin < (BinWidth + 1)'(CodeBins) && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    trk_bin_q   <= BinWidth'(nc_bin);
    trk_value_q <= nc_value;
    trk_start_q <= nc_bin == '0;
    trk_final_q <= nc_bin == (BinWidth + 1)'(CodeBins - 1);
    if (trk_valid_q && trk_final_q) begin
      rec_dopp_q <= drain_ctx_q.dopp;
      rec_fcw_q  <= drain_ctx_q.fcw;
    end
  end

  cph_acq_tracker #(
      .CellWidth(CellWidth),
      .BinWidth (BinWidth),
      .CodeBins (CodeBins),
      .Exclusion(Exclusion)
  ) u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .valid_i       (trk_valid_q),
      .bin_i         (trk_bin_q),
      .value_i       (trk_value_q),
      .start_i       (trk_start_q),
      .final_i       (trk_valid_q && trk_final_q),
      .busy_o        (trk_busy),
      .result_valid_o(trk_result),
      .peak_bin_o    (peak_bin),
      .peak_o        (peak),
      .second_bin_o  (second_bin),
      .second_o      (second),
      .mean_o        (mean)
  );

  // acquisition record
  assign rec_hdr = '{
          word: {8'd0, 8'(dopp_last_q) + 8'd1, 9'd0, rec_dopp_q},
          seq: '0,
          flags: 6'(rec_dopp_q == dopp_last_q) << AcqFlagLast,
          chan: '0,
          rtype: RecAcq
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_q <= '0;
    end else begin
      if (rec_take) begin
        rec_valid_q <= 1'b0;
      end
      if (trk_result && !flush) begin
        rec_valid_q <= 1'b1;
        rec_q[0] <= rec_hdr;
        rec_q[1] <= capture_start_q;
        rec_q[2] <= {16'd0, 4'd0, peak_bin, peak};
        rec_q[3] <= {16'd0, 4'd0, second_bin, second};
        rec_q[4] <= {rec_fcw_q, mean};
        rec_q[5] <= {54'd0, g2_init_q};
        rec_q[6] <= '0;
        rec_q[7] <= '0;
      end
    end
  end

  // A beat is taken from the record in the cycle of its read, because the next record can replace
  // this one at the edge that ends a read in the cycle of ready.
  logic [RecReadLatency-1:0][63:0] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      if (rec_rd_i.valid) begin
        beat_q[0] <= rec_q[rec_rd_i.beat];
      end
      for (int k = 1; k < RecReadLatency; k++) begin
        beat_q[k] <= beat_q[k-1];
      end
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_meta_o = '{first: 1'b1, last: 1'b1, count: 8'd1};
  assign rec_beat_o = beat_q[RecReadLatency-1];
  assign done_o = done_q;
  assign busy_o = state_q != AcqIdle;
  assign snapshot_valid_o = snapshot_valid_q;

  // registers
  acq_status_t status;

  assign status = '{
          busy: state_q != AcqIdle,
          capturing: state_q == AcqCapture,
          snapshot_valid: snapshot_valid_q,
          capture_start: capture_start_q,
          search_cycles: search_cycles_q
      };

  cph_acq_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_i      (reg_i),
      .reg_rdata_o(reg_rdata_o),
      .cfg_o      (cfg),
      .status_i   (status)
  );

  `CPH_ASSERT(RecordStable, rec_valid_q && !rec_ready_i |=> rec_valid_q && $stable(rec_q))
  `CPH_ASSERT(ReadOnlyValid, rec_rd_i.valid |-> rec_valid_q)
  `CPH_ASSERT(RecordSlotFree, trk_result |-> !rec_valid_q || rec_ready_i)
  `CPH_ASSERT(DrainBeforeDump, dump_q |-> !drain_active_q)
  `CPH_ASSERT(IssueOnlySearching, issue |-> state_q == AcqSearch)
  `CPH_ASSERT(CaptureOnlyCapturing, cap_we |-> state_q == AcqCapture)
  `CPH_ASSERT(NoRecordWhenIdle, state_q == AcqIdle |-> !rec_valid_q)
  `CPH_ASSERT_KNOWN(RecordValidKnown, rec_valid_o)
  `CPH_ASSERT_KNOWN(DoneKnown, done_o)

  `CPH_COVER(AbortInCapture, flush && state_q == AcqCapture)
  `CPH_COVER(AbortInSearch, flush && state_q != AcqCapture)

endmodule
