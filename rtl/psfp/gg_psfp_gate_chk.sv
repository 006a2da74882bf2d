// Stream gate assertions, bound into gg_psfp_gate
module gg_psfp_gate_chk
  import gg_pkg::*;
  import gg_psfp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [SG_NS_W-1:0] now_q,
    input logic [NUM_SGATES-1:0] pending_q,
    input logic [NUM_SGATES-1:0] placed_q,
    input logic [NUM_SGATES-1:0] first_ready_q,
    input logic [NUM_SGATES-1:0][SG_NS_W-1:0] boundary_q,
    input logic [NUM_SGATES-1:0] service_q,
    input logic [NUM_SGATES-1:0] running_q,
    input logic [NUM_SGATES-1:0] gate_event,

    input logic               service_done,
    input logic [SG_NS_W-1:0] service_end,
    input logic               place_push,
    input logic               place_full,
    input logic               list_read,
    input logic               fetch_rd_en
);

  // Cycles from a gate's change to its next entry being fetched, with every
  // gate changing in one cycle and software reads taking the port
  localparam int FETCH_LIMIT = 192;
  localparam int WAIT_W = $clog2(FETCH_LIMIT + 1);
  localparam int READ_GAP = 8;

  logic [NUM_SGATES-1:0][WAIT_W-1:0] wait_q;
  logic [3:0] read_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_gap_q <= '1;
    end else if (list_read) begin
      read_gap_q <= '0;
    end else if (read_gap_q != '1) begin
      read_gap_q <= read_gap_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (!service_q[g]) begin
          wait_q[g] <= '0;
        end else if (wait_q[g] != '1) begin
          wait_q[g] <= wait_q[g] + 1'b1;
        end
      end
    end
  end

  // Shared fetch
  a_fetch_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) service_done |-> service_end > now_q);

  a_list_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(list_read && fetch_rd_en));

  a_list_read_gap :
  assert property (@(posedge clk) disable iff (!rst_n) list_read |-> read_gap_q >= 4'(READ_GAP - 1));

  // Shared placement
  a_place_room :
  assert property (@(posedge clk) disable iff (!rst_n) place_push |-> !place_full);

  for (genvar g = 0; g < NUM_SGATES; g++) begin : g_gate
    a_fetch_latency :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[g] < WAIT_W'(FETCH_LIMIT));

    a_first_entry_on_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      pending_q[g] && placed_q[g] && !first_ready_q[g] |-> now_q < boundary_q[g]);

    a_service_when_running :
    assert property (@(posedge clk) disable iff (!rst_n) service_q[g] |-> running_q[g]);
  end

  c_every_gate_changes :
  cover property (@(posedge clk) disable iff (!rst_n) gate_event == '1);

endmodule

bind gg_psfp_gate gg_psfp_gate_chk u_gate_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .now_q        (now_q),
    .pending_q    (pending_q),
    .placed_q     (placed_q),
    .first_ready_q(first_ready_q),
    .boundary_q   (boundary_q),
    .service_q    (service_q),
    .running_q    (running_q),
    .gate_event   (gate_event),
    .service_done (service_done),
    .service_end  (service_end),
    .place_push   (place_push),
    .place_full   (place_full),
    .list_read    (list_read),
    .fetch_rd_en  (fetch_rd_en)
);
