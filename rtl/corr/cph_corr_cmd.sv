`include "cph_assert.svh"

module cph_corr_cmd
  import cph_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               cmd_valid_i,
    input  slot_t                              cmd_slot_i,
    input  chan_cmd_t                          cmd_i,
    input  logic                               post_valid_i,
    input  slot_t                              post_slot_i,
    input  loop_post_t                         post_i,
    input  logic                               visit_valid_i,
    input  slot_t                              visit_slot_i,
    input  logic                               visit_apply_i,
    input  slot_t                              read_slot_i,
    input  logic                               code_read_i,
    input  slot_t                              code_slot_i,
    output logic          [NumSlots-1:0]       enable_o,
    output band_e         [NumSlots-1:0]       band_o,
    output logic          [NumSlots-1:0]       rec_en_o,
    output logic          [        31:0]       half_spacing_o,
    output logic          [        31:0]       carr_fcw_o,
    output logic          [        31:0]       code_fcw_o,
    output update_t                            update_o,
    output slot_cfg_t                          code_cfg_o,
    output logic          [NumSlots-1:0]       restart_o,
    output logic          [NumSlots-1:0]       kill_o,
    output update_flags_t [NumSlots-1:0]       pending_o,
    output gen_t          [NumSlots-1:0]       gen_o,
    output logic          [NumSlots-1:0]       loop_mode_o,
    output logic          [NumSlots-1:0][15:0] replaced_o
);

  // slot flags
  logic          [NumSlots-1:0]       enable_q;
  logic          [NumSlots-1:0]       enable_d;
  band_e         [NumSlots-1:0]       band_q;
  band_e         [NumSlots-1:0]       band_d;
  logic          [NumSlots-1:0]       rec_en_q;
  logic          [NumSlots-1:0]       rec_en_d;
  logic          [NumSlots-1:0]       restart_q;
  logic          [NumSlots-1:0]       restart_d;
  update_flags_t [NumSlots-1:0]       pending_q;
  update_flags_t [NumSlots-1:0]       pending_d;
  gen_t          [NumSlots-1:0]       gen_q;
  gen_t          [NumSlots-1:0]       gen_d;
  logic          [NumSlots-1:0]       loop_mode_q;
  logic          [NumSlots-1:0]       loop_mode_d;
  logic          [NumSlots-1:0][15:0] replaced_q;
  logic          [NumSlots-1:0][15:0] replaced_d;

  logic          [NumSlots-1:0]       cmd_hit;
  logic          [NumSlots-1:0]       restart_hit;
  logic          [NumSlots-1:0]       post_ok;
  update_flags_t                      host_flags;
  update_flags_t                      loop_flags;

  always_comb begin
    host_flags.valid     = 1'b1;
    host_flags.from_loop = 1'b0;
    host_flags.coh_valid = cmd_i.update.coh_valid;
    host_flags.sec_valid = cmd_i.update.sec_valid;

    loop_flags.valid     = 1'b1;
    loop_flags.from_loop = 1'b1;
    loop_flags.coh_valid = post_i.coh_valid;
    loop_flags.sec_valid = post_i.sec_valid;
  end

  always_comb begin
    enable_d    = enable_q;
    band_d      = band_q;
    rec_en_d    = rec_en_q;
    restart_d   = restart_q;
    pending_d   = pending_q;
    gen_d       = gen_q;
    loop_mode_d = loop_mode_q;
    replaced_d  = replaced_q;

    for (int s = 0; s < NumSlots; s++) begin
      cmd_hit[s] = cmd_valid_i && cmd_slot_i == slot_t'(s);
      restart_hit[s] = cmd_hit[s] && (cmd_i.op == ChanOpen || cmd_i.op == ChanClose);

      // the first stage of an epoch visit consumes the post before any new write of this cycle
      if (visit_valid_i && visit_slot_i == slot_t'(s)) begin
        restart_d[s] = 1'b0;
        if (visit_apply_i) begin
          pending_d[s].valid = 1'b0;
        end
      end

      post_ok[s] = post_valid_i && post_slot_i == slot_t'(s) && !cmd_hit[s] && loop_mode_q[s] &&
                   post_i.gen == gen_q[s] && !(pending_d[s].valid && !pending_d[s].from_loop);

      if (cmd_hit[s]) begin
        unique case (cmd_i.op)
          ChanOpen: begin
            enable_d[s]        = 1'b1;
            band_d[s]          = cmd_i.cfg.band;
            rec_en_d[s]        = cmd_i.cfg.rec_en;
            pending_d[s].valid = 1'b0;
            restart_d[s]       = 1'b1;
            loop_mode_d[s]     = 1'b0;
            gen_d[s]           = gen_q[s] + 1'b1;
          end
          ChanClose: begin
            enable_d[s]        = 1'b0;
            pending_d[s].valid = 1'b0;
            restart_d[s]       = 1'b1;
            loop_mode_d[s]     = 1'b0;
            gen_d[s]           = gen_q[s] + 1'b1;
          end
          ChanSteer: begin
            if (pending_d[s].valid && !pending_d[s].from_loop) begin
              replaced_d[s] = replaced_q[s] + 1'b1;
            end
            pending_d[s] = host_flags;
            gen_d[s]     = gen_q[s] + 1'b1;
          end
          ChanLoopsOn: begin
            loop_mode_d[s] = 1'b1;
            gen_d[s]       = gen_q[s] + 1'b1;
          end
          ChanLoopsOff: begin
            loop_mode_d[s] = 1'b0;
            if (pending_d[s].from_loop) begin
              pending_d[s].valid = 1'b0;
            end
            gen_d[s] = gen_q[s] + 1'b1;
          end
          default: ;
        endcase
      end else if (post_ok[s]) begin
        pending_d[s] = loop_flags;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= '0;
      band_q      <= {NumSlots{BandL1}};
      rec_en_q    <= '0;
      restart_q   <= '0;
      pending_q   <= '0;
      gen_q       <= '0;
      loop_mode_q <= '0;
      replaced_q  <= '0;
    end else begin
      enable_q    <= enable_d;
      band_q      <= band_d;
      rec_en_q    <= rec_en_d;
      restart_q   <= restart_d;
      pending_q   <= pending_d;
      gen_q       <= gen_d;
      loop_mode_q <= loop_mode_d;
      replaced_q  <= replaced_d;
    end
  end

  // Words that a visit reads in its first stage are read one cycle ahead and written by commands
  // in that same cycle, so these register files forward the written word.
  typedef struct packed {
    logic [31:0] half_spacing;
    logic [31:0] carr_fcw;
    logic [31:0] code_fcw;
  } open_word_t;

  typedef struct packed {
    logic [31:0]        carr_fcw;
    logic [31:0]        code_fcw;
    logic signed [31:0] slew_chips;
    logic [31:0]        slew_frac;
    coh_e               coh;
    sec_t               sec_phase;
  } host_word_t;

  typedef struct packed {
    logic [31:0] carr_fcw;
    logic [31:0] code_fcw;
    coh_e        coh;
    sec_t        sec_phase;
  } loop_word_t;

  logic       open_we;
  logic       host_we;
  logic       loop_we;
  open_word_t open_wdata;
  open_word_t open_rdata;
  host_word_t host_wdata;
  host_word_t host_rdata;
  loop_word_t loop_wdata;
  loop_word_t loop_rdata;

  assign open_we = cmd_valid_i && cmd_i.op == ChanOpen;
  assign host_we = cmd_valid_i && cmd_i.op == ChanSteer;
  assign loop_we = |post_ok;

  always_comb begin
    open_wdata.half_spacing = cmd_i.cfg.half_spacing;
    open_wdata.carr_fcw     = cmd_i.update.carr_fcw;
    open_wdata.code_fcw     = cmd_i.update.code_fcw;

    host_wdata.carr_fcw     = cmd_i.update.carr_fcw;
    host_wdata.code_fcw     = cmd_i.update.code_fcw;
    host_wdata.slew_chips   = cmd_i.update.slew_chips;
    host_wdata.slew_frac    = cmd_i.update.slew_frac;
    host_wdata.coh          = cmd_i.update.coh;
    host_wdata.sec_phase    = cmd_i.update.sec_phase;

    loop_wdata.carr_fcw     = post_i.carr_fcw;
    loop_wdata.code_fcw     = post_i.code_fcw;
    loop_wdata.coh          = post_i.coh;
    loop_wdata.sec_phase    = post_i.sec_offset;
  end

  cph_ram_1r1w #(
      .Width     ($bits(open_word_t)),
      .Depth     (NumSlots),
      .WriteFirst(1'b1)
  ) u_open_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (1'b1),
      .raddr_i(read_slot_i),
      .rdata_o(open_rdata),
      .we_i   (open_we),
      .waddr_i(cmd_slot_i),
      .wdata_i(open_wdata)
  );

  cph_ram_1r1w #(
      .Width     ($bits(host_word_t)),
      .Depth     (NumSlots),
      .WriteFirst(1'b1)
  ) u_host_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (1'b1),
      .raddr_i(read_slot_i),
      .rdata_o(host_rdata),
      .we_i   (host_we),
      .waddr_i(cmd_slot_i),
      .wdata_i(host_wdata)
  );

  cph_ram_1r1w #(
      .Width     ($bits(loop_word_t)),
      .Depth     (NumSlots),
      .WriteFirst(1'b1)
  ) u_loop_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (1'b1),
      .raddr_i(read_slot_i),
      .rdata_o(loop_rdata),
      .we_i   (loop_we),
      .waddr_i(post_slot_i),
      .wdata_i(loop_wdata)
  );

  // the visit picks the word of the post that is pending when it samples the flags
  update_flags_t visit_flags;

  assign visit_flags = (visit_slot_i <= slot_t'(NumSlots - 1)) ? pending_q[visit_slot_i] : '0;

  always_comb begin
    update_o           = '0;
    update_o.valid     = visit_flags.valid;
    update_o.from_loop = visit_flags.from_loop;
    update_o.coh_valid = visit_flags.coh_valid;
    update_o.sec_valid = visit_flags.sec_valid;
    if (visit_flags.from_loop) begin
      update_o.carr_fcw  = loop_rdata.carr_fcw;
      update_o.code_fcw  = loop_rdata.code_fcw;
      update_o.coh       = loop_rdata.coh;
      update_o.sec_phase = loop_rdata.sec_phase;
    end else begin
      update_o.carr_fcw   = host_rdata.carr_fcw;
      update_o.code_fcw   = host_rdata.code_fcw;
      update_o.slew_chips = host_rdata.slew_chips;
      update_o.slew_frac  = host_rdata.slew_frac;
      update_o.coh        = host_rdata.coh;
      update_o.sec_phase  = host_rdata.sec_phase;
    end
  end

  assign half_spacing_o = open_rdata.half_spacing;
  assign carr_fcw_o     = open_rdata.carr_fcw;
  assign code_fcw_o     = open_rdata.code_fcw;

  // Code settings are read for the code generator request in the next cycle. An OPEN written in
  // the cycle of that read discards the visit, so the word needs no forwarding.
  typedef struct packed {
    sig_e                 sig;
    logic [26:0]          code0;
    logic [26:0]          code1;
    logic [12:0]          code2;
    chip_t                code_len;
    chip_t                short_len;
    logic [SecPeriod-1:0] nh_data;
    logic [SecPeriod-1:0] nh_pilot;
  } code_word_t;

  code_word_t code_wdata;
  code_word_t code_rdata;

  always_comb begin
    code_wdata.sig       = cmd_i.cfg.sig;
    code_wdata.code0     = cmd_i.cfg.code0;
    code_wdata.code1     = cmd_i.cfg.code1;
    code_wdata.code2     = cmd_i.cfg.code2;
    code_wdata.code_len  = cmd_i.cfg.code_len;
    code_wdata.short_len = cmd_i.cfg.short_len;
    code_wdata.nh_data   = cmd_i.cfg.nh_data;
    code_wdata.nh_pilot  = cmd_i.cfg.nh_pilot;
  end

  cph_ram_1r1w #(
      .Width($bits(code_word_t)),
      .Depth(NumSlots)
  ) u_code_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (code_read_i),
      .raddr_i(code_slot_i),
      .rdata_o(code_rdata),
      .we_i   (open_we),
      .waddr_i(cmd_slot_i),
      .wdata_i(code_wdata)
  );

  always_comb begin
    code_cfg_o           = '0;
    code_cfg_o.sig       = code_rdata.sig;
    code_cfg_o.code0     = code_rdata.code0;
    code_cfg_o.code1     = code_rdata.code1;
    code_cfg_o.code2     = code_rdata.code2;
    code_cfg_o.code_len  = code_rdata.code_len;
    code_cfg_o.short_len = code_rdata.short_len;
    code_cfg_o.nh_data   = code_rdata.nh_data;
    code_cfg_o.nh_pilot  = code_rdata.nh_pilot;
  end

  assign enable_o    = enable_q;
  assign band_o      = band_q;
  assign rec_en_o    = rec_en_q;
  assign restart_o   = restart_q;
  assign kill_o      = restart_q | restart_hit;
  assign pending_o   = pending_q;
  assign gen_o       = gen_q;
  assign loop_mode_o = loop_mode_q;
  assign replaced_o  = replaced_q;

  logic unused_cmd;
  assign unused_cmd = ^{
    cmd_i.chan,
    cmd_i.cfg.enable,
    cmd_i.update.valid,
    cmd_i.update.from_loop,
    post_i.chan,
    post_i.valid
  };

  `CPH_ASSERT(cmd_slot_range, cmd_valid_i |-> cmd_slot_i <= slot_t'(NumSlots - 1))
  `CPH_ASSERT(post_slot_range, post_valid_i |-> post_slot_i <= slot_t'(NumSlots - 1))
  `CPH_ASSERT(visit_slot_range, visit_valid_i |-> visit_slot_i <= slot_t'(NumSlots - 1))
  `CPH_ASSERT(apply_needs_post, visit_valid_i && visit_apply_i |-> pending_q[visit_slot_i].valid)
  `CPH_ASSERT(apply_not_restarting, visit_valid_i && visit_apply_i |-> !restart_q[visit_slot_i])
  `CPH_ASSERT(one_loop_write, $onehot0(post_ok))

  `CPH_COVER(
      steer_during_apply,
      visit_valid_i && visit_apply_i && cmd_valid_i && cmd_slot_i == visit_slot_i && cmd_i.op == ChanSteer)
  `CPH_COVER(loop_post_stale,
             post_valid_i && loop_mode_q[post_slot_i] && post_i.gen != gen_q[post_slot_i])

  for (genvar s = 0; s < NumSlots; s++) begin : g_check
    // a loop post lives only while its channel is in loop mode
    `CPH_ASSERT(loop_post_in_loop_mode,
                pending_q[s].valid && pending_q[s].from_loop |-> loop_mode_q[s])
    // a pending post leaves only through its epoch visit or a command on the channel
    `CPH_ASSERT(pending_kept,
                pending_q[s].valid && !(cmd_valid_i && cmd_slot_i == slot_t'(s)) &&
                !(visit_valid_i && visit_slot_i == slot_t'(s) && visit_apply_i) &&
                !(post_ok[s]) |=> pending_q[s] == $past(
                    pending_q[s]
                ))
  end

endmodule
