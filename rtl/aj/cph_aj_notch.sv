`include "cph_assert.svh"

module cph_aj_notch
  import cph_aj_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           frame_i,
    input  index_t                                         frame_index_i,
    input  frame_ctrl_t                                    frame_ctrl_i,
    input  band_cfg_t      [NumBands-1:0]                  cfg_i,
    input  blank_out_t     [NumBands-1:0]                  in_i,
    output notch_out_t     [NumBands-1:0]                  out_o,
    output notch_event_t                                   event_o,
    output logic           [NumBands-1:0][NumSections-1:0] engaged_o,
    output first_section_t [NumBands-1:0]                  first_o,
    output notch_stats_t   [NumBands-1:0]                  stats_o
);

  // the event base follows the first visit of a frame to the stage before the engage decision
  localparam int unsigned BaseDelay = 7;
  localparam int unsigned EventOffset = Latency + 1 - NotchLag;

  typedef logic [1:0] position_t;

  typedef struct packed {
    logic      window_last;
    logic      parity;
    band_t     band;
    position_t position;
    section_t  section;
  } tag_t;

  localparam int unsigned TagWidth = $bits(tag_t);
  localparam band_t LastBand = band_t'(NumBands - 1);
  localparam position_t LastPosition = position_t'(NumSections - 1);

  // section state, written back by the datapath only
  // The fields sit in flops rather than a register file, because they are written back at four
  // different stages and reset must clear them.
  zero_t                              zero_q          [NumNotches];
  predictor_t                         t_q             [NumNotches];
  notch_iq_t                          t2_q            [NumNotches];
  notch_iq_t                          v1_q            [NumNotches];
  logic           [EnvelopeWidth-1:0] ain_q           [NumNotches];
  logic           [EnvelopeWidth-1:0] aout_q          [NumNotches];
  logic           [   NumNotches-1:0] en_q;
  logic           [   DwellWidth-1:0] dwell_q         [NumNotches];

  // section inputs, last section outputs by frame parity, output port
  section_in_t                        input_q         [  NumBands] [NumSections];
  notch_out_t                         out_buffer_q    [         2] [   NumBands];
  notch_out_t     [     NumBands-1:0] out_q;
  logic                               parity_q;

  // events and statistics
  logic           [    BaseDelay-1:0] base_load_q;
  index_t                             frame_index_q;
  index_t                             event_base_q;
  notch_event_t                       event_q;
  notch_stats_t   [     NumBands-1:0] stats_q;

  // visit sequencer
  logic                               start_q;
  logic                               run_q;
  band_t                              band_q;
  position_t                          position_q;
  logic                               visit_valid;
  band_t                              visit_band;
  position_t                          visit_position;
  section_t                           visit_section;
  band_cfg_t                          visit_cfg;
  tag_t                               visit_tag;
  section_state_t                     visit_state;

  // datapath results
  logic                               hist_valid;
  logic           [     TagWidth-1:0] hist_tag_bits;
  tag_t                               hist_tag;
  zero_t                              hist_zero;
  notch_iq_t                          hist_t2;
  notch_iq_t                          hist_v1;
  logic                               out_valid;
  logic           [     TagWidth-1:0] out_tag_bits;
  tag_t                               out_tag;
  section_in_t                        out_sample;
  logic           [EnvelopeWidth-1:0] ain_next;
  logic                               aout_valid;
  logic           [     TagWidth-1:0] aout_tag_bits;
  tag_t                               aout_tag;
  logic           [EnvelopeWidth-1:0] aout_next;
  logic                               engage_valid;
  logic           [     TagWidth-1:0] engage_tag_bits;
  tag_t                               engage_tag;
  predictor_t                         t_next;
  logic                               en_next;
  logic           [   DwellWidth-1:0] dwell_next;
  logic                               engage_event;
  logic                               release_event;

  // Sections of a band are visited from the last one down, so that section k reads what section
  // k - 1 wrote in the previous frame before this frame's output replaces it.
  assign visit_valid    = start_q || run_q;
  assign visit_band     = start_q ? '0 : band_q;
  assign visit_position = start_q ? LastPosition : position_q;
  assign visit_section  = section_t'(visit_band * NumSections) + section_t'(visit_position);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q    <= 1'b0;
      run_q      <= 1'b0;
      band_q     <= '0;
      position_q <= '0;
    end else begin
      start_q <= frame_i;
      if (start_q) begin
        run_q      <= 1'b1;
        band_q     <= '0;
        position_q <= LastPosition - 1'b1;
      end else if (run_q) begin
        if (position_q == '0) begin
          run_q      <= band_q != LastBand;
          band_q     <= band_q + 1'b1;
          position_q <= LastPosition;
        end else begin
          position_q <= position_q - 1'b1;
        end
      end
    end
  end

  // state read
  assign visit_cfg = cfg_i[visit_band];

  always_comb begin
    visit_tag.window_last = frame_ctrl_i.window_last;
    visit_tag.parity      = parity_q;
    visit_tag.band        = visit_band;
    visit_tag.position    = visit_position;
    visit_tag.section     = visit_section;

    visit_state.z         = zero_q[visit_section];
    visit_state.t         = t_q[visit_section];
    visit_state.t2        = t2_q[visit_section];
    visit_state.v1        = v1_q[visit_section];
    visit_state.ain       = ain_q[visit_section];
    visit_state.aout      = aout_q[visit_section];
    visit_state.en        = en_q[visit_section];
    visit_state.dwell     = dwell_q[visit_section];
  end

  cph_aj_notch_datapath #(
      .TagWidth(TagWidth)
  ) u_datapath (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (visit_valid),
      .tag_i         (visit_tag),
      .active_i      (visit_cfg.ctrl.notch_en[visit_position]),
      .in_i          (input_q[visit_band][visit_position]),
      .state_i       (visit_state),
      .cfg_i         (visit_cfg),
      .hist_valid_o  (hist_valid),
      .hist_tag_o    (hist_tag_bits),
      .zero_o        (hist_zero),
      .t2_o          (hist_t2),
      .v1_o          (hist_v1),
      .out_valid_o   (out_valid),
      .out_tag_o     (out_tag_bits),
      .out_o         (out_sample),
      .ain_o         (ain_next),
      .aout_valid_o  (aout_valid),
      .aout_tag_o    (aout_tag_bits),
      .aout_o        (aout_next),
      .engage_valid_o(engage_valid),
      .engage_tag_o  (engage_tag_bits),
      .t_o           (t_next),
      .en_o          (en_next),
      .dwell_o       (dwell_next),
      .engage_o      (engage_event),
      .release_o     (release_event)
  );

  assign hist_tag   = tag_t'(hist_tag_bits);
  assign out_tag    = tag_t'(out_tag_bits);
  assign aout_tag   = tag_t'(aout_tag_bits);
  assign engage_tag = tag_t'(engage_tag_bits);

  // state write-back, each field group at its own stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumNotches; s++) begin
        zero_q[s]  <= '0;
        t_q[s]     <= '0;
        t2_q[s]    <= '0;
        v1_q[s]    <= '0;
        ain_q[s]   <= '0;
        aout_q[s]  <= '0;
        dwell_q[s] <= '0;
      end
      en_q <= '0;
    end else begin
      if (hist_valid) begin
        zero_q[hist_tag.section] <= hist_zero;
        t2_q[hist_tag.section]   <= hist_t2;
        v1_q[hist_tag.section]   <= hist_v1;
      end
      if (out_valid) begin
        ain_q[out_tag.section] <= ain_next;
      end
      if (aout_valid) begin
        aout_q[aout_tag.section] <= aout_next;
      end
      if (engage_valid) begin
        t_q[engage_tag.section]     <= t_next;
        en_q[engage_tag.section]    <= en_next;
        dwell_q[engage_tag.section] <= dwell_next;
      end
    end
  end

  // section inputs and the output port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumBands; n++) begin
        for (int k = 0; k < NumSections; k++) begin
          input_q[n][k] <= '0;
        end
        out_buffer_q[0][n] <= '0;
        out_buffer_q[1][n] <= '0;
      end
      out_q    <= '0;
      parity_q <= 1'b0;
    end else begin
      if (start_q) begin
        for (int n = 0; n < NumBands; n++) begin
          input_q[n][0].sample.i <= NotchWidth'(in_i[n].sample.i) <<< NotchFrac;
          input_q[n][0].sample.q <= NotchWidth'(in_i[n].sample.q) <<< NotchFrac;
          input_q[n][0].blank    <= in_i[n].blank;
          input_q[n][0].prev_en  <= 1'b1;
        end
      end

      if (out_valid) begin
        if (out_tag.position == LastPosition) begin
          out_buffer_q[out_tag.parity][out_tag.band].sample <= out_sample.sample;
          out_buffer_q[out_tag.parity][out_tag.band].blank  <= out_sample.blank;
        end else begin
          input_q[out_tag.band][out_tag.position+1'b1] <= out_sample;
        end
      end

      // frame f presents what the last sections wrote in frame f - 2, under the same parity
      if (frame_i) begin
        parity_q <= !parity_q;
        for (int n = 0; n < NumBands; n++) begin
          out_q[n] <= out_buffer_q[!parity_q][n];
        end
      end
    end
  end

  assign out_o = out_q;

  // events and statistics
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_load_q   <= '0;
      frame_index_q <= '0;
      event_base_q  <= '0;
      event_q       <= '0;
      stats_q       <= '0;
    end else begin
      base_load_q <= {base_load_q[BaseDelay-2:0], start_q};
      if (start_q) begin
        frame_index_q <= frame_index_i;
      end
      if (base_load_q[BaseDelay-1]) begin
        event_base_q <= frame_index_q;
      end

      event_q.valid <= 1'b0;
      if (engage_event || release_event) begin
        event_q.valid   <= 1'b1;
        event_q.engage  <= engage_event;
        event_q.section <= engage_tag.section;
        event_q.z       <= zero_q[engage_tag.section];
        event_q.index   <= event_base_q + index_t'(EventOffset) - index_t'(engage_tag.position);
      end

      if (hist_valid && hist_tag.window_last) begin
        stats_q[hist_tag.band].z[hist_tag.position] <= hist_zero;
      end
      if (engage_valid && engage_tag.window_last) begin
        stats_q[engage_tag.band].engaged[engage_tag.position] <= en_next;
      end
    end
  end

  assign event_o = event_q;
  assign stats_o = stats_q;

  // section 0 handed to the blanker
  // Each part loads one cycle after its write-back, so the rounding has a cycle of its own. The
  // blanker of the next frame reads z and en while they still hold this frame's values.
  first_section_t [NumBands-1:0] first_q;
  logic           [NumBands-1:0] first_zero_load_q;
  logic           [NumBands-1:0] first_en_load_q;
  logic                          hist_parity_q;
  logic                          engage_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q           <= '0;
      first_zero_load_q <= '0;
      first_en_load_q   <= '0;
      hist_parity_q     <= 1'b0;
      engage_parity_q   <= 1'b0;
    end else begin
      hist_parity_q   <= hist_tag.parity;
      engage_parity_q <= engage_tag.parity;
      for (int n = 0; n < NumBands; n++) begin
        first_zero_load_q[n] <= hist_valid && hist_tag.section == section_t'(n * NumSections);
        first_en_load_q[n]   <= engage_valid && engage_tag.section == section_t'(n * NumSections);
        if (first_zero_load_q[n]) begin
          first_q[n].z.i      <= round_coef(zero_q[n*NumSections].i);
          first_q[n].z.q      <= round_coef(zero_q[n*NumSections].q);
          first_q[n].z_parity <= hist_parity_q;
        end
        if (first_en_load_q[n]) begin
          first_q[n].en        <= en_q[n*NumSections];
          first_q[n].en_parity <= engage_parity_q;
        end
      end
    end
  end

  assign first_o = first_q;

  for (genvar n = 0; n < NumBands; n++) begin : g_band
    for (genvar k = 0; k < NumSections; k++) begin : g_section
      assign engaged_o[n][k] = en_q[n*NumSections+k];
    end
  end

  logic unused;
  assign unused = ^{frame_ctrl_i.commit, frame_ctrl_i.load_gain, frame_ctrl_i.window_restart,
                    frame_ctrl_i.window_shift,
                    out_tag.window_last, aout_tag.window_last, aout_tag.parity};

  // frame and write-back checks
`ifndef SYNTHESIS
  logic [NumNotches-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int s = 0; s < NumNotches; s++) begin
        if (visit_valid && visit_section == section_t'(s)) begin
          pending_q[s] <= 1'b1;
        end else if (engage_valid && engage_tag.section == section_t'(s)) begin
          pending_q[s] <= 1'b0;
        end
      end
    end
  end

  `CPH_ASSERT(write_back_before_read, visit_valid |-> !pending_q[visit_section])
  `CPH_ASSERT(write_back_after_read, engage_valid |-> pending_q[engage_tag.section])
  `CPH_ASSERT(write_back_in_time, visit_valid |-> ##8 engage_valid && engage_tag.section == $past
                                  (visit_section, 8))
`endif

  `CPH_ASSERT(frame_spacing,
              frame_i |-> !start_q && (!run_q || (band_q == LastBand && position_q == '0)))
  `CPH_ASSERT(visit_in_range, visit_valid |-> visit_band <= LastBand)
  `CPH_ASSERT(base_with_first_visit,
              base_load_q[BaseDelay-1] |-> $past
              (aout_valid && aout_tag.band == '0 && aout_tag.position == LastPosition))
  `CPH_ASSERT(
      out_buffer_free,
      frame_i && out_valid && out_tag.position == LastPosition |-> out_tag.parity == parity_q)
  `CPH_ASSERT(one_event_per_cycle, !(engage_event && release_event))
  `CPH_ASSERT(first_en_after_zero, first_zero_load_q != '0 |-> ##4 first_en_load_q == $past
                                   (first_zero_load_q, 4))
  `CPH_ASSERT(first_parts_same_frame, first_en_load_q != '0 |-> engage_parity_q == $past
                                      (hist_parity_q, 4))
  `CPH_ASSERT_KNOWN(event_valid_known, event_o.valid)
  `CPH_ASSERT_KNOWN(engaged_known, engaged_o)

endmodule
