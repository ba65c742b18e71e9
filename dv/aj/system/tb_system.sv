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

    input  logic [15:0] s_apb_paddr,
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    input  logic [ 2:0] s_apb_pprot,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pready,
    output logic        s_apb_pslverr,

    output logic [             3:0] m_axi_awid,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [            63:0] m_axi_wdata,
    output logic [             7:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [             3:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,

    output logic [             3:0] m_axi_arid,
    output logic [AxiAddrWidth-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arlock,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    output logic                    m_axi_arvalid,
    output logic                    m_axi_rready,

    input  logic time_mark,
    output logic pps,
    output logic irq,

    // adc player, first_strobe_cycle is the first strobe at the engine
    input  logic        load,
    input  logic        play,
    input  logic [31:0] play_count,
    input  logic [ 7:0] play_spacing,
    input  logic [31:0] extra_after,
    input  logic [ 7:0] extra_gap,
    input  logic        extra_en,
    output logic        play_busy,
    output logic [31:0] play_index,
    output logic [63:0] cycle,
    output logic [63:0] first_strobe_cycle,

    // one apb write at a chosen cycle, setup phase in timed_cycle
    input  logic        timed_arm,
    input  logic [63:0] timed_cycle,
    input  logic [15:0] timed_addr,
    input  logic [31:0] timed_data,
    output logic        timed_busy,
    output logic [63:0] cmd_done_cycle,
    output logic [63:0] last_bvalid_cycle,
    output logic [63:0] timed_done_cycle,
    output logic [31:0] bresp_count,

    // one time-mark pulse, high from mark_cycle for mark_width cycles
    input  logic        mark_arm,
    input  logic [63:0] mark_cycle,
    input  logic [ 7:0] mark_width,
    output logic        mark_busy,

    // output edges, each the first or last cycle in which the output is high
    output logic [63:0] pps_rise_cycle,
    output logic [63:0] pps_fall_cycle,
    output logic [31:0] pps_rises,
    output logic [63:0] irq_rise_cycle,
    output logic [63:0] irq_fall_cycle
);


  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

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

  cph_tb_engine #(
      .EnableL2c(EnableL2c),
      .EnableL5(EnableL5),
      .EnableAcq(EnableAcq),
      .EnableLoops(EnableLoops),
      .NumEngines(NumEngines),
      .AcqCorrelators(AcqCorrelators),
      .AxiAddrWidth(AxiAddrWidth)
  ) engine (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cycle_i(cycle),
      .sample_strobe_i(strobe),
      .sample_l1_i(sample_l1),
      .sample_l2_i(sample_l2),
      .sample_l5_i(sample_l5),
      .time_mark_i(time_mark),
      .paddr_i(s_apb_paddr),
      .psel_i(s_apb_psel),
      .penable_i(s_apb_penable),
      .pwrite_i(s_apb_pwrite),
      .pwdata_i(s_apb_pwdata),
      .pstrb_i(s_apb_pstrb),
      .pprot_i(s_apb_pprot),
      .prdata_o(s_apb_prdata),
      .pready_o(s_apb_pready),
      .pslverr_o(s_apb_pslverr),
      .awid_o(m_axi_awid),
      .awaddr_o(m_axi_awaddr),
      .awlen_o(m_axi_awlen),
      .awsize_o(m_axi_awsize),
      .awburst_o(m_axi_awburst),
      .awlock_o(m_axi_awlock),
      .awcache_o(m_axi_awcache),
      .awprot_o(m_axi_awprot),
      .awvalid_o(m_axi_awvalid),
      .awready_i(m_axi_awready),
      .wdata_o(m_axi_wdata),
      .wstrb_o(m_axi_wstrb),
      .wlast_o(m_axi_wlast),
      .wvalid_o(m_axi_wvalid),
      .wready_i(m_axi_wready),
      .bid_i(m_axi_bid),
      .bresp_i(m_axi_bresp),
      .bvalid_i(m_axi_bvalid),
      .bready_o(m_axi_bready),
      .arid_o(m_axi_arid),
      .araddr_o(m_axi_araddr),
      .arlen_o(m_axi_arlen),
      .arsize_o(m_axi_arsize),
      .arburst_o(m_axi_arburst),
      .arlock_o(m_axi_arlock),
      .arcache_o(m_axi_arcache),
      .arprot_o(m_axi_arprot),
      .arvalid_o(m_axi_arvalid),
      .rready_o(m_axi_rready),
      .pps_o(pps),
      .irq_o(irq),
      .timed_arm_i(timed_arm),
      .timed_cycle_i(timed_cycle),
      .timed_addr_i(timed_addr),
      .timed_data_i(timed_data),
      .timed_busy_o(timed_busy),
      .cmd_done_cycle_o(cmd_done_cycle),
      .last_bvalid_cycle_o(last_bvalid_cycle),
      .timed_done_cycle_o(timed_done_cycle),
      .bresp_count_o(bresp_count),
      .mark_arm_i(mark_arm),
      .mark_cycle_i(mark_cycle),
      .mark_width_i(mark_width),
      .mark_busy_o(mark_busy),
      .pps_rise_cycle_o(pps_rise_cycle),
      .pps_fall_cycle_o(pps_fall_cycle),
      .pps_rises_o(pps_rises),
      .irq_rise_cycle_o(irq_rise_cycle),
      .irq_fall_cycle_o(irq_fall_cycle)
  );

endmodule
