// Tag edit checker: unit queue bounds and the split push of a grown beat
module gg_tx_vlan_chk #(
    parameter int DEPTH = 16,
    parameter int CNT_W = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic             beat_valid,
    input logic             beat_ready,
    input logic             edit_valid,
    input logic             split_q,
    input logic             push,
    input logic             pop,
    input logic [CNT_W-1:0] count_q,
    input logic [      3:0] push_cnt,
    input logic [      2:0] pop_cnt
);

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) count_q <= CNT_W'(DEPTH));
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      push |-> 32'(count_q) - (pop ? 32'(pop_cnt) : 0) + 32'(push_cnt) <= DEPTH);
  a_pop_units :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) pop |-> 32'(pop_cnt) <= 32'(count_q));
  a_split_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) split_q |-> beat_valid);
  a_beat_edit :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) beat_valid && beat_ready |-> edit_valid);
  c_split :
  cover property (@(posedge clk) split_q && beat_ready);

endmodule

bind gg_tx_vlan gg_tx_vlan_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_gg_tx_vlan_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .edit_valid(edit_valid),
    .split_q   (split_q),
    .push      (push),
    .pop       (pop),
    .count_q   (count_q),
    .push_cnt  (push_cnt),
    .pop_cnt   (pop_cnt)
);
