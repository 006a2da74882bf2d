// Receive port checker: staging queues, op spacing and record release
module gg_rx_chk
  import gg_pkg::*;
#(
    parameter bit PMAC = 1'b0,
    parameter bit CUT_UNIT = 1'b0,
    parameter int HEADER_BEAT = 15
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic s_tready,
    input logic spare_push,
    input logic spare_full,
    input logic take_spare,
    input logic spare_empty,
    input logic push_op,
    input logic opq_full,
    input logic last_take,
    input logic eofq_full,
    input logic [3:0] ring_count_q,
    input logic push_word,
    input logic ring_pop,
    input logic rx_bm_wr_req,
    input logic bm_rx_wr_gnt,
    input logic [WORD_CNT_W-1:0] wr_words,
    input logic [WORD_CNT_W-1:0] drive_left_q,
    input logic rx_bm_alloc_req,
    input logic bm_rx_alloc_gnt,
    input logic rx_psfp_eof_valid,
    input logic psfp_rx_eof_ready,
    input gg_eof_t rx_psfp_eof,
    input logic record_push,
    input gg_eof_t record_new,
    input logic frame_cut_q,
    input logic in_frame_q,
    input logic [LEN_W-4:0] beat_idx_q,
    input logic beat_take,
    input logic s_tlast,
    input logic [CELL_CNT_W-1:0] cell_cnt_q,
    input gg_frontier_t rx_tx_frontier,
    input logic frontier_load,
    input logic bound_end,
    input logic drain_q,
    input logic storing_q,
    input logic eof_push,
    input logic [CELL_CNT_W-1:0] eof_cells,
    input logic front_end
);

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // A reset that is low from the start has no falling edge, so active_q keeps
  // its start value until the first clock. The reset itself holds the
  // checks off until then.
  logic checking;

  assign checking = rst_n && active_q;

  // Queues
  a_spare_room :
  assert property (@(posedge clk) disable iff (!checking) spare_push |-> !spare_full);
  a_spare_taken :
  assert property (@(posedge clk) disable iff (!checking) take_spare |-> !spare_empty);
  a_opq_room :
  assert property (@(posedge clk) disable iff (!checking) push_op |-> !opq_full);
  a_eofq_room :
  assert property (@(posedge clk) disable iff (!checking) last_take |-> !eofq_full);
  a_ring_room :
  assert property (@(posedge clk) disable iff (!checking) push_word |-> ring_count_q < 4'd8);
  a_ring_words :
  assert property (@(posedge clk) disable iff (!checking) ring_pop |-> ring_count_q != '0);

  // Handshakes
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!checking) s_tready |-> init_done);
  a_alloc_gnt_req :
  assert property (@(posedge clk) disable iff (!checking) bm_rx_alloc_gnt |-> rx_bm_alloc_req);
  a_wr_gnt_req :
  assert property (@(posedge clk) disable iff (!checking) bm_rx_wr_gnt |-> rx_bm_wr_req);
  a_wr_words :
  assert property (@(posedge clk) disable iff (!checking)
      rx_bm_wr_req |-> wr_words inside {[1 : WORDS_PER_CELL]});
  a_wr_spacing :
  assert property (@(posedge clk) disable iff (!checking) rx_bm_wr_req |-> drive_left_q == '0);
  a_eof_stable :
  assert property (@(posedge clk) disable iff (!checking)
      rx_psfp_eof_valid && !psfp_rx_eof_ready |=> rx_psfp_eof_valid && $stable(
      rx_psfp_eof
  ));
  a_eof_cells :
  assert property (@(posedge clk) disable iff (!checking)
      rx_psfp_eof_valid && rx_psfp_eof.drop == DROP_NONE && !rx_psfp_eof.header |->
      rx_psfp_eof.cell_cnt != '0);

  // Preemptable frames
  a_eof_pmac :
  assert property (@(posedge clk) disable iff (!checking)
      rx_psfp_eof_valid |-> rx_psfp_eof.pmac == PMAC);
  a_limit_pmac_only :
  assert property (@(posedge clk) disable iff (!checking)
      rx_psfp_eof_valid |-> PMAC || rx_psfp_eof.drop != DROP_RX_PMAC_LIMIT);

  // Header items only from a cut-through frame at the last beat of its first cell
  a_header_rule :
  assert property (@(posedge clk) disable iff (!checking)
      record_push && record_new.header |-> in_frame_q && frame_cut_q && beat_take && !s_tlast &&
      beat_idx_q == (LEN_W - 3)'(HEADER_BEAT) && cell_cnt_q == CELL_CNT_W'(1) &&
      record_new.drop == DROP_NONE);
  a_header_empty :
  assert property (@(posedge clk) disable iff (!checking)
      record_push && record_new.header |-> record_new.cell_cnt == '0 && record_new.len == '0 &&
      !record_new.announced);

  // Record order: a header item is followed by its own announced record
  logic unused_record;
  logic open_in_q;
  logic open_out_q;
  logic record_take;

  assign record_take = rx_psfp_eof_valid && psfp_rx_eof_ready;
  assign unused_record = ^record_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_in_q  <= 1'b0;
      open_out_q <= 1'b0;
    end else begin
      if (record_push) begin
        open_in_q <= record_new.header;
      end
      if (record_take) begin
        open_out_q <= rx_psfp_eof.header;
      end
    end
  end

  a_order_in :
  assert property (@(posedge clk) disable iff (!checking)
      record_push |-> (record_new.header ? !open_in_q : record_new.announced == open_in_q));
  a_order_out :
  assert property (@(posedge clk) disable iff (!checking)
      record_take |-> (rx_psfp_eof.header ? !open_out_q : rx_psfp_eof.announced == open_out_q));

  // Frontier
  a_frontier_cells :
  assert property (@(posedge clk) disable iff (!checking)
      rx_tx_frontier.active && !frontier_load |=> rx_tx_frontier.active &&
      rx_tx_frontier.cells >= $past(rx_tx_frontier.cells));
  a_frontier_ended :
  assert property (@(posedge clk) disable iff (!checking)
      rx_tx_frontier.ended && !frontier_load |=> rx_tx_frontier.ended && $stable(
      rx_tx_frontier
  ));
  a_frontier_hold :
  assert property (@(posedge clk) disable iff (!checking)
      frontier_load && rx_tx_frontier.active |-> rx_tx_frontier.ended);

  // Early end of the frontier
  // Every frame with a cell gives the frontier exactly one end, no later than its record, and
  // queues no write op once it has stopped being stored.
  logic front_seen_q;
  logic frame_start;

  assign frame_start = beat_take && !in_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_seen_q <= 1'b0;
    end else if (front_end) begin
      front_seen_q <= 1'b1;
    end else if (frame_start || eof_push) begin
      front_seen_q <= 1'b0;
    end
  end

  a_front_end_once :
  assert property (@(posedge clk) disable iff (!checking)
      front_end |-> frame_start || !front_seen_q);
  a_front_end_by_record :
  assert property (@(posedge clk) disable iff (!checking)
      eof_push && eof_cells != '0 |-> front_end || front_seen_q);
  a_no_op_after_stop :
  assert property (@(posedge clk) disable iff (!checking) push_op |-> !in_frame_q || storing_q);
  a_frontier_stored :
  assert property (@(posedge clk) disable iff (!checking)
      rx_tx_frontier.ended |->
      (LEN_W + CELL_CNT_W)'(rx_tx_frontier.len) <=
      (LEN_W + CELL_CNT_W)'(rx_tx_frontier.cells) * (LEN_W + CELL_CNT_W)'(CELL_BYTES));

  // Reception bound
  a_bound_cut_only :
  assert property (@(posedge clk) disable iff (!checking) bound_end |-> frame_cut_q && in_frame_q);

  // Units that never cut through
  if (!CUT_UNIT) begin : g_no_cut
    a_no_header :
    assert property (@(posedge clk) disable iff (!checking) !(record_push && record_new.header));
    a_no_frontier :
    assert property (@(posedge clk) disable iff (!checking) rx_tx_frontier == '0);
    a_no_bound :
    assert property (@(posedge clk) disable iff (!checking) !bound_end && !drain_q);
  end
  a_drain_no_record :
  assert property (@(posedge clk) disable iff (!checking)
      drain_q |-> !record_push && !beat_take);

endmodule

bind gg_rx gg_rx_chk #(
    .PMAC       (PMAC),
    .CUT_UNIT   (CUT_UNIT),
    .HEADER_BEAT(HEADER_BEAT)
) u_gg_rx_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .s_tready         (s_tready),
    .spare_push       (spare_push),
    .spare_full       (spare_full),
    .take_spare       (take_spare),
    .spare_empty      (spare_empty),
    .push_op          (push_op),
    .opq_full         (opq_full),
    .last_take        (last_take),
    .eofq_full        (eofq_full),
    .ring_count_q     (ring_count_q),
    .push_word        (push_word),
    .ring_pop         (ring_pop),
    .rx_bm_wr_req     (rx_bm_wr_req),
    .bm_rx_wr_gnt     (bm_rx_wr_gnt),
    .wr_words         (rx_bm_wr.words),
    .drive_left_q     (drive_left_q),
    .rx_bm_alloc_req  (rx_bm_alloc_req),
    .bm_rx_alloc_gnt  (bm_rx_alloc_gnt),
    .rx_psfp_eof_valid(rx_psfp_eof_valid),
    .psfp_rx_eof_ready(psfp_rx_eof_ready),
    .rx_psfp_eof      (rx_psfp_eof),
    .record_push      (record_push),
    .record_new       (record_new),
    .frame_cut_q      (frame_cut_q),
    .in_frame_q       (in_frame_q),
    .beat_idx_q       (beat_idx_q),
    .beat_take        (beat_take),
    .s_tlast          (s_tlast),
    .cell_cnt_q       (cell_cnt_q),
    .rx_tx_frontier   (rx_tx_frontier),
    .frontier_load    (frontier_load),
    .bound_end        (bound_end),
    .drain_q          (drain_q),
    .storing_q        (storing_q),
    .eof_push         (eof_push),
    .eof_cells        (eof_new.cell_cnt),
    .front_end        (front_end)
);
