`include "cph_assert.svh"

module cph_acq_tracker #(
    parameter int unsigned CellWidth = 32,
    parameter int unsigned BinWidth  = 12,
    parameter int unsigned CodeBins  = 4000,
    parameter int unsigned Exclusion = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  logic                 valid_i,
    input  logic [ BinWidth-1:0] bin_i,
    input  logic [CellWidth-1:0] value_i,
    input  logic                 start_i,
    input  logic                 final_i,
    output logic                 busy_o,
    output logic                 result_valid_o,
    output logic [ BinWidth-1:0] peak_bin_o,
    output logic [CellWidth-1:0] peak_o,
    output logic [ BinWidth-1:0] second_bin_o,
    output logic [CellWidth-1:0] second_o,
    output logic [CellWidth-1:0] mean_o
);

  // the exclusion window hides at most 2*Exclusion+1 cells, so the best
  // cell outside it is always among the top 2*Exclusion+2
  localparam int unsigned Depth = 2 * Exclusion + 2;
  localparam int unsigned SumWidth = CellWidth + $clog2(CodeBins);
  localparam int unsigned DiffWidth = BinWidth + 1;
  localparam int unsigned RemWidth = $clog2(CodeBins) + 1;
  localparam int unsigned StepWidth = $clog2(SumWidth + 1);

  typedef struct packed {
    logic [BinWidth-1:0]  bin;
    logic [CellWidth-1:0] value;
  } entry_t;

  typedef enum logic [1:0] {
    TrackCollect,
    TrackFar,
    TrackSelect,
    TrackDivide
  } track_state_e;

  track_state_e state_d;
  track_state_e state_q;
  entry_t [Depth-1:0] entry_d;
  entry_t [Depth-1:0] entry_q;
  logic [Depth-1:0] used_d;
  logic [Depth-1:0] used_q;
  logic [Depth-1:0] used_now;
  logic [Depth-1:0] greater;
  logic [SumWidth-1:0] sum_d;
  logic [SumWidth-1:0] sum_q;
  logic final_q;
  logic [Depth-1:0] far_d;
  logic [Depth-1:0] far_q;
  entry_t second_d;
  entry_t second_q;
  logic [SumWidth-1:0] quotient_d;
  logic [SumWidth-1:0] quotient_q;
  logic [RemWidth-1:0] remainder_d;
  logic [RemWidth-1:0] remainder_q;
  logic [RemWidth-1:0] trial;
  logic [StepWidth-1:0] step_d;
  logic [StepWidth-1:0] step_q;
  logic result_valid_d;
  logic result_valid_q;

  // sorted insertion, ties keep the earlier arrival ahead
  assign used_now = start_i ? '0 : used_q;

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      greater[j] = !used_now[j] || value_i > entry_q[j].value;
    end
  end

  always_comb begin
    entry_d = entry_q;
    used_d  = used_q;
    sum_d   = sum_q;
    if (valid_i) begin
      for (int j = 0; j < Depth; j++) begin
        if (!greater[j]) begin
          used_d[j] = used_now[j];
        end else if (j == 0 || !greater[j-1]) begin
          entry_d[j] = '{bin: bin_i, value: value_i};
          used_d[j]  = 1'b1;
        end else begin
          entry_d[j] = entry_q[j-1];
          used_d[j]  = used_now[j-1];
        end
      end
      sum_d = (start_i ? '0 : sum_q) + SumWidth'(value_i);
    end
  end

  // circular distance from the peak
  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      logic signed [DiffWidth-1:0] diff;
      diff = $signed({1'b0, entry_q[j].bin}) - $signed({1'b0, entry_q[0].bin});
      far_d[j] = used_q[j] &&
          ((diff > DiffWidth'(Exclusion) && diff < DiffWidth'(CodeBins - Exclusion)) ||
           (diff < -DiffWidth'(Exclusion) && diff > -DiffWidth'(CodeBins - Exclusion)));
    end
  end

  always_comb begin
    second_d = '0;
    for (int j = Depth - 1; j >= 0; j--) begin
      if (far_q[j]) begin
        second_d = entry_q[j];
      end
    end
  end

  // mean by restoring division, one quotient bit per cycle
  assign trial = {remainder_q[RemWidth-2:0], quotient_q[SumWidth-1]};

  always_comb begin
    state_d = state_q;
    quotient_d = quotient_q;
    remainder_d = remainder_q;
    step_d = step_q;
    result_valid_d = 1'b0;

    unique case (state_q)
      TrackCollect: begin
        if (final_q) begin
          state_d = TrackFar;
        end
      end
      TrackFar: begin
        state_d = TrackSelect;
      end
      TrackSelect: begin
        state_d = TrackDivide;
        quotient_d = sum_q;
        remainder_d = '0;
        step_d = '0;
      end
      TrackDivide: begin
        if (trial >= RemWidth'(CodeBins)) begin
          remainder_d = trial - RemWidth'(CodeBins);
          quotient_d  = {quotient_q[SumWidth-2:0], 1'b1};
        end else begin
          remainder_d = trial;
          quotient_d  = {quotient_q[SumWidth-2:0], 1'b0};
        end
        step_d = step_q + 1'b1;
        if (step_q == StepWidth'(SumWidth - 1)) begin
          state_d = TrackCollect;
          result_valid_d = 1'b1;
        end
      end
      default: ;
    endcase

    if (flush_i) begin
      state_d = TrackCollect;
      result_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TrackCollect;
      used_q <= '0;
      final_q <= 1'b0;
      step_q <= '0;
      result_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      used_q <= flush_i ? '0 : used_d;
      final_q <= valid_i && final_i && !flush_i;
      step_q <= step_d;
      result_valid_q <= result_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
    sum_q   <= sum_d;
    far_q   <= far_d;
    if (state_q == TrackSelect) begin
      second_q <= second_d;
    end
    quotient_q  <= quotient_d;
    remainder_q <= remainder_d;
  end

  assign busy_o = final_q || state_q != TrackCollect;
  assign result_valid_o = result_valid_q;
  assign peak_bin_o = entry_q[0].bin;
  assign peak_o = entry_q[0].value;
  assign second_bin_o = second_q.bin;
  assign second_o = second_q.value;
  assign mean_o = CellWidth'(quotient_q);

  `CPH_ASSERT(NoInputWhileBusy, valid_i |-> !busy_o)
  `CPH_ASSERT(FinalWithValid, final_i |-> valid_i)
  `CPH_ASSERT(SortedTop, used_q[1] |-> entry_q[0].value >= entry_q[1].value)
  `CPH_ASSERT(MeanFits, result_valid_o |-> (quotient_q >> CellWidth) == '0)

  `CPH_COVER(
      SecondAcrossWrap,
      state_q == TrackSelect && (|far_q) && (DiffWidth'(second_d.bin) > DiffWidth'(entry_q[0].bin) + DiffWidth'(CodeBins / 2) || DiffWidth'(entry_q[0].bin) > DiffWidth'(second_d.bin) + DiffWidth'(CodeBins / 2)))

endmodule
