`include "cph_assert.svh"

module cph_corr_regs
  import cph_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  reg_req_t         reg_i,
    output logic      [31:0] reg_rdata_o,
    input  logic             cmd_valid_i,
    input  chan_op_e         cmd_op_i,
    input  chan_t            cmd_chan_i,
    output logic             cmd_valid_o,
    output chan_cmd_t        cmd_o
);

  // channel settings, staged here and committed to a slot by OPEN or STEER
  logic  [          4:0] sig_q;
  logic  [         26:0] code0_q;
  logic  [         26:0] code1_q;
  logic  [         12:0] code2_q;
  chip_t                 code_len_q;
  chip_t                 short_len_q;
  logic  [SecPeriod-1:0] nh_data_q;
  logic  [SecPeriod-1:0] nh_pilot_q;
  logic  [         31:0] half_spacing_q;
  logic  [         31:0] carr_fcw_q;
  logic  [         31:0] code_fcw_q;
  logic  [         31:0] slew_chips_q;
  logic  [         31:0] slew_frac_q;
  logic  [          9:0] coh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_q          <= '0;
      code0_q        <= '0;
      code1_q        <= '0;
      code2_q        <= '0;
      code_len_q     <= '0;
      short_len_q    <= '0;
      nh_data_q      <= '0;
      nh_pilot_q     <= '0;
      half_spacing_q <= '0;
      carr_fcw_q     <= '0;
      code_fcw_q     <= '0;
      slew_chips_q   <= '0;
      slew_frac_q    <= '0;
      coh_q          <= '0;
    end else if (reg_i.write) begin
      unique case (reg_i.addr)
        reg_word(RegChSig):         sig_q <= reg_i.wdata[4:0];
        reg_word(RegChCode0):       code0_q <= reg_i.wdata[26:0];
        reg_word(RegChCode1):       code1_q <= reg_i.wdata[26:0];
        reg_word(RegChCode2):       code2_q <= reg_i.wdata[12:0];
        reg_word(RegChCodeLen):     code_len_q <= reg_i.wdata[ChipWidth-1:0];
        reg_word(RegChShortLen):    short_len_q <= reg_i.wdata[ChipWidth-1:0];
        reg_word(RegChNhData):      nh_data_q <= reg_i.wdata[SecPeriod-1:0];
        reg_word(RegChNhPilot):     nh_pilot_q <= reg_i.wdata[SecPeriod-1:0];
        reg_word(RegChHalfSpacing): half_spacing_q <= reg_i.wdata;
        reg_word(RegChCarrFcw):     carr_fcw_q <= reg_i.wdata;
        reg_word(RegChCodeFcw):     code_fcw_q <= reg_i.wdata;
        reg_word(RegChSlewChips):   slew_chips_q <= reg_i.wdata;
        reg_word(RegChSlewFrac):    slew_frac_q <= reg_i.wdata;
        reg_word(RegChCoh):         coh_q <= reg_i.wdata[9:0];
        default:                    ;
      endcase
    end
  end

  // command to the engines, with the staged words of the cycle
  always_comb begin
    cmd_o                   = '0;
    cmd_o.op                = cmd_op_i;
    cmd_o.chan              = cmd_chan_i;
    cmd_o.cfg.enable        = (cmd_op_i == ChanOpen);
    cmd_o.cfg.sig           = sig_e'(sig_q[1:0]);
    cmd_o.cfg.band          = band_e'(sig_q[3:2]);
    cmd_o.cfg.rec_en        = sig_q[4];
    cmd_o.cfg.code0         = code0_q;
    cmd_o.cfg.code1         = code1_q;
    cmd_o.cfg.code2         = code2_q;
    cmd_o.cfg.code_len      = code_len_q;
    cmd_o.cfg.short_len     = short_len_q;
    cmd_o.cfg.nh_data       = nh_data_q;
    cmd_o.cfg.nh_pilot      = nh_pilot_q;
    cmd_o.cfg.half_spacing  = half_spacing_q;
    cmd_o.update.valid      = (cmd_op_i == ChanSteer);
    cmd_o.update.from_loop  = 1'b0;
    cmd_o.update.carr_fcw   = carr_fcw_q;
    cmd_o.update.code_fcw   = code_fcw_q;
    cmd_o.update.slew_chips = slew_chips_q;
    cmd_o.update.slew_frac  = slew_frac_q;
    cmd_o.update.coh_valid  = coh_q[3];
    cmd_o.update.coh        = coh_e'(coh_q[2:0]);
    cmd_o.update.sec_phase  = coh_q[8:4];
    cmd_o.update.sec_valid  = coh_q[9];
  end

  assign cmd_valid_o = cmd_valid_i;

  // read back
  logic [31:0] read_data;
  logic [31:0] rdata_q;

  always_comb begin
    read_data = '0;
    unique case (reg_i.addr)
      reg_word(RegChSig):         read_data[4:0] = sig_q;
      reg_word(RegChCode0):       read_data[26:0] = code0_q;
      reg_word(RegChCode1):       read_data[26:0] = code1_q;
      reg_word(RegChCode2):       read_data[12:0] = code2_q;
      reg_word(RegChCodeLen):     read_data[ChipWidth-1:0] = code_len_q;
      reg_word(RegChShortLen):    read_data[ChipWidth-1:0] = short_len_q;
      reg_word(RegChNhData):      read_data[SecPeriod-1:0] = nh_data_q;
      reg_word(RegChNhPilot):     read_data[SecPeriod-1:0] = nh_pilot_q;
      reg_word(RegChHalfSpacing): read_data = half_spacing_q;
      reg_word(RegChCarrFcw):     read_data = carr_fcw_q;
      reg_word(RegChCodeFcw):     read_data = code_fcw_q;
      reg_word(RegChSlewChips):   read_data = slew_chips_q;
      reg_word(RegChSlewFrac):    read_data = slew_frac_q;
      reg_word(RegChCoh):         read_data[9:0] = coh_q;
      default:                    ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (reg_i.read) begin
      rdata_q <= read_data;
    end
  end

  assign reg_rdata_o = rdata_q;

  `CPH_ASSERT(ReadOrWrite, !(reg_i.read && reg_i.write))
  `CPH_ASSERT(NoWriteWithCommand, cmd_valid_i |-> !reg_i.write)

endmodule
