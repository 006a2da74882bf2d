// Commit pacing and start windows of one port's two channels.
// A channel commits its winner when its own frame has started, its gg_tx is
// ready, the dequeue spacing has passed and the wire model is quiet. While
// preemption is inactive one commit at a time goes to the channel of the
// winning class. The start window reaches gg_tx the cycle after the dequeue.
module gg_txsel_commit
  import gg_pkg::*;
  import gg_tx_pkg::*;
  import gg_txsel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tx_txsel_ready,
    input logic tx_txsel_started,
    input logic tx_txsel_dropped,
    input logic ready_p,
    input logic started_p,
    input logic dropped_p,

    input logic                                    active_q,
    input logic      [NUM_CLASSES-1:0]             chan_q,
    input logic      [NUM_CLASSES-1:0]             use_p_q,
    input gg_class_t                               winner,
    input gg_class_t                               winner_p,
    input logic                                    any_ok,
    input logic                                    any_ok_p,
    input logic                                    window_q,
    input logic                                    window_p_q,
    input logic                                    walk_ok_q,
    input logic                                    quiet_express,
    input logic                                    quiet_all,
    input logic                                    quiet_cross,
    input gg_head_t  [NUM_CLASSES-1:0]             head_q,
    input logic      [NUM_CLASSES-1:0]             oversize_q,
    input logic      [NUM_CLASSES-1:0]             never_q,
    input gg_etime_t [NUM_CLASSES-1:0]             close_q,
    input gg_time_t  [NUM_CLASSES-1:0]             duration_q,
    input gg_etime_t                               hold_express_q,
    input logic      [NUM_CLASSES-1:0]             plain_ok,
    input logic      [NUM_CLASSES-1:0]             relaxed,
    input logic                                    hold_never_q,
    input logic      [NUM_CLASSES-1:0]             release_never_q,
    input gg_etime_t                               release_hold_q,
    input logic      [NUM_CLASSES-1:0][SPAN_W-1:0] release_span_q,
    input gg_etime_t                               release_floor_q,

    output logic      commit,
    output logic      commit_p,
    output gg_class_t class_p,
    output logic      pending_q,
    output gg_class_t pending_class_q,
    output logic      pending_p_q,
    output gg_class_t pending_class_p_q,
    output logic      relaxed_used,
    output gg_etime_t start_hold_q,
    output logic      floor_on_q,
    output gg_etime_t floor_time_q,

    output logic    txsel_qm_deq_valid,
    output gg_deq_t txsel_qm_deq,
    output logic    txsel_qm_deq_valid_p,
    output gg_deq_t txsel_qm_deq_p,

    output logic      txsel_tx_start_valid,
    output logic      txsel_tx_start_drop,
    output gg_etime_t txsel_tx_start_time,
    output logic      txsel_tx_start_bounded,
    output gg_etime_t txsel_tx_start_latest,
    output logic      txsel_tx_start_valid_p,
    output logic      txsel_tx_start_drop_p,
    output gg_etime_t txsel_tx_start_time_p,
    output logic      txsel_tx_start_bounded_p,
    output gg_etime_t txsel_tx_start_latest_p
);

  logic [GAP_W-1:0] gap_q;
  logic [GAP_W-1:0] gap_p_q;
  logic [1:0] started_q;
  logic [1:0] started_p_q;
  logic to_p;
  logic commit_one;
  logic commit_ready_e;
  logic commit_ready_p;

  // J, the wire end and the credit see a frame's start or drop two cycles
  // after the pending flag clears, so no commit is made in those cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= '0;
      started_p_q <= '0;
    end else begin
      started_q   <= {started_q[0], tx_txsel_started || tx_txsel_dropped};
      started_p_q <= {started_p_q[0], started_p || dropped_p};
    end
  end

  assign commit_ready_e = !pending_q && started_q == '0 && tx_txsel_ready &&
      gap_q == GAP_W'(GAP_CYCLES);
  assign commit_ready_p = !pending_p_q && started_p_q == '0 && ready_p &&
      gap_p_q == GAP_W'(GAP_CYCLES);

  // While inactive one selection feeds both channels, one frame at a time.
  // An express frame after a pMAC start waits for the model itself. The
  // merge sends an express frame that it already holds ahead of a pMAC frame
  // that is not yet on the wire, and the later commit makes that rarer.
  assign to_p = chan_q[winner];
  assign commit_one = !pending_q && started_q == '0 && !pending_p_q && started_p_q == '0 &&
      (to_p ? commit_ready_p : commit_ready_e) && window_q && walk_ok_q && any_ok &&
      (to_p ? quiet_all : quiet_cross);

  assign commit = active_q ?
      (commit_ready_e && window_q && walk_ok_q && any_ok && quiet_express) :
      (commit_one && !to_p);
  assign commit_p = active_q ?
      (commit_ready_p && window_p_q && walk_ok_q && any_ok_p && quiet_all) :
      (commit_one && to_p);
  assign class_p = active_q ? winner_p : winner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q   <= '0;
      gap_p_q <= '0;
    end else begin
      if (commit) begin
        gap_q <= '0;
      end else if (gap_q != GAP_W'(GAP_CYCLES)) begin
        gap_q <= gap_q + 1'b1;
      end
      if (commit_p) begin
        gap_p_q <= '0;
      end else if (gap_p_q != GAP_W'(GAP_CYCLES)) begin
        gap_p_q <= gap_p_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q         <= 1'b0;
      pending_class_q   <= '0;
      pending_p_q       <= 1'b0;
      pending_class_p_q <= '0;
    end else begin
      if (commit) begin
        pending_q       <= 1'b1;
        pending_class_q <= winner;
      end else if (tx_txsel_started || tx_txsel_dropped) begin
        pending_q <= 1'b0;
      end
      if (commit_p) begin
        pending_p_q       <= 1'b1;
        pending_class_p_q <= class_p;
      end else if (started_p || dropped_p) begin
        pending_p_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txsel_qm_deq_valid   <= 1'b0;
      txsel_qm_deq         <= '0;
      txsel_qm_deq_valid_p <= 1'b0;
      txsel_qm_deq_p       <= '0;
    end else begin
      txsel_qm_deq_valid   <= commit;
      txsel_qm_deq_valid_p <= commit_p;
      if (commit) begin
        txsel_qm_deq <= '{tclass: winner, shaped_queue: head_q[winner].shaped_queue};
      end
      if (commit_p) begin
        txsel_qm_deq_p <= '{tclass: class_p, shaped_queue: head_q[class_p].shaped_queue};
      end
    end
  end

  // Start window. The latest start is formed in the cycle after the commit,
  // to keep the subtract off the priority pick, so the window reaches gg_tx
  // one cycle after the dequeue. The copy comes from gg_qm later still.
  logic start_pending_q;
  logic start_drop_q;
  gg_etime_t start_time_q;
  logic start_bounded_q;
  gg_etime_t start_close_q;
  gg_time_t start_duration_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending_q  <= 1'b0;
      start_drop_q     <= 1'b0;
      start_time_q     <= '0;
      start_bounded_q  <= 1'b0;
      start_close_q    <= '0;
      start_duration_q <= '0;
      start_hold_q     <= HOLD_TIME;
    end else begin
      start_pending_q <= commit;
      if (commit) begin
        start_drop_q     <= oversize_q[winner];
        start_time_q     <= head_q[winner].elig;
        start_bounded_q  <= !never_q[winner];
        start_close_q    <= close_q[winner];
        start_duration_q <= duration_q[winner];
        start_hold_q     <= hold_express_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txsel_tx_start_valid   <= 1'b0;
      txsel_tx_start_drop    <= 1'b0;
      txsel_tx_start_time    <= '0;
      txsel_tx_start_bounded <= 1'b0;
      txsel_tx_start_latest  <= '0;
    end else begin
      txsel_tx_start_valid <= start_pending_q;
      if (start_pending_q) begin
        txsel_tx_start_drop    <= start_drop_q;
        txsel_tx_start_time    <= start_time_q;
        txsel_tx_start_bounded <= start_bounded_q;
        txsel_tx_start_latest  <= start_close_q - ETIME_W'(start_duration_q);
      end
    end
  end

  // Start window of the preemptable channel. A class whose latest start
  // comes from the hold is bounded even when its gate never closes.
  logic start_pending_p_q;
  logic start_drop_p_q;
  gg_etime_t start_time_p_q;
  logic start_bounded_p_q;
  gg_etime_t start_close_p_q;
  gg_time_t start_duration_p_q;
  logic start_release_p_q;
  gg_etime_t start_release_hold_p_q;
  logic [SPAN_W-1:0] start_span_p_q;

  assign relaxed_used = relaxed[class_p] && !plain_ok[class_p];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending_p_q      <= 1'b0;
      start_drop_p_q         <= 1'b0;
      start_time_p_q         <= '0;
      start_bounded_p_q      <= 1'b0;
      start_close_p_q        <= '0;
      start_duration_p_q     <= '0;
      start_release_p_q      <= 1'b0;
      start_release_hold_p_q <= '0;
      start_span_p_q         <= '0;
      floor_on_q             <= 1'b0;
      floor_time_q           <= '0;
    end else begin
      start_pending_p_q <= commit_p;
      if (commit_p) begin
        start_drop_p_q <= oversize_q[class_p];
        start_time_p_q <= head_q[class_p].elig;
        start_bounded_p_q <= relaxed_used ? !release_never_q[class_p] :
            (!never_q[class_p] || (use_p_q[class_p] && !hold_never_q));
        start_close_p_q <= close_q[class_p];
        start_duration_p_q <= duration_q[class_p];
        start_release_p_q <= relaxed_used;
        start_release_hold_p_q <= release_hold_q;
        start_span_p_q <= release_span_q[class_p];
        floor_on_q <= relaxed_used && !oversize_q[class_p];
        floor_time_q <= release_floor_q;
      end
    end
  end

  // A frame that the hold may cut must end by its class's close after the
  // release, wherever it starts
  gg_etime_t latest_plain_p;
  gg_etime_t latest_release_p;

  assign latest_plain_p = start_close_p_q - ETIME_W'(start_duration_p_q);
  assign latest_release_p = start_release_hold_p_q +
      ETIME_W'({start_span_p_q, TIME_FRAC_W'(0)}) - ETIME_W'(start_duration_p_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txsel_tx_start_valid_p   <= 1'b0;
      txsel_tx_start_drop_p    <= 1'b0;
      txsel_tx_start_time_p    <= '0;
      txsel_tx_start_bounded_p <= 1'b0;
      txsel_tx_start_latest_p  <= '0;
    end else begin
      txsel_tx_start_valid_p <= start_pending_p_q;
      if (start_pending_p_q) begin
        txsel_tx_start_drop_p    <= start_drop_p_q;
        txsel_tx_start_time_p    <= start_time_p_q;
        txsel_tx_start_bounded_p <= start_bounded_p_q;
        txsel_tx_start_latest_p  <= start_release_p_q ? latest_release_p : latest_plain_p;
      end
    end
  end

endmodule
