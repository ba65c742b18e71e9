`include "cph_assert.svh"

module cph_corr_cmd
  import cph_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            cmd_valid_i,
    input  slot_t                           cmd_slot_i,
    input  chan_cmd_t                       cmd_i,
    input  logic                            post_valid_i,
    input  slot_t                           post_slot_i,
    input  loop_post_t                      post_i,
    input  logic                            visit_valid_i,
    input  slot_t                           visit_slot_i,
    input  logic                            visit_apply_i,
    output slot_cfg_t  [NumSlots-1:0]       cfg_o,
    output logic       [NumSlots-1:0][31:0] carr_fcw_o,
    output logic       [NumSlots-1:0][31:0] code_fcw_o,
    output logic       [NumSlots-1:0]       restart_o,
    output logic       [NumSlots-1:0]       kill_o,
    output update_t    [NumSlots-1:0]       pending_o,
    output gen_t       [NumSlots-1:0]       gen_o,
    output logic       [NumSlots-1:0]       loop_mode_o,
    output logic       [NumSlots-1:0][15:0] replaced_o
);

  slot_cfg_t [NumSlots-1:0]       cfg_q;
  slot_cfg_t [NumSlots-1:0]       cfg_d;
  logic      [NumSlots-1:0][31:0] carr_fcw_q;
  logic      [NumSlots-1:0][31:0] carr_fcw_d;
  logic      [NumSlots-1:0][31:0] code_fcw_q;
  logic      [NumSlots-1:0][31:0] code_fcw_d;
  logic      [NumSlots-1:0]       restart_q;
  logic      [NumSlots-1:0]       restart_d;
  update_t   [NumSlots-1:0]       pending_q;
  update_t   [NumSlots-1:0]       pending_d;
  gen_t      [NumSlots-1:0]       gen_q;
  gen_t      [NumSlots-1:0]       gen_d;
  logic      [NumSlots-1:0]       loop_mode_q;
  logic      [NumSlots-1:0]       loop_mode_d;
  logic      [NumSlots-1:0][15:0] replaced_q;
  logic      [NumSlots-1:0][15:0] replaced_d;

  logic      [NumSlots-1:0]       cmd_hit;
  logic      [NumSlots-1:0]       restart_hit;
  logic      [NumSlots-1:0]       post_ok;
  update_t                        host_update;
  update_t                        loop_update;

  always_comb begin
    host_update           = cmd_i.update;
    host_update.valid     = 1'b1;
    host_update.from_loop = 1'b0;

    loop_update           = '0;
    loop_update.valid     = 1'b1;
    loop_update.from_loop = 1'b1;
    loop_update.carr_fcw  = post_i.carr_fcw;
    loop_update.code_fcw  = post_i.code_fcw;
    loop_update.coh_valid = post_i.coh_valid;
    loop_update.coh       = post_i.coh;
    loop_update.sec_valid = post_i.sec_valid;
    loop_update.sec_phase = post_i.sec_phase;
  end

  always_comb begin
    cfg_d       = cfg_q;
    carr_fcw_d  = carr_fcw_q;
    code_fcw_d  = code_fcw_q;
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
            cfg_d[s]           = cmd_i.cfg;
            cfg_d[s].enable    = 1'b1;
            carr_fcw_d[s]      = cmd_i.update.carr_fcw;
            code_fcw_d[s]      = cmd_i.update.code_fcw;
            pending_d[s].valid = 1'b0;
            restart_d[s]       = 1'b1;
            loop_mode_d[s]     = 1'b0;
            gen_d[s]           = gen_q[s] + 1'b1;
          end
          ChanClose: begin
            cfg_d[s].enable    = 1'b0;
            pending_d[s].valid = 1'b0;
            restart_d[s]       = 1'b1;
            loop_mode_d[s]     = 1'b0;
            gen_d[s]           = gen_q[s] + 1'b1;
          end
          ChanSteer: begin
            if (pending_d[s].valid && !pending_d[s].from_loop) begin
              replaced_d[s] = replaced_q[s] + 1'b1;
            end
            pending_d[s] = host_update;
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
        pending_d[s] = loop_update;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q       <= '0;
      carr_fcw_q  <= '0;
      code_fcw_q  <= '0;
      restart_q   <= '0;
      pending_q   <= '0;
      gen_q       <= '0;
      loop_mode_q <= '0;
      replaced_q  <= '0;
    end else begin
      cfg_q       <= cfg_d;
      carr_fcw_q  <= carr_fcw_d;
      code_fcw_q  <= code_fcw_d;
      restart_q   <= restart_d;
      pending_q   <= pending_d;
      gen_q       <= gen_d;
      loop_mode_q <= loop_mode_d;
      replaced_q  <= replaced_d;
    end
  end

  assign cfg_o       = cfg_q;
  assign carr_fcw_o  = carr_fcw_q;
  assign code_fcw_o  = code_fcw_q;
  assign restart_o   = restart_q;
  assign kill_o      = restart_q | restart_hit;
  assign pending_o   = pending_q;
  assign gen_o       = gen_q;
  assign loop_mode_o = loop_mode_q;
  assign replaced_o  = replaced_q;

  logic unused_cmd;
  assign unused_cmd = ^{cmd_i.chan, cmd_i.update.valid, cmd_i.update.from_loop, post_i.chan, post_i.valid};

  `CPH_ASSERT(cmd_slot_range, cmd_valid_i |-> cmd_slot_i <= slot_t'(NumSlots - 1))
  `CPH_ASSERT(post_slot_range, post_valid_i |-> post_slot_i <= slot_t'(NumSlots - 1))
  `CPH_ASSERT(visit_slot_range, visit_valid_i |-> visit_slot_i <= slot_t'(NumSlots - 1))
  `CPH_ASSERT(apply_needs_post, visit_valid_i && visit_apply_i |-> pending_q[visit_slot_i].valid)
  `CPH_ASSERT(apply_not_restarting, visit_valid_i && visit_apply_i |-> !restart_q[visit_slot_i])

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
