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

  logic [71:0] mem[MemWords];
  string sample_file;

  always @(posedge load) begin
    if (!$value$plusargs("samples=%s", sample_file)) sample_file = "samples.hex";
    $readmemh(sample_file, mem);
  end

  // cycle counter
  always @(posedge clk) cycle <= cycle + 64'd1;
  initial cycle = '0;

  // adc player
  logic        adc_strobe;
  logic [23:0] adc_l1;
  logic [23:0] adc_l2;
  logic [23:0] adc_l5;
  logic [ 7:0] countdown;
  logic [ 7:0] extra_countdown;
  logic        extra_pending;
  logic        play_q;
  logic        first_seen;

  initial begin
    play_busy = 1'b0;
    play_index = '0;
    adc_strobe = 1'b0;
    countdown = '0;
    extra_pending = 1'b0;
    play_q = 1'b0;
    first_seen = 1'b0;
    first_strobe_cycle = '0;
    adc_l1 = '0;
    adc_l2 = '0;
    adc_l5 = '0;
    extra_countdown = '0;
  end

  always @(posedge clk) begin
    play_q <= play;
    adc_strobe <= 1'b0;
    adc_l1 <= adc_l1 ^ 24'h5A5A5A;
    adc_l2 <= adc_l2 + 24'h012345;
    adc_l5 <= ~adc_l5;
    if (play && !play_q) begin
      play_busy <= play_count != 0;
      play_index <= '0;
      countdown <= '0;
      extra_pending <= 1'b0;
    end else if (play_busy) begin
      if (countdown == 0) begin
        adc_strobe <= 1'b1;
        {adc_l5, adc_l2, adc_l1} <= mem[play_index];
        play_index <= play_index + 1;
        countdown <= play_spacing - 8'd1;
        if (play_index + 1 == play_count) play_busy <= 1'b0;
        if (extra_en && play_index == extra_after) begin
          extra_pending   <= 1'b1;
          extra_countdown <= extra_gap - 8'd1;
        end
      end else begin
        countdown <= countdown - 8'd1;
      end
      // an extra strobe inside the spacing must be dropped by the block
      if (extra_pending && countdown != 0) begin
        if (extra_countdown == 0) begin
          adc_strobe <= 1'b1;
          {adc_l5, adc_l2, adc_l1} <= {3{24'h777777}};
          extra_pending <= 1'b0;
        end else begin
          extra_countdown <= extra_countdown - 8'd1;
        end
      end
    end
  end

  // the engine's samples come from the front end with no glue
  logic       strobe;
  logic [7:0] sample_l1;
  logic [7:0] sample_l2;
  logic [7:0] sample_l5;

  always @(posedge clk) begin
    if (strobe && !first_seen) begin
      first_seen <= 1'b1;
      first_strobe_cycle <= cycle;
    end
  end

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

  // timed apb write
  typedef enum logic [1:0] {
    TimedIdle,
    TimedWait,
    TimedSetup,
    TimedAccess
  } timed_state_e;

  timed_state_e        timed_state;
  logic                timed_arm_q;
  logic         [15:0] apb_paddr;
  logic                apb_psel;
  logic                apb_penable;
  logic                apb_pwrite;
  logic         [31:0] apb_pwdata;

  initial begin
    timed_state = TimedIdle;
    timed_arm_q = 1'b0;
    cmd_done_cycle = '0;
    last_bvalid_cycle = '0;
    timed_done_cycle = '0;
    bresp_count = '0;
  end

  always @(posedge clk) begin
    timed_arm_q <= timed_arm;
    unique case (timed_state)
      TimedIdle: if (timed_arm && !timed_arm_q) timed_state <= TimedWait;
      TimedWait: if (cycle + 64'd1 == timed_cycle) timed_state <= TimedSetup;
      TimedSetup: timed_state <= TimedAccess;
      TimedAccess: if (s_apb_pready) timed_state <= TimedIdle;
      default: timed_state <= TimedIdle;
    endcase
  end

  assign timed_busy = timed_state != TimedIdle;

  always_comb begin
    if (timed_state == TimedSetup || timed_state == TimedAccess) begin
      apb_paddr = timed_addr;
      apb_psel = 1'b1;
      apb_penable = timed_state == TimedAccess;
      apb_pwrite = 1'b1;
      apb_pwdata = timed_data;
    end else begin
      apb_paddr = s_apb_paddr;
      apb_psel = s_apb_psel;
      apb_penable = s_apb_penable;
      apb_pwrite = s_apb_pwrite;
      apb_pwdata = s_apb_pwdata;
    end
  end

  // monitors
  always @(posedge clk) begin
    if (apb_psel && apb_penable && s_apb_pready && apb_pwrite && apb_paddr == 16'h0010)
      cmd_done_cycle <= cycle;
    if (m_axi_bvalid && m_axi_bready) begin
      last_bvalid_cycle <= cycle;
      bresp_count <= bresp_count + 32'd1;
    end
    if (timed_state == TimedAccess && s_apb_pready) timed_done_cycle <= cycle;
  end

  // time-mark pulse
  logic       mark_arm_q;
  logic       mark_pending;
  logic       mark_pulse;
  logic [7:0] mark_left;

  initial begin
    mark_arm_q = 1'b0;
    mark_pending = 1'b0;
    mark_pulse = 1'b0;
    mark_left = '0;
  end

  always @(posedge clk) begin
    mark_arm_q <= mark_arm;
    if (mark_arm && !mark_arm_q) mark_pending <= 1'b1;
    if (mark_pending && cycle + 64'd1 == mark_cycle) begin
      mark_pending <= 1'b0;
      mark_pulse <= 1'b1;
      mark_left <= mark_width - 8'd1;
    end else if (mark_pulse) begin
      if (mark_left == 0) mark_pulse <= 1'b0;
      else mark_left <= mark_left - 8'd1;
    end
  end

  assign mark_busy = mark_pending || mark_pulse;

  // output edges
  logic pps_q;
  logic irq_q;

  initial begin
    pps_q = 1'b0;
    irq_q = 1'b0;
    pps_rise_cycle = '0;
    pps_fall_cycle = '0;
    pps_rises = '0;
    irq_rise_cycle = '0;
    irq_fall_cycle = '0;
  end

  always @(posedge clk) begin
    pps_q <= pps;
    irq_q <= irq;
    if (pps && !pps_q) begin
      pps_rise_cycle <= cycle;
      pps_rises <= pps_rises + 32'd1;
    end
    if (!pps && pps_q) pps_fall_cycle <= cycle - 64'd1;
    if (irq && !irq_q) irq_rise_cycle <= cycle;
    if (!irq && irq_q) irq_fall_cycle <= cycle - 64'd1;
  end

  cph_top #(
      .EnableL2c(EnableL2c),
      .EnableL5(EnableL5),
      .EnableAcq(EnableAcq),
      .EnableLoops(EnableLoops),
      .NumEngines(NumEngines),
      .AcqCorrelators(AcqCorrelators),
      .AxiAddrWidth(AxiAddrWidth)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .sample_strobe_i(strobe),
      .sample_l1_i(sample_l1),
      .sample_l2_i(sample_l2),
      .sample_l5_i(sample_l5),
      .time_mark_i(time_mark || mark_pulse),
      .pps_o(pps),
      .paddr_i(apb_paddr),
      .psel_i(apb_psel),
      .penable_i(apb_penable),
      .pwrite_i(apb_pwrite),
      .pwdata_i(apb_pwdata),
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
      .arready_i(1'b0),
      .rid_i(4'd0),
      .rdata_i(64'd0),
      .rresp_i(2'd0),
      .rlast_i(1'b0),
      .rvalid_i(1'b0),
      .rready_o(m_axi_rready),
      .irq_o(irq)
  );

endmodule
