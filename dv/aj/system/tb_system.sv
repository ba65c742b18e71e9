module tb_system #(
    parameter bit EnableL2c = 1'b1,
    parameter bit EnableL5 = 1'b1,
    parameter bit EnableAcq = 1'b1,
    parameter bit EnableLoops = 1'b1,
    parameter int unsigned NumEngines = 4,
    parameter int unsigned AcqCorrelators = 256,
    parameter int unsigned AxiAddrWidth = 40,
    parameter int unsigned MemWords = 1 << 18
) (
    input logic clk,
    input logic rst_n,

    input  logic [11:0] aj_apb_paddr,
    input  logic        aj_apb_psel,
    input  logic        aj_apb_penable,
    input  logic        aj_apb_pwrite,
    input  logic [31:0] aj_apb_pwdata,
    input  logic [ 3:0] aj_apb_pstrb,
    input  logic [ 2:0] aj_apb_pprot,
    output logic [31:0] aj_apb_prdata,
    output logic        aj_apb_pready,
    output logic        aj_apb_pslverr,
    output logic        aj_irq,

    `include "cph_tb_ports.svh"
);

  logic        adc_strobe;
  logic [23:0] adc_l1;
  logic [23:0] adc_l2;
  logic [23:0] adc_l5;

  cph_tb_player #(
      .LaneWidth(24),
      .Words(MemWords),
      .IdleXorL1(24'h5A5A5A),
      .IdleStepL2(24'h012345),
      .IdleXorL5('1)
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
      .first_strobe_cycle_o(),
      .strobe_o(adc_strobe),
      .l1_o(adc_l1),
      .l2_o(adc_l2),
      .l5_o(adc_l5)
  );

  // the engine's samples come from the front end with no glue
  logic       strobe;
  logic [7:0] sample_l1;
  logic [7:0] sample_l2;
  logic [7:0] sample_l5;
  logic       first_seen;

  cph_aj_top front (
      .clk_i(clk),
      .rst_ni(rst_n),
      .adc_strobe_i(adc_strobe),
      .adc_l1_i(adc_l1),
      .adc_l2_i(adc_l2),
      .adc_l5_i(adc_l5),
      .sample_strobe_o(strobe),
      .sample_l1_o(sample_l1),
      .sample_l2_o(sample_l2),
      .sample_l5_o(sample_l5),
      .paddr_i(aj_apb_paddr),
      .psel_i(aj_apb_psel),
      .penable_i(aj_apb_penable),
      .pwrite_i(aj_apb_pwrite),
      .pwdata_i(aj_apb_pwdata),
      .pstrb_i(aj_apb_pstrb),
      .pprot_i(aj_apb_pprot),
      .prdata_o(aj_apb_prdata),
      .pready_o(aj_apb_pready),
      .pslverr_o(aj_apb_pslverr),
      .irq_o(aj_irq)
  );

  initial begin
    first_seen = 1'b0;
    first_strobe_cycle = '0;
  end

  always @(posedge clk) begin
    if (strobe && !first_seen) begin
      first_seen <= 1'b1;
      first_strobe_cycle <= cycle;
    end
  end

  `include "cph_tb_body.svh"

endmodule
