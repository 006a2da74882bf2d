// Transmit path checker: MAC handshake, read requests, queues, start window and drops
module gg_tx_chk
  import gg_pkg::*;
#(
    parameter bit PMAC = 1'b0,
    parameter int FIFO_WORDS = 16,
    parameter int NUM_SRC = 17
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  init_done,
    input logic                                  m_tvalid,
    input logic                                  m_tready,
    input logic       [              BEAT_W-1:0] m_tdata,
    input logic       [              KEEP_W-1:0] m_tkeep,
    input logic                                  m_tlast,
    input logic                                  m_tuser,
    input logic                                  tx_bm_rd_req,
    input logic                                  bm_tx_rd_gnt,
    input gg_rd_req_t                            tx_bm_rd,
    input logic                                  qm_tx_copy_valid,
    input logic                                  copy_full,
    input logic                                  bm_tx_rd_valid,
    input logic                                  word_full,
    input logic       [$clog2(FIFO_WORDS+1)-1:0] word_count,
    input logic       [$clog2(FIFO_WORDS+1)-1:0] inflight,
    input logic                                  setup_push,
    input logic                                  frame_empty,
    input logic                                  txsel_tx_start_valid,
    input logic                                  tx_txsel_ready,
    input logic                                  start_release,
    input logic                                  start_valid_q,
    input logic                                  start_drop,
    input logic                                  late_q,
    input logic                                  drain_q,
    input logic                                  tx_qm_release_valid,
    input logic                                  tx_csr_evt_valid,
    input logic                                  tx_csr_drop_valid,
    input logic                                  mid_frame,
    input gg_frontier_t [NUM_SRC-1:0]            rx_tx_frontier,
    input gg_cell_t                              setup_head,
    input gg_port_t                              setup_port,
    input logic                                  rd_open,
    input logic [CELL_CNT_W-1:0]                 rd_index,
    input logic                                  rd_grant,
    input logic                                  last_accept,
    input logic                                  head_cut,
    input logic                                  head_error,
    input logic                                  tx_csr_cut_evt_valid,
    input gg_cut_evt_e                           tx_csr_cut_evt,
    input logic                                  unpack_close,
    input logic                                  unpack_errored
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

  // MAC interface
  a_valid_after_init :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) m_tvalid |-> init_done);
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tkeep
  ) && $stable(
      m_tlast
  ));
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      m_tvalid && m_tready && !m_tlast |=> m_tvalid);
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) m_tvalid && !m_tlast |-> m_tkeep == '1);
  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      m_tvalid && m_tlast |-> m_tkeep[0] && ((m_tkeep & (m_tkeep + 1'b1)) == '0));
  a_tuser_end :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      m_tuser |-> m_tvalid && m_tlast && head_cut);
  a_errored_not_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      m_tvalid && m_tlast && !m_tuser && head_cut |-> !head_error);
  a_valid_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      mid_frame && !drain_q |-> m_tvalid);
  a_frame_known :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) m_tvalid |-> !frame_empty);

  // Buffer reads
  // A waiting request keeps its record, except that urgent may rise while the FIFO drains
  gg_rd_req_t rd_fixed;

  always_comb begin
    rd_fixed = tx_bm_rd;
    rd_fixed.urgent = 1'b0;
  end

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      tx_bm_rd_req && !bm_tx_rd_gnt |=> tx_bm_rd_req && $stable(
      rd_fixed
  ));
  a_urgent_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      tx_bm_rd_req && !bm_tx_rd_gnt && tx_bm_rd.urgent |=> tx_bm_rd.urgent);
  a_urgent_continuing :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      tx_bm_rd_req && tx_bm_rd.urgent |-> !tx_bm_rd.first);
  a_rd_words :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      tx_bm_rd_req |-> tx_bm_rd.words inside {[1 : WORDS_PER_CELL]});
  a_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) bm_tx_rd_gnt |-> tx_bm_rd_req);

  // Queues
  a_copy_room :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) qm_tx_copy_valid |-> !copy_full);
  a_word_room :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) bm_tx_rd_valid |-> !word_full);
  a_word_budget :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) ($clog2(
      FIFO_WORDS + 1
  ) + 1)'(word_count) + ($clog2(
      FIFO_WORDS + 1
  ) + 1)'(inflight) <= ($clog2(
      FIFO_WORDS + 1
  ) + 1)'(FIFO_WORDS));

  // Start window
  a_commit_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) txsel_tx_start_valid |-> tx_txsel_ready);
  a_release_window :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) start_release |-> start_valid_q);
  a_release_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) start_release && !start_drop |-> !late_q);

  // Drops
  a_drain_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) drain_q |-> !m_tvalid);
  a_drop_release :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      tx_csr_drop_valid |-> tx_qm_release_valid && !tx_csr_evt_valid);
  a_count_release :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      tx_qm_release_valid |-> $onehot({tx_csr_evt_valid, tx_csr_drop_valid,
      tx_csr_cut_evt_valid && tx_csr_cut_evt != CUT_EVT_SENT}));

  // Cut-through outcomes, exactly one per copy
  a_cut_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      last_accept && head_cut |=> tx_csr_cut_evt_valid != tx_csr_drop_valid);
  a_plain_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      last_accept && !head_cut |=> !tx_csr_cut_evt_valid);
  a_cut_sent_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      tx_csr_cut_evt_valid && tx_csr_cut_evt == CUT_EVT_SENT |-> tx_csr_evt_valid);
  a_cut_evt_release :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      tx_csr_cut_evt_valid |-> tx_qm_release_valid);

  // Reads of a pending copy stay behind the cells its writer's frontier has
  // shown written
  gg_cell_t head_q;
  gg_port_t port_q;
  logic [CELL_CNT_W-1:0] shown_q;
  gg_frontier_t front;
  gg_cell_t track_head;
  logic unused_front;

  assign track_head = setup_push ? setup_head : head_q;
  assign front = rx_tx_frontier[$clog2(NUM_SRC)'(setup_push ? setup_port : port_q)];
  assign unused_front = ^{front.len, front.error};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      port_q  <= '0;
      shown_q <= '0;
    end else begin
      if (setup_push) begin
        head_q  <= setup_head;
        port_q  <= setup_port;
        shown_q <= '0;
      end
      if ((front.active || front.ended) && front.head_cell == track_head &&
          (setup_push || front.cells > shown_q)) begin
        shown_q <= front.cells;
      end
    end
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      rd_grant && rd_open |-> rd_index < shown_q);
  // A frame closed by the unpack without a word had every stored beat taken
  // while it was open, which only an early stop of storing allows
  a_unpack_close :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) unpack_close |-> unpack_errored);
  c_unpack_close :
  cover property (@(posedge clk) unpack_close);
  c_cut_underrun :
  cover property (@(posedge clk) tx_csr_cut_evt_valid && tx_csr_cut_evt == CUT_EVT_UNDERRUN);
  c_cut_flush :
  cover property (@(posedge clk) tx_csr_cut_evt_valid && tx_csr_cut_evt == CUT_EVT_FLUSH);
  c_cut_error :
  cover property (@(posedge clk) tx_csr_cut_evt_valid && tx_csr_cut_evt == CUT_EVT_ERROR);
  c_drain :
  cover property (@(posedge clk) drain_q);
  c_setup :
  cover property (@(posedge clk) setup_push);

  // The MAC holds a pMAC frame in mid-frame for a long express window
  if (PMAC) begin : g_pmac
    localparam int LONG_STALL = 1000;

    logic [$clog2(LONG_STALL+1)-1:0] stall_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stall_q <= '0;
      end else if (!(m_tvalid && !m_tready) || !mid_frame) begin
        stall_q <= '0;
      end else if (stall_q != $clog2(LONG_STALL + 1)'(LONG_STALL)) begin
        stall_q <= stall_q + 1'b1;
      end
    end

    c_long_stall :
    cover property (@(posedge clk) stall_q == $clog2(LONG_STALL + 1)'(LONG_STALL));
  end

endmodule

bind gg_tx gg_tx_chk #(
    .PMAC      (PMAC),
    .FIFO_WORDS(FIFO_WORDS),
    .NUM_SRC   (NUM_SRC)
) u_gg_tx_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_done           (init_done),
    .m_tvalid            (m_tvalid),
    .m_tready            (m_tready),
    .m_tdata             (m_tdata),
    .m_tkeep             (m_tkeep),
    .m_tlast             (m_tlast),
    .m_tuser             (m_tuser),
    .tx_bm_rd_req        (tx_bm_rd_req),
    .bm_tx_rd_gnt        (bm_tx_rd_gnt),
    .tx_bm_rd            (tx_bm_rd),
    .qm_tx_copy_valid    (qm_tx_copy_valid),
    .copy_full           (copy_full),
    .bm_tx_rd_valid      (bm_tx_rd_valid),
    .word_full           (word_full),
    .word_count          (word_count),
    .inflight            (inflight_q),
    .setup_push          (setup_push),
    .frame_empty         (frame_empty),
    .txsel_tx_start_valid(txsel_tx_start_valid),
    .tx_txsel_ready      (tx_txsel_ready),
    .start_release       (start_release),
    .start_valid_q       (start_valid_q),
    .start_drop          (start_q.drop),
    .late_q              (late_q),
    .drain_q             (drain_q),
    .tx_qm_release_valid (tx_qm_release_valid),
    .tx_csr_evt_valid    (tx_csr_evt_valid),
    .tx_csr_drop_valid   (tx_csr_drop_valid),
    .mid_frame           (in_frame_q),
    .rx_tx_frontier      (rx_tx_frontier),
    .setup_head          (setup_q.head_cell),
    .setup_port          (setup_q.desc.in_port),
    .rd_open             (rd_open_q),
    .rd_index            (rd_index_q),
    .rd_grant            (rd_grant),
    .last_accept         (last_accept),
    .head_cut            (head_size.cut),
    .head_error          (head_size.error),
    .tx_csr_cut_evt_valid(tx_csr_cut_evt_valid),
    .tx_csr_cut_evt      (tx_csr_cut_evt),
    .unpack_close        (len_pop && !word_pop),
    .unpack_errored      (unpack_size.cut && unpack_size.error)
);
