`include "cph_assert.svh"

module cph_acq_replica #(
    parameter int unsigned Correlators = 256
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       init_i,
    input  logic       flush_i,
    input  logic [9:0] g2_init_i,
    output logic       fill_o,
    output logic       fill_chip_o,
    output logic       ready_o,
    input  logic       consume_i,
    input  logic       step_i,
    output logic       chip_o
);

  localparam int unsigned SamplesPerCode = 4000;
  localparam int unsigned ChipsPerCode = 1023;
  localparam int unsigned IndexWidth = 12;
  localparam int unsigned CountWidth = $clog2(Correlators + 1);
  localparam int unsigned Passes = (SamplesPerCode + Correlators - 1) / Correlators;
  localparam int unsigned LastBase = (Passes - 1) * Correlators;

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    index_t index;
    index_t phase;
    logic [9:0] g1;
    logic [9:0] g2;
  } gen_t;

  typedef enum logic [1:0] {
    FillIdle,
    FillSeek,
    FillShift,
    FillReady
  } fill_state_e;

  // one replica sample: chip index follows floor(k*1023/4000)
  function automatic gen_t advance(gen_t gen, logic [9:0] g2_init);
    gen_t next;
    logic [IndexWidth:0] sum;
    logic carry;

    sum = {1'b0, gen.phase} + (IndexWidth + 1)'(ChipsPerCode);
    carry = sum >= (IndexWidth + 1)'(SamplesPerCode);
    next.phase = carry ? index_t'(sum - (IndexWidth + 1)'(SamplesPerCode)) : index_t'(sum);
    next.index = gen.index + index_t'(1);
    next.g1 = gen.g1;
    next.g2 = gen.g2;
    if (carry) begin
      next.g1 = {gen.g1[8:0], gen.g1[2] ^ gen.g1[9]};
      next.g2 = {
        gen.g2[8:0], gen.g2[1] ^ gen.g2[2] ^ gen.g2[5] ^ gen.g2[7] ^ gen.g2[8] ^ gen.g2[9]
      };
    end

    // explicit reload at the period end keeps the generator aligned for any g2_init
    if (gen.index == index_t'(SamplesPerCode - 1)) begin
      next.index = '0;
      next.phase = '0;
      next.g1 = '1;
      next.g2 = g2_init;
    end
    return next;
  endfunction

  // first index the fill must emit so that the last one lands on -base
  function automatic index_t fill_target(index_t base);
    logic [IndexWidth+1:0] target;

    target = (IndexWidth + 2)'(2 * SamplesPerCode - (Correlators - 1)) - (IndexWidth + 2)'(base);
    if (target >= (IndexWidth + 2)'(SamplesPerCode)) begin
      target = target - (IndexWidth + 2)'(SamplesPerCode);
    end
    return index_t'(target);
  endfunction

  fill_state_e state_d;
  fill_state_e state_q;
  gen_t prefill_d;
  gen_t prefill_q;
  gen_t live_d;
  gen_t live_q;
  index_t base_d;
  index_t base_q;
  index_t target_d;
  index_t target_q;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;
  gen_t live_source;
  index_t base_next;

  assign base_next   = (base_q == index_t'(LastBase)) ? '0 : base_q + index_t'(Correlators);
  assign live_source = consume_i ? prefill_q : live_q;

  // prefill generator
  always_comb begin
    state_d = state_q;
    prefill_d = prefill_q;
    base_d = base_q;
    target_d = target_q;
    count_d = count_q;
    fill_o = 1'b0;

    unique case (state_q)
      FillSeek: begin
        if (prefill_q.index == target_q) begin
          state_d = FillShift;
          count_d = '0;
        end else begin
          prefill_d = advance(prefill_q, g2_init_i);
        end
      end
      FillShift: begin
        fill_o = 1'b1;
        prefill_d = advance(prefill_q, g2_init_i);
        count_d = count_q + 1'b1;
        if (count_q == CountWidth'(Correlators - 1)) begin
          state_d = FillReady;
        end
      end
      FillReady: begin
        if (consume_i) begin
          state_d  = FillSeek;
          base_d   = base_next;
          target_d = fill_target(base_next);
        end
      end
      default: ;
    endcase

    if (init_i) begin
      state_d = FillSeek;
      prefill_d = '{index: '0, phase: '0, g1: '1, g2: g2_init_i};
      base_d = '0;
      target_d = fill_target('0);
    end
    if (flush_i) begin
      state_d = FillIdle;
    end
  end

  // live generator, handed over from the prefill at each pass start
  always_comb begin
    live_d = live_q;
    if (step_i) begin
      live_d = advance(live_source, g2_init_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FillIdle;
      prefill_q <= '0;
      live_q <= '0;
      base_q <= '0;
      target_q <= '0;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      prefill_q <= prefill_d;
      live_q <= live_d;
      base_q <= base_d;
      target_q <= target_d;
      count_q <= count_d;
    end
  end

  assign fill_chip_o = prefill_q.g1[9] ^ prefill_q.g2[9];
  assign ready_o = state_q == FillReady;
  assign chip_o = live_source.g1[9] ^ live_source.g2[9];

  `CPH_ASSERT(ConsumeWhenReady, consume_i |-> ready_o && step_i)
  `CPH_ASSERT(IndexInRange, prefill_q.index < index_t'(SamplesPerCode))
  `CPH_ASSERT(PhaseInRange, prefill_q.phase < index_t'(SamplesPerCode))
  `CPH_ASSERT(LiveIndexInRange, live_q.index < index_t'(SamplesPerCode))

endmodule
