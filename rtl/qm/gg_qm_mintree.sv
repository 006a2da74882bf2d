// Earliest eligible head of 16 shaped queues, in two register stages. Each
// stage picks one of four by the epoch-extended E, and an equal E goes to the
// lower queue index.
module gg_qm_mintree
  import gg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      [SHAPED_QUEUES-1:0] leaf_valid,
    input gg_etime_t [SHAPED_QUEUES-1:0] leaf_elig,
    input gg_len_t   [SHAPED_QUEUES-1:0] leaf_len,
    input logic                          hide,

    output gg_head_t head
);

  localparam int GROUPS = 4;
  localparam int GROUP_SIZE = SHAPED_QUEUES / GROUPS;

  gg_head_t [SHAPED_QUEUES-1:0] leaf;
  gg_head_t [GROUPS-1:0] group_best;
  gg_head_t [GROUPS-1:0] group_q;
  logic hide_q;
  gg_head_t best;

  // The extended E of two heads lie within 2^47 units of each other, so the
  // sign of their difference orders them, also across the epoch wrap from 255
  // to 0, where a plain compare would put the later head first.
  function automatic logic elig_not_after(gg_etime_t a, gg_etime_t b);
    gg_etime_t diff;
    diff = b - a;
    return !diff[ETIME_W-1];
  endfunction

  // All six pairs are compared side by side and the head that wins every one of its compares is
  // selected. Two compares in a row did not fit the cycle. Both forms pick the same head, also
  // when none is valid, because "wins" is a strict total order.
  function automatic gg_head_t pick4(gg_head_t [3:0] h);
    logic [3:0][3:0] wins;
    logic [3:0] winner;
    gg_head_t result;
    wins = '0;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        wins[i][j] = h[i].valid && (!h[j].valid || elig_not_after(h[i].elig, h[j].elig));
        wins[j][i] = !wins[i][j];
      end
    end
    result = '0;
    for (int i = 0; i < 4; i++) begin
      winner[i] = 1'b1;
      for (int j = 0; j < 4; j++) begin
        if (j != i) begin
          winner[i] = winner[i] && wins[i][j];
        end
      end
      result = result | (h[i] & {$bits(gg_head_t) {winner[i]}});
    end
    return result;
  endfunction

  always_comb begin
    for (int i = 0; i < SHAPED_QUEUES; i++) begin
      leaf[i].valid = leaf_valid[i];
      leaf[i].elig = leaf_elig[i];
      leaf[i].len = leaf_len[i];
      leaf[i].shaped_queue = SQ_W'(i);
      leaf[i].pending = 1'b0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_best[g] = pick4(leaf[g*GROUP_SIZE+:GROUP_SIZE]);
    end
  end

  // First stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
      hide_q  <= 1'b0;
    end else begin
      group_q <= group_best;
      hide_q  <= hide;
    end
  end

  // Second stage
  always_comb begin
    best = pick4(group_q);
    best.valid = best.valid && !hide_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
    end else begin
      head <= best;
    end
  end

endmodule
