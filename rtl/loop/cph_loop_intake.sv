`include "cph_assert.svh"

module cph_loop_intake #(
    parameter int unsigned NumEngines = cph_pkg::MaxEngines,
    localparam int unsigned NumChannels = NumEngines * cph_pkg::NumSlots,
    localparam int unsigned Depth = 2 ** $clog2(NumChannels + 1),
    localparam int unsigned PtrWidth = $clog2(Depth)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic           [NumEngines-1:0] push_i,
    input  cph_pkg::slot_t [NumEngines-1:0] slot_i,
    input  logic                            ready_i,
    input  logic                            pop_i,
    output logic                            empty_o,
    output cph_pkg::chan_t                  head_o
);

  import cph_pkg::*;

  chan_t entries_q[Depth];
  logic [PtrWidth-1:0] write_q;
  logic [PtrWidth-1:0] read_q;
  logic [PtrWidth:0] count_q;

  // same-cycle events queue in engine order
  logic [NumEngines-1:0][PtrWidth-1:0] position;
  logic [$clog2(NumEngines+1)-1:0] pushes;

  always_comb begin
    pushes = '0;
    for (int e = 0; e < NumEngines; e++) begin
      position[e] = write_q + PtrWidth'(pushes);
      if (push_i[e]) begin
        pushes = pushes + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (push_i[e]) begin
        entries_q[position[e]] <= chan_t'(e * NumSlots) + chan_t'(slot_i[e]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      write_q <= write_q + PtrWidth'(pushes);
      if (pop_i) begin
        read_q <= read_q + 1'b1;
      end
      count_q <= count_q + (PtrWidth + 1)'(pushes) - (PtrWidth + 1)'(pop_i);
    end
  end

  // the head waits while a record read holds the mailbox port
  assign empty_o = (count_q == '0) || !ready_i;
  assign head_o  = entries_q[read_q];

  `CPH_ASSERT(IntakeNoOverflow, count_q + (PtrWidth + 1)'(pushes) <= (PtrWidth + 1)'(Depth))
  `CPH_ASSERT(IntakeNoUnderflow, pop_i |-> !empty_o)
  for (genvar e = 0; e < NumEngines; e++) begin : g_slot_check
    `CPH_ASSERT(IntakeSlotRange, push_i[e] |-> slot_i[e] < slot_t'(NumSlots))
  end

endmodule
