module cph_code_step
  import cph_pkg::*;
#(
    parameter bit EnableL2c = 1'b1,
    parameter bit EnableL5  = 1'b1
) (
    input  sig_e              sig_i,
    input  logic              cl_i,
    input  logic       [26:0] sr_i,
    input  logic       [26:0] alt_i,
    input  logic              reload_i,
    input  logic              short_i,
    input  logic       [26:0] load_sr_i,
    input  logic       [12:0] load_alt_i,
    output chip_pair_t        chip_o,
    output chip_pair_t        chip_after_o,
    output logic       [26:0] sr_o,
    output logic       [26:0] alt_o
);

  localparam int unsigned Sr1Width = 14;
  localparam int unsigned Sr2Width = 13;
  localparam int unsigned Sr3Width = 13;

  // L2C modular taps, split at the SR1/SR2 boundary
  localparam logic [Sr1Width-1:0] L2cMask1 = 14'b00_1001_0100_1000;
  localparam logic [Sr2Width-1:0] L2cMask2 = 13'b0_0111_1001_0101;

  logic ca_mode;
  logic l2c_mode;
  logic l5_mode;

  assign ca_mode = sig_i == SigCa;

  if (EnableL2c) begin : gen_l2c_mode
    assign l2c_mode = sig_i == SigL2c;
  end else begin : gen_no_l2c_mode
    assign l2c_mode = 1'b0;
  end

  if (EnableL5) begin : gen_l5_mode
    assign l5_mode = sig_i == SigL5;
  end else begin : gen_no_l5_mode
    assign l5_mode = 1'b0;
  end

  // Fibonacci feedback taps, stage k at bit k-1
  localparam logic [Sr1Width-1:0] G1Taps = 14'b00_0010_0000_0100;
  localparam logic [Sr2Width-1:0] G2Taps = 13'b0_0011_1010_0110;
  localparam logic [Sr1Width-1:0] XaTaps = 14'b01_1011_0000_0000;
  localparam logic [Sr2Width-1:0] XbTaps = 13'b1_1000_1110_1101;

  // output taps: C/A stage 10, L5 stage 13, L2C stage 27
  function automatic chip_pair_t output_taps(logic [26:0] sr, logic xbq_out, logic cl, logic ca,
                                             logic l2c, logic l5);
    chip_pair_t chip;
    chip = '0;
    if (ca) begin
      chip.data.en   = 1'b1;
      chip.data.sign = sr[9] ^ sr[Sr1Width+9];
    end
    if (l2c) begin
      chip.data.en    = !cl;
      chip.data.sign  = !cl && sr[26];
      chip.pilot.en   = cl;
      chip.pilot.sign = cl && sr[26];
    end
    if (l5) begin
      chip.data.en    = 1'b1;
      chip.data.sign  = sr[12] ^ sr[Sr1Width+12];
      chip.pilot.en   = 1'b1;
      chip.pilot.sign = sr[12] ^ xbq_out;
    end
    return chip;
  endfunction

  logic [Sr1Width-1:0] sr1;
  logic [Sr2Width-1:0] sr2;
  logic [Sr1Width-1:0] sr1_shift;
  logic [Sr2Width-1:0] sr2_shift;
  logic                sr1_in;
  logic                sr2_in;
  logic                stage27;

  assign sr1 = sr_i[Sr1Width-1:0];
  assign sr2 = sr_i[26:Sr1Width];
  assign stage27 = sr2[Sr2Width-1];

  // SR1 and SR2, joined by the connect control in L2C
  always_comb begin
    sr1_in = 1'b0;
    sr2_in = 1'b0;
    if (ca_mode) begin
      sr1_in = ^(sr1 & G1Taps);
      sr2_in = ^(sr2 & G2Taps);
    end
    if (l5_mode) begin
      sr1_in = ^(sr1 & XaTaps);
      sr2_in = ^(sr2 & XbTaps);
    end
    if (l2c_mode) begin
      sr1_in = stage27;
      sr2_in = sr1[Sr1Width-1];
    end
  end

  always_comb begin
    sr1_shift = {sr1[Sr1Width-2:0], sr1_in};
    sr2_shift = {sr2[Sr2Width-2:0], sr2_in};
    if (l2c_mode && stage27) begin
      sr1_shift = sr1_shift ^ L2cMask1;
      sr2_shift = sr2_shift ^ L2cMask2;
    end
  end

  // SR3 holds XBQ
  logic [Sr3Width-1:0] sr3;
  logic [Sr3Width-1:0] sr3_next;

  assign sr3 = alt_i[Sr3Width-1:0];

  if (EnableL5) begin : gen_sr3
    assign sr3_next = reload_i ? load_alt_i : {sr3[Sr3Width-2:0], ^(sr3 & XbTaps)};
  end else begin : gen_no_sr3
    logic unused_load_alt;
    assign unused_load_alt = ^load_alt_i;
    assign sr3_next = '0;
  end

  // reloads and the L2C component swap
  logic [26:0] active_next;

  always_comb begin
    active_next = {sr2_shift, sr1_shift};
    if (reload_i) begin
      active_next = load_sr_i;
    end else if (l5_mode && short_i) begin
      active_next[Sr1Width-1:0] = load_sr_i[Sr1Width-1:0];
    end
  end

  always_comb begin
    sr_o  = active_next;
    alt_o = alt_i;
    if (l5_mode) begin
      alt_o = {{(27 - Sr3Width) {1'b0}}, sr3_next};
    end
    if (l2c_mode) begin
      sr_o  = alt_i;
      alt_o = active_next;
    end
  end

  assign chip_o = output_taps(sr_i, sr3[Sr3Width-1], cl_i, ca_mode, l2c_mode, l5_mode);
  assign chip_after_o = output_taps(sr_o, sr3_next[Sr3Width-1], !cl_i, ca_mode, l2c_mode, l5_mode);

endmodule
