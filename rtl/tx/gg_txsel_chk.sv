// Transmission selection checker: dequeue spacing, heads and start windows
module gg_txsel_chk
  import gg_pkg::*;
  import gg_tx_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input gg_head_t  [NUM_CLASSES-1:0] qm_txsel_head,
    input logic                        txsel_qm_deq_valid,
    input gg_class_t                   deq_class,
    input logic                        tx_txsel_ready,
    input logic                        txsel_tx_start_valid,
    input logic                        txsel_tx_start_drop,
    input gg_etime_t                   txsel_tx_start_time,
    input logic                        txsel_tx_start_bounded,
    input gg_etime_t                   txsel_tx_start_latest,
    input logic                        pending_q,
    input logic                        wire_on_q,
    input gg_etime_t                   wire_end_q,
    input gg_etime_t                   wire_gap_q,
    input gg_etime_t                   wire_chain_end,
    input logic                        wire_chain_on,
    input logic                        wire_gap_used,
    input logic                        fast_on_q,
    input logic                        fast_x_q,
    input gg_etime_t                   fast_end_q,
    input gg_etime_t                   model_port_end,
    input gg_etime_t                   model_express_end,
    input logic                        quiet_all,
    input gg_etime_t                   now_q,
    input logic                        start_seen_q,
    input logic                        start_seen_p_q,
    input logic                        tx_txsel_started,
    input logic                        tx_txsel_dropped,
    input gg_etime_t                   start_hold_q,
    input logic                        commit,
    input logic                        commit_p,
    input logic                        pending_p_q,
    input gg_class_t                   pending_class_q,
    input gg_class_t                   pending_class_p_q,
    input logic                        tx_txsel_busy,
    input gg_class_t                   tx_txsel_busy_class,
    input logic                        busy_p,
    input gg_class_t                   busy_class_p,
    input logic                        preempt_active_q,
    input logic                        mm_preempt_active,
    input logic                        mm_hold_req,
    input logic                        txsel_csr_hold_evt,
    input logic      [NUM_CLASSES-1:0] status_q,
    input logic      [NUM_CLASSES-1:0] chan_q,
    input logic                        release_ok_q,
    input logic                        release_here_q,
    input logic                        relaxed_used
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

  // Heads as the commit saw them
  gg_head_t [NUM_CLASSES-1:0] head_d1_q;
  gg_head_t [NUM_CLASSES-1:0] head_d2_q;
  gg_head_t [NUM_CLASSES-1:0] head_d3_q;
  gg_class_t deq_class_q;

  always_ff @(posedge clk) begin
    head_d1_q   <= qm_txsel_head;
    head_d2_q   <= head_d1_q;
    head_d3_q   <= head_d2_q;
    deq_class_q <= deq_class;
  end

  // Dequeues
  a_deq_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      txsel_qm_deq_valid |=> !txsel_qm_deq_valid [* (QM_HEAD_LAT + 1)]);
  a_deq_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) txsel_qm_deq_valid |-> $past(
      tx_txsel_ready
  ));
  a_deq_head :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) txsel_qm_deq_valid |-> head_d2_q[deq_class].valid);
  a_deq_start :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      txsel_qm_deq_valid |=> txsel_tx_start_valid);
  a_start_deq :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) txsel_tx_start_valid |-> $past(
      txsel_qm_deq_valid
  ));
  a_deq_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) txsel_qm_deq_valid |-> !$past(
      pending_q
  ));

  // Start windows
  a_start_after_elig :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) txsel_tx_start_valid |-> !gg_etime_after(
      head_d3_q[deq_class_q].elig, txsel_tx_start_time
  ));
  a_window_order :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      txsel_tx_start_valid && txsel_tx_start_bounded && !txsel_tx_start_drop |-> !gg_etime_after(
      txsel_tx_start_time, txsel_tx_start_latest
  ));
  // A bounded frame must fit its gate from the wire end of the frames ahead.
  // The latest start keeps room for a first beat held by the MAC, which a
  // frame that waits for the wire end does not need.
  a_wire_latest :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      txsel_tx_start_valid && txsel_tx_start_bounded && !txsel_tx_start_drop && wire_on_q |->
      !gg_etime_after(
      wire_end_q, txsel_tx_start_latest + start_hold_q
  ));

  // Gap that the chained end adds to the busy end
  function automatic gg_etime_t gap_added(logic chain_on, gg_etime_t gap);
    return (chain_on && gap != '0 && !gap[ETIME_W-1]) ? gap : '0;
  endfunction

  gg_etime_t gap_exact;
  gg_etime_t added_registered;
  gg_etime_t added_exact;

  assign gap_exact = wire_chain_end - now_q;
  assign added_registered = gap_added(wire_chain_on, wire_gap_q);
  assign added_exact = gap_added(wire_chain_on, gap_exact);

  // The chained wire end adds the gap to now from a register loaded a cycle
  // ahead. Starts are apart, and a preemption port uses the register only
  // after its model was quiet, so the register lags only when the port goes
  // idle just before the start. Either gap must then give the same end.
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      tx_txsel_started |=> !tx_txsel_started);
  a_wire_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      wire_gap_used && (start_seen_q || start_seen_p_q) |-> added_registered == added_exact);
  // The fast wire end of a preemption port is what the model reaches
  a_fast_port_end :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      fast_on_q && quiet_all |-> model_port_end == fast_end_q);
  a_fast_express_end :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      fast_on_q && fast_x_q && quiet_all |-> model_express_end == fast_end_q);
  c_fast_commit :
  cover property (@(posedge clk) disable iff (!rst_n) fast_on_q && !quiet_all && (commit || commit_p));
  a_start_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) !(tx_txsel_started && tx_txsel_dropped));
  a_end_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      tx_txsel_started || tx_txsel_dropped |-> pending_q);


  // Preemption. While inactive one frame at a time is committed across both
  // channels, and a class is never on both channels.
  logic [NUM_CLASSES-1:0] on_express;
  logic [NUM_CLASSES-1:0] on_preempt;
  logic hold_evt_expected_q;
  logic hold_prev_q;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_on
    assign on_express[c] = (pending_q && pending_class_q == gg_class_t'(c)) ||
        (tx_txsel_busy && tx_txsel_busy_class == gg_class_t'(c));
    assign on_preempt[c] = (pending_p_q && pending_class_p_q == gg_class_t'(c)) ||
        (busy_p && busy_class_p == gg_class_t'(c));
  end

  always_ff @(posedge clk) begin
    hold_prev_q <= mm_hold_req;
  end

  assign hold_evt_expected_q = mm_hold_req && !hold_prev_q;

  a_one_committed :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      !(!preempt_active_q && (commit || commit_p) &&
      (pending_q || pending_p_q || (commit && commit_p))));
  a_class_one_channel :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      (on_express & on_preempt) == '0);
  a_hold_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) !(mm_hold_req && !$past(
      mm_preempt_active, 2
  )));
  a_hold_evt :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      txsel_csr_hold_evt == hold_evt_expected_q);

  // While the hold is up, a preemptable frame is committed only in the hold
  // entry itself and only when the release directly follows it
  a_hold_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      !(preempt_active_q && commit_p && mm_hold_req && !(release_ok_q && release_here_q)));

  c_both_committed :
  cover property (@(posedge clk) disable iff (!rst_n) preempt_active_q && pending_q && pending_p_q);
  c_hold_rise :
  cover property (@(posedge clk) disable iff (!rst_n) txsel_csr_hold_evt);
  c_release_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_p && relaxed_used);
  c_release_commit_held :
  cover property (@(posedge clk) disable iff (!rst_n) commit_p && relaxed_used && mm_hold_req);
  c_status_deferred :
  cover property (@(posedge clk) disable iff (!rst_n)
      status_q != chan_q && (on_express | on_preempt) != '0);

endmodule

bind gg_txsel gg_txsel_chk u_gg_txsel_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .qm_txsel_head         (qm_txsel_head),
    .txsel_qm_deq_valid    (txsel_qm_deq_valid),
    .deq_class             (txsel_qm_deq.tclass),
    .tx_txsel_ready        (tx_txsel_ready),
    .txsel_tx_start_valid  (txsel_tx_start_valid),
    .txsel_tx_start_drop   (txsel_tx_start_drop),
    .txsel_tx_start_time   (txsel_tx_start_time),
    .txsel_tx_start_bounded(txsel_tx_start_bounded),
    .txsel_tx_start_latest (txsel_tx_start_latest),
    .pending_q             (pending_q),
    .wire_on_q             (wire_on_q),
    .wire_end_q            (wire_end_q),
    .wire_gap_q            (wire_gap_q),
    .wire_chain_end        (wire_chain_end),
    .wire_chain_on         (u_wire_end.wire_chain_on),
    .wire_gap_used         (wire_gap_used),
    .fast_on_q             (fast_on_q),
    .fast_x_q              (fast_x_q),
    .fast_end_q            (fast_end_q),
    .model_port_end        (model_port_end),
    .model_express_end     (model_express_end),
    .quiet_all             (quiet_all),
    .now_q                 (now_q),
    .start_seen_q          (start_seen_q),
    .start_seen_p_q        (start_seen_p_q),
    .tx_txsel_started      (tx_txsel_started),
    .tx_txsel_dropped      (tx_txsel_dropped),
    .start_hold_q          (start_hold_q),
    .commit                (commit),
    .commit_p              (commit_p),
    .pending_p_q           (pending_p_q),
    .pending_class_q       (pending_class_q),
    .pending_class_p_q     (pending_class_p_q),
    .tx_txsel_busy         (tx_txsel_busy),
    .tx_txsel_busy_class   (tx_txsel_busy_class),
    .busy_p                (busy_p),
    .busy_class_p          (busy_class_p),
    .preempt_active_q      (active_q),
    .mm_preempt_active     (mm_preempt_active),
    .mm_hold_req           (mm_hold_req),
    .txsel_csr_hold_evt    (txsel_csr_hold_evt),
    .status_q              (status_q),
    .chan_q                (chan_q),
    .release_ok_q          (release_ok_q),
    .release_here_q        (release_here_q),
    .relaxed_used          (relaxed_used)
);
