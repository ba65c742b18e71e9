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

  // The queue is split into banks by the low bits of the position, so the pushes of one cycle,
  // which take consecutive positions, each land in a bank of their own.
  localparam int unsigned Banks = 2 ** $clog2(NumEngines);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned Rows = Depth / Banks;
  localparam int unsigned RowWidth = $clog2(Rows);

  logic [PtrWidth-1:0] read_next;
  logic [Banks-1:0] bank_we;
  logic [Banks-1:0][RowWidth-1:0] bank_waddr;
  chan_t [Banks-1:0] bank_wdata;
  logic [Banks-1:0][NumEngines-1:0] bank_pushes;
  chan_t [Banks-1:0] bank_rdata;

  function automatic logic [PtrWidth-1:0] bank_of(logic [PtrWidth-1:0] pointer);
    return pointer & PtrWidth'(Banks - 1);
  endfunction

  function automatic logic [RowWidth-1:0] row_of(logic [PtrWidth-1:0] pointer);
    return RowWidth'(pointer >> BankBits);
  endfunction

  always_comb begin
    bank_we = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    bank_pushes = '0;
    for (int b = 0; b < Banks; b++) begin
      for (int e = 0; e < NumEngines; e++) begin
        if (push_i[e] && bank_of(position[e]) == PtrWidth'(b)) begin
          bank_we[b] = 1'b1;
          bank_waddr[b] = row_of(position[e]);
          bank_wdata[b] = chan_t'(e * NumSlots) + chan_t'(slot_i[e]);
          bank_pushes[b][e] = 1'b1;
        end
      end
    end
  end

  // The entry that will be the head in the next cycle is read every cycle, and the banks forward
  // a write of that entry in the same cycle, so a push into an empty queue heads it a cycle later.
  assign read_next = read_q + PtrWidth'(pop_i);

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    cph_ram_1r1w #(
        .Width($bits(chan_t)),
        .Depth(Rows),
        .WriteFirst(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (bank_of(read_next) == PtrWidth'(b)),
        .raddr_i(row_of(read_next)),
        .rdata_o(bank_rdata[b]),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b])
    );

    `CPH_ASSERT(IntakeBankOneWrite, $onehot0(bank_pushes[b]))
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
  assign head_o  = bank_rdata[bank_of(read_q)];

  `CPH_ASSERT(IntakeNoOverflow, count_q + (PtrWidth + 1)'(pushes) <= (PtrWidth + 1)'(Depth))
  `CPH_ASSERT(IntakeNoUnderflow, pop_i |-> !empty_o)
  for (genvar e = 0; e < NumEngines; e++) begin : g_slot_check
    `CPH_ASSERT(IntakeSlotRange, push_i[e] |-> slot_i[e] < slot_t'(NumSlots))
  end

endmodule
