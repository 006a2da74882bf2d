// Cut-through frames in flight, one per network receive interface. The
// header item's admission result is kept until its EOF record completes the
// frame, so the cells returned and the copies refused never depend on
// configuration committed in between. A frame stays open for the queue heads
// one cycle longer than it stays active, until its end is about to be
// broadcast.
module gg_qm_cut
  import gg_pkg::*;
  import gg_qm_pkg::*;
#(
    parameter int NUM_PORTS = 13
) (
    input logic clk,
    input logic rst_n,

    input logic     start_valid,
    input gg_port_t start_port,
    input qm_cut_t  start_state,

    input logic     end_valid,
    input gg_port_t end_port,

    input logic     close_valid,
    input gg_port_t close_port,

    input  gg_port_t query_port,
    output logic     query_active,
    output qm_cut_t  query_state,

    output logic     [NUM_PORTS-1:0] open_valid,
    output gg_cell_t [NUM_PORTS-1:0] open_cell
);

  // The host port never cuts through
  localparam int CUT_IFS = NUM_PORTS - 1;

  logic [CUT_IFS-1:0] active_q;
  logic [CUT_IFS-1:0] open_q;
  qm_cut_t [CUT_IFS-1:0] state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      open_q   <= '0;
    end else begin
      for (int i = 0; i < CUT_IFS; i++) begin
        if (start_valid && start_port == gg_port_t'(i)) begin
          active_q[i] <= 1'b1;
        end else if (end_valid && end_port == gg_port_t'(i)) begin
          active_q[i] <= 1'b0;
        end
        if (start_valid && start_port == gg_port_t'(i)) begin
          open_q[i] <= 1'b1;
        end else if (close_valid && close_port == gg_port_t'(i)) begin
          open_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < CUT_IFS; i++) begin
      if (start_valid && start_port == gg_port_t'(i)) begin
        state_q[i] <= start_state;
      end
    end
  end

  // Interface of the frame in the admission stage, by compare because the
  // port field can pass the interface count
  always_comb begin
    query_active = 1'b0;
    query_state  = '0;
    for (int i = 0; i < CUT_IFS; i++) begin
      if (query_port == gg_port_t'(i)) begin
        query_active = active_q[i];
        query_state  = state_q[i];
      end
    end
  end

  // Open frames, seen by the head loads
  always_comb begin
    open_valid = '0;
    open_cell  = '0;
    for (int i = 0; i < CUT_IFS; i++) begin
      open_valid[i] = open_q[i];
      open_cell[i]  = state_q[i].head_cell;
    end
  end

endmodule
