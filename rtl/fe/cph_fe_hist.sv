`include "cph_assert.svh"

module cph_fe_hist
  import cph_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  sample_t [        NumBands-1:0] sample_i,
    input  logic    [                31:0] window_i,
    input  logic    [                 1:0] band_i,
    input  logic                           q_i,
    input  logic    [$clog2(HistBins)-1:0] bin_i,
    output logic    [                31:0] count_o,
    output logic                           ready_o,
    output logic    [                31:0] windows_o
);

  localparam int unsigned NumHists = 2 * NumBands;
  localparam int unsigned BinWidth = $clog2(HistBins);
  localparam int unsigned CountWidth = 32;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BinWidth-1:0] bin_t;
  typedef count_t [HistBins-1:0] hist_t;

  // window control
  count_t remaining_q;
  count_t left;
  logic   last;
  logic   step_q;
  logic   end_q;
  logic   clear_q;

  assign left = (remaining_q == '0) ? window_i : remaining_q;
  assign last = (left == count_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      step_q      <= 1'b0;
      end_q       <= 1'b0;
      clear_q     <= 1'b0;
    end else begin
      step_q  <= valid_i && (window_i != '0);
      end_q   <= valid_i && (window_i != '0) && last;
      clear_q <= (window_i == '0);
      if (window_i == '0) begin
        remaining_q <= '0;
      end else if (valid_i) begin
        remaining_q <= last ? '0 : left - count_t'(1);
      end
    end
  end

  // bin lookup
  hist_t  [NumHists-1:0] live_q;
  hist_t  [NumHists-1:0] live_d;
  hist_t  [NumHists-1:0] bank_q;
  count_t [NumHists-1:0] hit_q;
  bin_t   [NumHists-1:0] bin_q;
  bin_t   [NumHists-1:0] bin_now;

  always_comb begin
    for (int band = 0; band < NumBands; band++) begin
      bin_now[2*band]   = bin_t'(sample_i[band].i);
      bin_now[2*band+1] = bin_t'(sample_i[band].q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
      bin_q <= '0;
    end else if (valid_i) begin
      for (int h = 0; h < NumHists; h++) begin
        hit_q[h] <= live_q[h][bin_now[h]];
        bin_q[h] <= bin_now[h];
      end
    end
  end

  // count and window end
  always_comb begin
    live_d = live_q;
    if (step_q) begin
      for (int h = 0; h < NumHists; h++) begin
        live_d[h][bin_q[h]] = hit_q[h] + count_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (clear_q || end_q) begin
      live_q <= '0;
    end else begin
      live_q <= live_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (end_q) begin
      bank_q <= live_d;
    end
  end

  // readout
  logic   ready_q;
  count_t windows_q;
  count_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      windows_q <= '0;
      count_q   <= '0;
    end else begin
      ready_q <= end_q;
      if (end_q) begin
        windows_q <= windows_q + count_t'(1);
      end
      if (band_i < 2'(NumBands)) begin
        count_q <= bank_q[{band_i, q_i}][bin_i];
      end else begin
        count_q <= '0;
      end
    end
  end

  assign count_o   = count_q;
  assign ready_o   = ready_q;
  assign windows_o = windows_q;

  // assertions
  `CPH_ASSERT(EndImpliesStep, end_q |-> step_q)
  `CPH_ASSERT(SampleSpacing, step_q |-> !valid_i)
  `CPH_ASSERT(ReadyPulse, ready_q |=> !ready_q)
  `CPH_ASSERT(OffIsIdle, clear_q |-> !step_q)

  `CPH_COVER(WindowEnd, end_q)

endmodule
