module cph_tb_engine #(
    parameter bit EnableL2c = 1'b1,
    parameter bit EnableL5 = 1'b1,
    parameter bit EnableAcq = 1'b1,
    parameter bit EnableLoops = 1'b1,
    parameter int unsigned NumEngines = 4,
    parameter int unsigned AcqCorrelators = 256,
    parameter int unsigned AxiAddrWidth = 40
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] cycle_i,

    input logic       sample_strobe_i,
    input logic [7:0] sample_l1_i,
    input logic [7:0] sample_l2_i,
    input logic [7:0] sample_l5_i,
    input logic       time_mark_i,

    input  logic [15:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    output logic [             3:0] awid_o,
    output logic [AxiAddrWidth-1:0] awaddr_o,
    output logic [             7:0] awlen_o,
    output logic [             2:0] awsize_o,
    output logic [             1:0] awburst_o,
    output logic                    awlock_o,
    output logic [             3:0] awcache_o,
    output logic [             2:0] awprot_o,
    output logic                    awvalid_o,
    input  logic                    awready_i,
    output logic [            63:0] wdata_o,
    output logic [             7:0] wstrb_o,
    output logic                    wlast_o,
    output logic                    wvalid_o,
    input  logic                    wready_i,
    input  logic [             3:0] bid_i,
    input  logic [             1:0] bresp_i,
    input  logic                    bvalid_i,
    output logic                    bready_o,
    output logic [             3:0] arid_o,
    output logic [AxiAddrWidth-1:0] araddr_o,
    output logic [             7:0] arlen_o,
    output logic [             2:0] arsize_o,
    output logic [             1:0] arburst_o,
    output logic                    arlock_o,
    output logic [             3:0] arcache_o,
    output logic [             2:0] arprot_o,
    output logic                    arvalid_o,
    output logic                    rready_o,

    output logic pps_o,
    output logic irq_o,

    // one apb write at a chosen cycle, setup phase in timed_cycle_i
    input  logic        timed_arm_i,
    input  logic [63:0] timed_cycle_i,
    input  logic [15:0] timed_addr_i,
    input  logic [31:0] timed_data_i,
    output logic        timed_busy_o,
    output logic [63:0] cmd_done_cycle_o,
    output logic [63:0] last_bvalid_cycle_o,
    output logic [63:0] timed_done_cycle_o,
    output logic [31:0] bresp_count_o,

    // one time-mark pulse, high from mark_cycle_i for mark_width_i cycles
    input  logic        mark_arm_i,
    input  logic [63:0] mark_cycle_i,
    input  logic [ 7:0] mark_width_i,
    output logic        mark_busy_o,

    // output edges, each the first or last cycle in which the output is high
    output logic [63:0] pps_rise_cycle_o,
    output logic [63:0] pps_fall_cycle_o,
    output logic [31:0] pps_rises_o,
    output logic [63:0] irq_rise_cycle_o,
    output logic [63:0] irq_fall_cycle_o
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
    // the arm inputs may be random at time zero, so an arm needs them low first
    timed_arm_q = 1'b1;
    cmd_done_cycle_o = '0;
    last_bvalid_cycle_o = '0;
    timed_done_cycle_o = '0;
    bresp_count_o = '0;
  end

  always @(posedge clk_i) begin
    timed_arm_q <= timed_arm_i;
    unique case (timed_state)
      TimedIdle: if (timed_arm_i && !timed_arm_q) timed_state <= TimedWait;
      TimedWait: if (cycle_i + 64'd1 == timed_cycle_i) timed_state <= TimedSetup;
      TimedSetup: timed_state <= TimedAccess;
      TimedAccess: if (pready_o) timed_state <= TimedIdle;
      default: timed_state <= TimedIdle;
    endcase
  end

  assign timed_busy_o = timed_state != TimedIdle;

  always_comb begin
    if (timed_state == TimedSetup || timed_state == TimedAccess) begin
      apb_paddr = timed_addr_i;
      apb_psel = 1'b1;
      apb_penable = timed_state == TimedAccess;
      apb_pwrite = 1'b1;
      apb_pwdata = timed_data_i;
    end else begin
      apb_paddr = paddr_i;
      apb_psel = psel_i;
      apb_penable = penable_i;
      apb_pwrite = pwrite_i;
      apb_pwdata = pwdata_i;
    end
  end

  // monitors
  always @(posedge clk_i) begin
    if (apb_psel && apb_penable && pready_o && apb_pwrite && apb_paddr == 16'h0010)
      cmd_done_cycle_o <= cycle_i;
    if (bvalid_i && bready_o) begin
      last_bvalid_cycle_o <= cycle_i;
      bresp_count_o <= bresp_count_o + 32'd1;
    end
    if (timed_state == TimedAccess && pready_o) timed_done_cycle_o <= cycle_i;
  end

  // time-mark pulse
  logic       mark_arm_q;
  logic       mark_pending;
  logic       mark_pulse;
  logic [7:0] mark_left;

  initial begin
    mark_arm_q = 1'b1;
    mark_pending = 1'b0;
    mark_pulse = 1'b0;
    mark_left = '0;
  end

  always @(posedge clk_i) begin
    mark_arm_q <= mark_arm_i;
    if (mark_arm_i && !mark_arm_q) mark_pending <= 1'b1;
    if (mark_pending && cycle_i + 64'd1 == mark_cycle_i) begin
      mark_pending <= 1'b0;
      mark_pulse <= 1'b1;
      mark_left <= mark_width_i - 8'd1;
    end else if (mark_pulse) begin
      if (mark_left == 0) mark_pulse <= 1'b0;
      else mark_left <= mark_left - 8'd1;
    end
  end

  assign mark_busy_o = mark_pending || mark_pulse;

  // output edges
  logic pps_q;
  logic irq_q;

  initial begin
    pps_q = 1'b0;
    irq_q = 1'b0;
    pps_rise_cycle_o = '0;
    pps_fall_cycle_o = '0;
    pps_rises_o = '0;
    irq_rise_cycle_o = '0;
    irq_fall_cycle_o = '0;
  end

  always @(posedge clk_i) begin
    pps_q <= pps_o;
    irq_q <= irq_o;
    if (pps_o && !pps_q) begin
      pps_rise_cycle_o <= cycle_i;
      pps_rises_o <= pps_rises_o + 32'd1;
    end
    if (!pps_o && pps_q) pps_fall_cycle_o <= cycle_i - 64'd1;
    if (irq_o && !irq_q) irq_rise_cycle_o <= cycle_i;
    if (!irq_o && irq_q) irq_fall_cycle_o <= cycle_i - 64'd1;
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
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sample_strobe_i(sample_strobe_i),
      .sample_l1_i(sample_l1_i),
      .sample_l2_i(sample_l2_i),
      .sample_l5_i(sample_l5_i),
      .time_mark_i(time_mark_i || mark_pulse),
      .pps_o(pps_o),
      .paddr_i(apb_paddr),
      .psel_i(apb_psel),
      .penable_i(apb_penable),
      .pwrite_i(apb_pwrite),
      .pwdata_i(apb_pwdata),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .awid_o(awid_o),
      .awaddr_o(awaddr_o),
      .awlen_o(awlen_o),
      .awsize_o(awsize_o),
      .awburst_o(awburst_o),
      .awlock_o(awlock_o),
      .awcache_o(awcache_o),
      .awprot_o(awprot_o),
      .awvalid_o(awvalid_o),
      .awready_i(awready_i),
      .wdata_o(wdata_o),
      .wstrb_o(wstrb_o),
      .wlast_o(wlast_o),
      .wvalid_o(wvalid_o),
      .wready_i(wready_i),
      .bid_i(bid_i),
      .bresp_i(bresp_i),
      .bvalid_i(bvalid_i),
      .bready_o(bready_o),
      .arid_o(arid_o),
      .araddr_o(araddr_o),
      .arlen_o(arlen_o),
      .arsize_o(arsize_o),
      .arburst_o(arburst_o),
      .arlock_o(arlock_o),
      .arcache_o(arcache_o),
      .arprot_o(arprot_o),
      .arvalid_o(arvalid_o),
      .arready_i(1'b0),
      .rid_i(4'd0),
      .rdata_i(64'd0),
      .rresp_i(2'd0),
      .rlast_i(1'b0),
      .rvalid_i(1'b0),
      .rready_o(rready_o),
      .irq_o(irq_o)
  );

endmodule
