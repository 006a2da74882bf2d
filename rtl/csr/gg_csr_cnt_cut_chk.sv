// Assertions for the cut-through counter set
module gg_csr_cnt_cut_chk
  import gg_pkg::*;
#(
    parameter int NUM_PORTS    = 13,
    parameter int KINDS        = 5,
    parameter int ACC_FRAMES_W = 8,
    parameter int ACC_OCTETS_W = 22
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     clear,
    input logic [NUM_PORTS-1:0][       KINDS-1:0][ACC_FRAMES_W-1:0] acc_frames,
    input logic [NUM_PORTS-1:0][ACC_OCTETS_W-1:0]                   acc_octets,
    input logic [NUM_PORTS-1:0][       KINDS-1:0]                   drain_hit,
    input logic                                                     snap_take,
    input logic                                                     sweep_busy
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A sum holds at most one turn of two events a cycle, which its width
  // covers, so it never wraps
  localparam int MAX_FRAMES = 2 * NUM_PORTS * KINDS;
  localparam longint MAX_OCTETS = longint'(MAX_FRAMES) * ((1 << LEN_W) - 1);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar k = 0; k < KINDS; k++) begin : g_kind
      a_acc_frames :
      assert property (32'(acc_frames[p][k]) <= MAX_FRAMES);
    end
    a_acc_octets :
    assert property (64'(acc_octets[p]) <= 64'(MAX_OCTETS));
  end

  // One drain a cycle, none while clearing
  a_drain_one :
  assert property (!clear |-> $onehot(drain_hit));
  a_drain_clear :
  assert property (clear |-> drain_hit == '0);
  a_snap_idle :
  assert property (snap_take |-> !sweep_busy && !clear);

endmodule

bind gg_csr_cnt_cut gg_csr_cnt_cut_chk #(
    .NUM_PORTS   (NUM_PORTS),
    .KINDS       (KINDS),
    .ACC_FRAMES_W(ACC_FRAMES_W),
    .ACC_OCTETS_W(ACC_OCTETS_W)
) u_cut_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .acc_frames(acc_frames_q),
    .acc_octets(acc_octets_q),
    .drain_hit (drain_hit),
    .snap_take (snap_take),
    .sweep_busy(sweep_busy)
);
