// Time-aware gate checker: windows cut at a pending list swap, list read order
module gg_txsel_tas_chk
  import gg_pkg::*;
#(
    parameter int WINDOW_W = 32
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 cap_on,
    input logic                                 pend_placed,
    input logic [NUM_CLASSES-1:0]               pend_first_state,
    input logic [   WINDOW_W-1:0]               pend_first_end,
    input logic [   WINDOW_W-1:0]               cap_time,
    input logic [NUM_CLASSES-1:0]               never,
    input logic [NUM_CLASSES-1:0][WINDOW_W-1:0] close_ns,
    input logic                                 entry_bounded,
    input logic [   WINDOW_W-1:0]               entry_end_ns,
    input logic                                 gcl_read,
    input logic                                 walk_rd_grant
);

  // Nothing is defined before the first reset, so we start this flag low
  // with an initial value to keep the checks off until then
  /* verilator lint_off PROCASSINIT */
  logic active_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Cut at the swap
  a_cut_bounded :
  assert property (@(posedge clk) disable iff (!active_q) cap_on |-> never == '0 && entry_bounded);

  logic [WINDOW_W-1:0] entry_room;
  assign entry_room = cap_time - entry_end_ns;

  a_cut_entry :
  assert property (@(posedge clk) disable iff (!active_q) cap_on |-> !entry_room[WINDOW_W-1]);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic open_on;
    logic [WINDOW_W-1:0] room;

    assign open_on = pend_placed && pend_first_state[c];
    assign room = (open_on ? pend_first_end : cap_time) - close_ns[c];

    // A list change that runs an admin bank never written reads X in
    // simulation, and so does its entry 0. We leave such cycles out, because
    // the cut is then as undefined as the list.
    a_cut_close :
    assert property (@(posedge clk) disable iff (!active_q) cap_on && !$isunknown(
        room
    ) |-> !room[WINDOW_W-1]);
  end

  // Software reads keep their fixed answer cycle
  a_walk_after_software :
  assert property (@(posedge clk) disable iff (!active_q) walk_rd_grant |-> !gcl_read);

endmodule

bind gg_txsel_tas gg_txsel_tas_chk #(
    .WINDOW_W(SHORT_W)
) u_gg_txsel_tas_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cap_on          (cap_on),
    .pend_placed     (placed_ready),
    .pend_first_state(pend_first_state),
    .pend_first_end  (pend_first_end[SHORT_W-1:0]),
    .cap_time        (cap_time),
    .never           (never),
    .close_ns        (close_ns),
    .entry_bounded   (entry_bounded),
    .entry_end_ns    (entry_end_ns),
    .gcl_read        (gcl_read),
    .walk_rd_grant   (walk_rd_grant)
);
