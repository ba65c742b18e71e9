`include "cph_assert.svh"

module cph_aj_top
  import cph_aj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        adc_strobe_i,
    input logic [23:0] adc_l1_i,
    input logic [23:0] adc_l2_i,
    input logic [23:0] adc_l5_i,

    output logic       sample_strobe_o,
    output logic [7:0] sample_l1_o,
    output logic [7:0] sample_l2_o,
    output logic [7:0] sample_l5_o,

    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [            31:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [            31:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output logic irq_o
);

  logic                                         rst_n;
  adc_iq_t      [   NumBands-1:0]               adc;
  band_cfg_t    [   NumBands-1:0]               cfg;
  frame_ctrl_t                                  frame_ctrl;
  logic                                         frame;
  index_t                                       frame_index;
  logic                                         overrun;
  adc_iq_t      [   NumBands-1:0]               in_sample;
  logic         [   NumBands-1:0]               in_clipped;
  in_stats_t    [   NumBands-1:0]               in_stats;
  blank_out_t   [   NumBands-1:0]               blank_out;
  logic         [   NumBands-1:0]               continuous;
  logic         [   NumBands-1:0]               post_active;
  first_section_t [NumBands-1:0]                first;
  blank_stats_t [   NumBands-1:0]               blank_stats;
  notch_out_t   [   NumBands-1:0]               notch_out;
  notch_event_t                                 notch_event;
  logic         [   NumBands-1:0][NumSections-1:0] engaged;
  notch_stats_t [   NumBands-1:0]               notch_stats;
  out_iq_t      [   NumBands-1:0]               out_sample;
  index_t                                       out_count;
  logic         [   NumBands-1:0][GainWidth-1:0] gain;
  quant_stats_t [   NumBands-1:0]               quant_stats;

  cph_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign adc[0] = adc_l1_i;
  assign adc[1] = adc_l2_i;
  assign adc[2] = adc_l5_i;

  cph_aj_in u_in (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .adc_strobe_i  (adc_strobe_i),
      .adc_i         (adc),
      .cfg_i         (cfg),
      .frame_ctrl_i  (frame_ctrl),
      .post_active_i (post_active),
      .frame_o       (frame),
      .frame_index_o (frame_index),
      .overrun_o     (overrun),
      .sample_o      (in_sample),
      .clipped_o     (in_clipped),
      .stats_o       (in_stats)
  );

  cph_aj_blank u_blank (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .frame_i     (frame),
      .frame_ctrl_i(frame_ctrl),
      .cfg_i       (cfg),
      .sample_i    (in_sample),
      .clipped_i   (in_clipped),
      .first_i     (first),
      .out_o       (blank_out),
      .post_active_o(post_active),
      .continuous_o(continuous),
      .stats_o     (blank_stats)
  );

  cph_aj_notch u_notch (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .frame_i      (frame),
      .frame_index_i(frame_index),
      .frame_ctrl_i (frame_ctrl),
      .cfg_i        (cfg),
      .in_i         (blank_out),
      .out_o        (notch_out),
      .event_o      (notch_event),
      .engaged_o    (engaged),
      .first_o      (first),
      .stats_o      (notch_stats)
  );

  cph_aj_quant u_quant (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .frame_i        (frame),
      .frame_ctrl_i   (frame_ctrl),
      .cfg_i          (cfg),
      .in_i           (notch_out),
      .sample_strobe_o(sample_strobe_o),
      .sample_o       (out_sample),
      .out_count_o    (out_count),
      .gain_o         (gain),
      .stats_o        (quant_stats)
  );

  assign sample_l1_o = out_sample[0];
  assign sample_l2_o = out_sample[1];
  assign sample_l5_o = out_sample[2];

  cph_aj_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .paddr_i      (paddr_i),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .irq_o        (irq_o),
      .frame_i      (frame),
      .frame_index_i(frame_index),
      .overrun_i    (overrun),
      .cfg_o        (cfg),
      .frame_ctrl_o (frame_ctrl),
      .in_stats_i   (in_stats),
      .blank_stats_i(blank_stats),
      .continuous_i (continuous),
      .notch_stats_i(notch_stats),
      .event_i      (notch_event),
      .engaged_i    (engaged),
      .quant_stats_i(quant_stats),
      .gain_i       (gain),
      .out_count_i  (out_count)
  );

endmodule
