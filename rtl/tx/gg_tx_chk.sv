// Transmit path checker: MAC handshake, read requests, queues, start window and drops
module gg_tx_chk
  import gg_pkg::*;
#(
    parameter bit PMAC = 1'b0,
    parameter int FIFO_WORDS = 16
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
    input logic                                  mid_frame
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
  a_tuser_low :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) !m_tuser);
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
      tx_qm_release_valid |-> tx_csr_evt_valid || tx_csr_drop_valid);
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
    .FIFO_WORDS(FIFO_WORDS)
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
    .mid_frame           (in_frame_q)
);
