module cph_tb_player #(
    parameter int unsigned LaneWidth = 8,
    parameter int unsigned Words = 1 << 20,
    parameter bit WordGaps = 1'b0,
    parameter string FileOption = "samples=%s",
    parameter string DefaultFile = "samples.hex",
    parameter logic [LaneWidth-1:0] IdleXorL1 = '1,
    parameter logic [LaneWidth-1:0] IdleStepL2 = LaneWidth'(37),
    parameter logic [LaneWidth-1:0] IdleXorL5 = LaneWidth'(8'h5A)
) (
    input logic        clk_i,
    input logic [63:0] cycle_i,

    input  logic        load_i,
    input  logic        play_i,
    input  logic [63:0] play_cycle_i,
    input  logic [31:0] play_count_i,
    input  logic [ 7:0] play_spacing_i,
    input  logic [31:0] extra_after_i,
    input  logic [ 7:0] extra_gap_i,
    input  logic        extra_en_i,
    output logic        busy_o,
    output logic [31:0] index_o,
    output logic [63:0] first_strobe_cycle_o,

    output logic                 strobe_o,
    output logic [LaneWidth-1:0] l1_o,
    output logic [LaneWidth-1:0] l2_o,
    output logic [LaneWidth-1:0] l5_o
);

  localparam int unsigned SampleWidth = 3 * LaneWidth;
  localparam int unsigned GapWidth = 16;
  localparam int unsigned WordWidth = WordGaps ? SampleWidth + GapWidth : SampleWidth;

  logic [WordWidth-1:0] mem[Words];
  string file;

  always @(posedge load_i) begin
    if (!$value$plusargs(FileOption, file)) file = DefaultFile;
    $readmemh(file, mem);
  end

  logic                play_q;
  logic                waiting;
  logic                fire;
  logic [GapWidth-1:0] gap;
  logic [GapWidth-1:0] countdown;
  logic                extra_pending;
  logic [         7:0] extra_countdown;

  initial begin
    busy_o = 1'b0;
    index_o = '0;
    first_strobe_cycle_o = '0;
    strobe_o = 1'b0;
    l1_o = '0;
    l2_o = '0;
    l5_o = '0;
    // the clocked blocks can run at time zero on random inputs, before Python drives them, so the
    // edge detector starts high and a start needs play_i low first
    play_q = 1'b1;
    waiting = 1'b0;
    countdown = '0;
    extra_pending = 1'b0;
    extra_countdown = '0;
  end

  // the first strobe waits for play_cycle_i, each later one for the gap of the word before it
  assign fire = waiting ? cycle_i + 64'd1 >= play_cycle_i : countdown <= GapWidth'(1);

  if (WordGaps) begin : g_word_gaps
    assign gap = mem[index_o][SampleWidth+:GapWidth];
  end else begin : g_fixed_gaps
    assign gap = GapWidth'(play_spacing_i);
  end

  always @(posedge clk_i) begin
    play_q <= play_i;
    strobe_o <= 1'b0;

    // values between strobes must be ignored
    l1_o <= l1_o ^ IdleXorL1;
    l2_o <= l2_o + IdleStepL2;
    l5_o <= l5_o ^ IdleXorL5;

    if (play_i && !play_q) begin
      busy_o <= play_count_i != 0;
      index_o <= '0;
      waiting <= 1'b1;
      extra_pending <= 1'b0;
    end else if (busy_o) begin
      if (fire) begin
        waiting <= 1'b0;
        strobe_o <= 1'b1;
        {l5_o, l2_o, l1_o} <= mem[index_o][SampleWidth-1:0];
        if (index_o == 0) first_strobe_cycle_o <= cycle_i + 64'd1;
        index_o   <= index_o + 1;
        countdown <= gap;
        if (index_o + 1 == play_count_i) busy_o <= 1'b0;
        if (extra_en_i && index_o == extra_after_i) begin
          extra_pending   <= 1'b1;
          extra_countdown <= extra_gap_i - 8'd1;
        end
      end else if (!waiting) begin
        countdown <= countdown - GapWidth'(1);
      end

      // an extra strobe inside the spacing must be dropped by the block
      if (extra_pending && !fire) begin
        if (extra_countdown == 0) begin
          strobe_o <= 1'b1;
          {l5_o, l2_o, l1_o} <= {(SampleWidth / 4) {4'h7}};
          extra_pending <= 1'b0;
        end else begin
          extra_countdown <= extra_countdown - 8'd1;
        end
      end
    end
  end

endmodule
