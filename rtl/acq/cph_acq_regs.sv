`include "cph_assert.svh"

module cph_acq_regs
  import cph_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  reg_req_t           reg_i,
    output logic        [31:0] reg_rdata_o,
    output acq_cfg_t           cfg_o,
    input  acq_status_t        status_i
);

  logic [11:0] cfg_q;
  logic [ 9:0] g2_q;
  logic [31:0] dopp_start_q;
  logic [31:0] dopp_step_q;
  logic [ 6:0] dopp_count_q;
  logic [31:0] cap_hi_q;

  // staged settings, taken by the search on its start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= '0;
      g2_q         <= '0;
      dopp_start_q <= '0;
      dopp_step_q  <= '0;
      dopp_count_q <= '0;
    end else if (reg_i.write) begin
      unique case (reg_i.addr)
        reg_word(RegAcqCfg):       cfg_q <= reg_i.wdata[11:0];
        reg_word(RegAcqG2):        g2_q <= reg_i.wdata[9:0];
        reg_word(RegAcqDoppStart): dopp_start_q <= reg_i.wdata;
        reg_word(RegAcqDoppStep):  dopp_step_q <= reg_i.wdata;
        reg_word(RegAcqDoppCount): dopp_count_q <= reg_i.wdata[6:0];
        default:                   ;
      endcase
    end
  end

  always_comb begin
    cfg_o.band       = band_e'(cfg_q[1:0]);
    cfg_o.shift      = cfg_q[5:2];
    cfg_o.coh        = cfg_q[7:6];
    cfg_o.ncoh       = cfg_q[10:8];
    cfg_o.capture    = cfg_q[11];
    cfg_o.g2_init    = g2_q;
    cfg_o.dopp_start = dopp_start_q;
    cfg_o.dopp_step  = dopp_step_q;
    cfg_o.dopp_count = dopp_count_q;
  end

  // read back, the high word of the capture time latched by the read of the low word
  logic        cap_lo_read;
  logic [31:0] read_data;
  logic [31:0] rdata_q;

  assign cap_lo_read = reg_i.read && (reg_i.addr == reg_word(RegAcqCapLo));

  always_comb begin
    read_data = '0;
    unique case (reg_i.addr)
      reg_word(RegAcqCfg):       read_data[11:0] = cfg_q;
      reg_word(RegAcqG2):        read_data[9:0] = g2_q;
      reg_word(RegAcqDoppStart): read_data = dopp_start_q;
      reg_word(RegAcqDoppStep):  read_data = dopp_step_q;
      reg_word(RegAcqDoppCount): read_data[6:0] = dopp_count_q;
      reg_word(
          RegAcqStatus
      ): begin
        read_data[2:0] = {status_i.snapshot_valid, status_i.capturing, status_i.busy};
      end
      reg_word(RegAcqCapLo):     read_data = status_i.capture_start[31:0];
      reg_word(RegAcqCapHi):     read_data = cap_hi_q;
      reg_word(RegAcqCycles):    read_data = status_i.search_cycles;
      default:                   ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_hi_q <= '0;
    end else if (cap_lo_read) begin
      cap_hi_q <= status_i.capture_start[63:32];
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_i.read) begin
      rdata_q <= read_data;
    end
  end

  assign reg_rdata_o = rdata_q;

  `CPH_ASSERT(ReadOrWrite, !(reg_i.read && reg_i.write))

endmodule
