`include "cph_assert.svh"

module cph_loop_seq
  import cph_pkg::*;
  import cph_loop_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic              seed_i,
    input  logic              mul_valid_i,
    input  mul_tag_e          mul_tag_i,
    input  logic              div_done_i,
    input  logic              cordic_ready_i,
    input  logic              block_end_i,
    input  logic              db_skip_i,
    output core_state_e       step_o,
    output logic        [2:0] issue_o,
    output logic              seed_o
);

  // pre-long mantissas scaled while the phase divide runs
  localparam logic [2:0] ScaleIssues = 3'd7;

  core_state_e state_q;
  logic [2:0] issue_q;
  logic seed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CoreIdle;
      issue_q <= '0;
      seed_q  <= 1'b0;
    end else begin
      unique case (state_q)
        CoreIdle: begin
          if (start_i) begin
            state_q <= CoreLoad;
            seed_q  <= seed_i;
          end
        end
        CoreLoad: begin
          state_q <= CoreSquare;
          issue_q <= '0;
        end
        CoreSquare: begin
          issue_q <= issue_q + 3'd1;
          if (issue_q == 3'd5) begin
            state_q <= CoreSquareWait;
          end
        end
        CoreSquareWait: begin
          if (mul_valid_i && mul_tag_i == TagLateQ) begin
            state_q <= seed_q ? CoreSeedAmp : CoreSmoothDelta;
          end
        end
        CoreSeedAmp: begin
          if (cordic_ready_i) begin
            state_q <= CoreSeedPower;
          end
        end
        CoreSeedPower: state_q <= CoreSeedPowerLow;
        CoreSeedPowerLow: state_q <= CoreSeedAid;
        CoreSeedAid: state_q <= CoreSeedAidLow;
        CoreSeedAidLow: state_q <= CoreSeedWait;
        CoreSeedWait: begin
          if (mul_valid_i && mul_tag_i == TagAidLow) begin
            state_q <= CoreSeedDiff;
          end
        end
        CoreSeedDiff: state_q <= CoreSeedSet;
        CoreSeedSet: state_q <= CoreDone;
        CoreSmoothDelta: state_q <= CoreSmoothApply;
        CoreSmoothApply: state_q <= CoreDivPhase;
        CoreDivPhase: begin
          state_q <= CoreWaitPhase;
          issue_q <= '0;
        end
        CoreWaitPhase: begin
          if (issue_q != ScaleIssues) begin
            issue_q <= issue_q + 3'd1;
          end
          if (div_done_i) begin
            state_q <= CoreDllDen;
          end
        end
        CoreDllDen: state_q <= CoreWaitDll;
        CoreWaitDll: begin
          if (div_done_i) begin
            state_q <= CoreLock;
          end
        end
        CoreLock: state_q <= CoreFll;
        CoreFll: begin
          if (cordic_ready_i) begin
            state_q <= CoreSyncUpdate;
          end
        end
        CoreSyncUpdate: state_q <= CoreSyncPost;
        CoreSyncPost: state_q <= CoreBlock;
        CoreBlock: begin
          state_q <= block_end_i ? CoreBlockMul : CoreFilterMul;
          issue_q <= '0;
        end
        CoreBlockMul: state_q <= CoreBlockFrac;
        CoreBlockFrac: state_q <= CoreBlockWait;
        CoreBlockWait: begin
          if (mul_valid_i && mul_tag_i == TagSignalFrac) begin
            state_q <= CoreBlockNoise;
          end
        end
        CoreBlockNoise: state_q <= CoreBlockLog;
        CoreBlockLog: begin
          if (db_skip_i) begin
            state_q <= CoreFilterMul;
          end else begin
            state_q <= CoreBlockDiff;
          end
        end
        CoreBlockDiff: state_q <= CoreBlockWaitDb;
        CoreBlockWaitDb: begin
          if (mul_valid_i && mul_tag_i == TagDb) begin
            state_q <= CoreBlockDb;
          end
        end
        CoreBlockDb: begin
          state_q <= CoreFilterMul;
          issue_q <= '0;
        end
        CoreFilterMul: begin
          issue_q <= issue_q + 3'd1;
          if (issue_q == 3'd6) begin
            state_q <= CoreFilterWait;
          end
        end
        CoreFilterWait: begin
          if (mul_valid_i && mul_tag_i == TagDllInt) begin
            state_q <= CoreAccPll;
          end
        end
        CoreAccPll: state_q <= CoreAccFll;
        CoreAccFll: state_q <= CoreFreqAcc;
        CoreFreqAcc: state_q <= CoreFreqPll;
        CoreFreqPll: state_q <= CoreFreqFll;
        CoreFreqFll: state_q <= CoreCarrSum;
        CoreCarrSum: state_q <= CoreCarrRound;
        CoreCarrRound: state_q <= CoreAidMul;
        CoreAidMul: state_q <= CoreAidLow;
        CoreAidLow: state_q <= CoreAidWait;
        CoreAidWait: begin
          if (mul_valid_i && mul_tag_i == TagAidLow) begin
            state_q <= CoreCodeDll;
          end
        end
        CoreCodeDll: state_q <= CoreCodeTerm;
        CoreCodeTerm: state_q <= CoreCodeRound;
        CoreCodeRound: state_q <= CoreCodeBase;
        CoreCodeBase: state_q <= CoreDone;
        CoreDone: state_q <= CoreIdle;
        default: state_q <= CoreIdle;
      endcase
    end
  end

  assign step_o  = state_q;
  assign issue_o = issue_q;
  assign seed_o  = seed_q;

  `CPH_ASSERT(SeqStartIdle, start_i |-> state_q == CoreIdle)
  `CPH_ASSERT(SeqIssueRange, state_q inside {CoreSquare, CoreFilterMul} |-> issue_q <= 3'd6)
  `CPH_ASSERT(SeqScaleDone, state_q == CoreDllDen |-> issue_q == ScaleIssues)
  `CPH_ASSERT_KNOWN(SeqStateKnown, state_q)

endmodule
