module tb_corr
  import cph_pkg::*;
#(
  parameter int unsigned NumEngines  = 2,
  localparam int unsigned Chans = NumEngines * NumSlots
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      strobe_i,
  input  logic                [7:0]                 l1_i,
  input  logic                [7:0]                 l2_i,
  input  logic                [7:0]                 l5_i,
  input  logic                                      tic_i,
  input  logic                                      cmd_valid_i,
  input  logic                [$bits(chan_cmd_t)-1:0] cmd_i,
  input  logic                [$bits(loop_post_t)-1:0] post_i,
  output logic                [Chans-1:0]           open_o,
  output logic                [Chans-1:0]           loop_mode_o,
  output logic                [Chans-1:0]           pending_o,
  output logic                [Chans*GenWidth-1:0]  gen_o,
  input  logic                [ChanWidth-1:0]       status_sel_i,
  output logic                [$bits(chan_status_t)-1:0] status_o,
  output logic                [Chans-1:0]           rec_pending_o,
  input  logic                [ChanWidth-1:0]       rec_sel_i,
  input  logic                                      rec_take_i,
  output logic                [$bits(mbox_entry_t)-1:0] rec_entry_o,
  output logic                [NumEngines-1:0]      loop_dump_valid_o,
  output logic                [NumEngines*SlotWidth-1:0] loop_dump_slot_o,
  output logic                [Chans-1:0]           loop_pending_o,
  input  logic                [ChanWidth-1:0]       loop_sel_i,
  input  logic                                      loop_take_i,
  output logic                [$bits(mbox_entry_t)-1:0] loop_entry_o,
  output logic                [NumEngines*$bits(snap_wr_t)-1:0] snap_o,
  output logic                                      dump_lost_o
);

  // stands in for cph_fe: sample registered at the end of the strobe cycle
  sample_bus_t bus_q;
  rx_time_t    count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_q   <= '0;
      count_q <= '0;
    end else begin
      bus_q.valid <= strobe_i;
      if (strobe_i) begin
        bus_q.sample  <= {l5_i, l2_i, l1_i};
        bus_q.tic     <= tic_i;
        bus_q.rx_time <= count_q;
        count_q       <= count_q + 1'b1;
      end
    end
  end

  gen_t     [Chans-1:0]      gen;
  slot_t    [NumEngines-1:0] dump_slot;
  snap_wr_t [NumEngines-1:0] snap;
  chan_status_t              status;
  mbox_entry_t               rec_entry;
  mbox_entry_t               loop_entry;

  cph_corr #(
    .NumEngines(NumEngines)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .bus_i            (bus_q),
    .cmd_valid_i      (cmd_valid_i),
    .cmd_i            (chan_cmd_t'(cmd_i)),
    .loop_post_i      (loop_post_t'(post_i)),
    .open_o           (open_o),
    .loop_mode_o      (loop_mode_o),
    .pending_o        (pending_o),
    .gen_o            (gen),
    .status_sel_i     (chan_t'(status_sel_i)),
    .status_o         (status),
    .rec_pending_o    (rec_pending_o),
    .rec_sel_i        (chan_t'(rec_sel_i)),
    .rec_take_i       (rec_take_i),
    .rec_entry_o      (rec_entry),
    .loop_dump_valid_o(loop_dump_valid_o),
    .loop_dump_slot_o (dump_slot),
    .loop_pending_o   (loop_pending_o),
    .loop_sel_i       (chan_t'(loop_sel_i)),
    .loop_take_i      (loop_take_i),
    .loop_entry_o     (loop_entry),
    .snap_o           (snap),
    .dump_lost_o      (dump_lost_o)
  );

  assign gen_o            = gen;
  assign loop_dump_slot_o = dump_slot;
  assign snap_o           = snap;
  assign status_o         = status;
  assign rec_entry_o      = rec_entry;
  assign loop_entry_o     = loop_entry;

endmodule
