module tb_acq #(
    parameter int unsigned AcqCorrelators = 256,
    parameter int unsigned Depth = 262144
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         load_i,
    input  logic         play_i,
    input  logic         start_i,
    input  logic         abort_i,
    input  logic [ 92:0] cfg_i,
    output logic [ 98:0] status_o,
    output logic         done_o,
    output logic         rec_valid_o,
    input  logic         rec_ready_i,
    output logic [521:0] rec_o,
    output logic [ 63:0] rx_time_o,
    input  logic         trk_valid_i,
    input  logic [ 11:0] trk_bin_i,
    input  logic [ 31:0] trk_value_i,
    input  logic         trk_start_i,
    input  logic         trk_final_i,
    output logic         trk_busy_o,
    output logic         trk_result_o,
    output logic [ 11:0] trk_peak_bin_o,
    output logic [ 31:0] trk_peak_o,
    output logic [ 11:0] trk_second_bin_o,
    output logic [ 31:0] trk_second_o,
    output logic [ 31:0] trk_mean_o
);

  import cph_pkg::*;

  logic [23:0] samples[Depth];
  string sample_file;
  sample_bus_t bus_q;
  logic [3:0] gap_q;
  rx_time_t count_q;
  logic armed = 1'b0;
  logic rst_n;

  // keep the design in reset through the time-zero evaluation of random state
  always @(negedge clk_i) armed <= 1'b1;
  assign rst_n = rst_ni && armed;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      if (!$value$plusargs("samples=%s", sample_file)) begin
        $fatal(1, "no +samples file given");
      end
      $readmemh(sample_file, samples);
    end
  end

  // one sample every nine cycles, valid in the cycle after the strobe
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      bus_q   <= '0;
      gap_q   <= '0;
      count_q <= '0;
    end else begin
      bus_q.valid <= 1'b0;
      if (play_i) begin
        gap_q <= (gap_q == 4'd8) ? '0 : gap_q + 1'b1;
        if (gap_q == 4'd8) begin
          bus_q.valid <= 1'b1;
          bus_q.rx_time <= count_q;
          bus_q.sample <= samples[count_q[$clog2(Depth)-1:0]];
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  assign rx_time_o = count_q;

  logic             acq_valid;
  rec_meta_t        acq_meta;
  beat_rd_t         acq_rd;
  logic      [63:0] acq_beat;

  cph_acq #(
      .AcqCorrelators(AcqCorrelators)
  ) u_acq (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .bus_i      (bus_q),
      .start_i    (start_i),
      .abort_i    (abort_i),
      .reg_i      ('0),
      .reg_rdata_o(),
      .busy_o     (),
      .snapshot_valid_o(),
      .done_o     (done_o),
      .rec_valid_o(acq_valid),
      .rec_meta_o (acq_meta),
      .rec_rd_i   (acq_rd),
      .rec_beat_o (acq_beat),
      .rec_ready_i(rec_ready_i)
  );

  // The search settings go straight in with the start pulse, and the status is read as a whole,
  // in place of the registers that the host writes and reads.
  // The force is repeated on every change because a continuous force does not follow inputs that
  // the simulator interface drives.
  always @(cfg_i) begin
    force u_acq.cfg = acq_cfg_t'(cfg_i);
  end

  assign status_o = u_acq.status;

  // Host-side reader. While a record waits, one beat is read every cycle in a scrambled order, so
  // every beat is read more than once and some in the cycle of ready. A returning beat must match
  // the first copy of that beat of the record it was read for. The record goes to the test once all
  // eight beats are in.
  logic    [     BeatWidth-1:0] order_q;
  logic                         gen_q;
  logic    [      RecBeats-1:0] have_q;
  record_t                      record_q;
  record_t                      taken_q;
  logic    [RecReadLatency-1:0] back_valid_q;
  beat_t   [RecReadLatency-1:0] back_beat_q;
  logic    [RecReadLatency-1:0] back_gen_q;
  logic                         back_valid;
  beat_t                        back_beat;
  logic                         take;

  assign acq_rd.valid = acq_valid;
  assign acq_rd.beat  = beat_t'(order_q * 3'd5 + 3'd2);
  assign back_valid   = back_valid_q[RecReadLatency-1];
  assign back_beat    = back_beat_q[RecReadLatency-1];
  assign take         = acq_valid && rec_ready_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      order_q      <= '0;
      gen_q        <= 1'b0;
      have_q       <= '0;
      back_valid_q <= '0;
      back_beat_q  <= '0;
      back_gen_q   <= '0;
    end else begin
      order_q      <= order_q + 1'b1;
      back_valid_q <= {back_valid_q[RecReadLatency-2:0], acq_rd.valid};
      back_beat_q  <= {back_beat_q[RecReadLatency-2:0], acq_rd.beat};
      back_gen_q   <= {back_gen_q[RecReadLatency-2:0], gen_q};
      if (back_valid && back_gen_q[RecReadLatency-1] == gen_q) begin
        if (!have_q[back_beat]) begin
          record_q[back_beat] <= acq_beat;
        end else if (record_q[back_beat] != acq_beat) begin
          $error("record beat %0d read again differs", back_beat);
        end
        have_q[back_beat] <= 1'b1;
      end else if (back_valid && taken_q[back_beat] != acq_beat) begin
        $error("beat %0d read with ready differs from the record taken", back_beat);
      end
      if (take) begin
        gen_q   <= !gen_q;
        have_q  <= '0;
        taken_q <= record_q;
      end
    end
  end

  assign rec_valid_o = acq_valid && (have_q == '1);
  assign rec_o       = {acq_meta, record_q};

  cph_acq_tracker u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .flush_i       (1'b0),
      .valid_i       (trk_valid_i),
      .bin_i         (trk_bin_i),
      .value_i       (trk_value_i),
      .start_i       (trk_start_i),
      .final_i       (trk_final_i),
      .busy_o        (trk_busy_o),
      .result_valid_o(trk_result_o),
      .peak_bin_o    (trk_peak_bin_o),
      .peak_o        (trk_peak_o),
      .second_bin_o  (trk_second_bin_o),
      .second_o      (trk_second_o),
      .mean_o        (trk_mean_o)
  );

endmodule
