module tb_top #(
    parameter bit EnableL2c = 1'b1,
    parameter bit EnableL5 = 1'b1,
    parameter bit EnableAcq = 1'b1,
    parameter bit EnableLoops = 1'b1,
    parameter int unsigned NumEngines = 4,
    parameter int unsigned AcqCorrelators = 256,
    parameter int unsigned AxiAddrWidth = 40,
    parameter int unsigned MemWords = 1 << 20
) (
    input logic clk,
    input logic rst_n,

    `include "cph_tb_ports.svh"
);

  logic       strobe;
  logic [7:0] sample_l1;
  logic [7:0] sample_l2;
  logic [7:0] sample_l5;

  cph_tb_player #(
      .LaneWidth(8),
      .Words(MemWords)
  ) player (
      .clk_i(clk),
      .cycle_i(cycle),
      .load_i(load),
      .play_i(play),
      .play_cycle_i(64'd0),
      .play_count_i(play_count),
      .play_spacing_i(play_spacing),
      .extra_after_i(extra_after),
      .extra_gap_i(extra_gap),
      .extra_en_i(extra_en),
      .busy_o(play_busy),
      .index_o(play_index),
      .first_strobe_cycle_o(first_strobe_cycle),
      .strobe_o(strobe),
      .l1_o(sample_l1),
      .l2_o(sample_l2),
      .l5_o(sample_l5)
  );

  `include "cph_tb_body.svh"

endmodule
