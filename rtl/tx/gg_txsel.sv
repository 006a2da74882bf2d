// Transmission selection of one egress port.
// Every cycle we judge the class heads at the projected start, which is the
// estimated end of the frame on the wire or now plus the lead on an idle port.
// The highest class whose head is eligible, whose gate stays open until the
// frame ends and whose shaper credit is not negative is dequeued, at most the
// lead before its start, and gg_tx gets the window in which it may start. A
// head above its class's maximum SDU is dequeued for a drop. On a preemption
// port a second channel feeds the pMAC: the two act as one selector while
// preemption is inactive and commit on their own while it is active, over one
// wire model.
module gg_txsel
  import gg_pkg::*;
  import gg_tx_pkg::*;
  import gg_txsel_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter bit EN_CBS = 1'b1,
    parameter bit EN_TAS = 1'b1,
    parameter int LEAD_CYCLES = 24,
    parameter bit PMAC = 1'b0,
    parameter int PMAC_SRC = 0,
    parameter int NUM_SRC = MAX_PORTS + (PMAC ? MAX_PMAC : 0)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  gg_time_t                   tb_now,
    input  logic         [EPOCH_W-1:0] tb_epoch,
    input  gg_ptp_time_t               tb_ptp_now,
    input  logic                       csr_dcmd_valid,
    input  gg_cmd_t                    csr_dcmd,
    output gg_rsp_t                    txsel_csr_rsp,

    input  gg_head_t [NUM_CLASSES-1:0] qm_txsel_head,
    output logic                       txsel_qm_deq_valid,
    output gg_deq_t                    txsel_qm_deq,

    input  logic                  tx_txsel_ready,
    input  logic                  tx_txsel_started,
    input  logic                  tx_txsel_dropped,
    input  logic                  tx_txsel_busy,
    input  gg_class_t             tx_txsel_busy_class,
    input  gg_etime_t             tx_txsel_busy_end,
    output logic                  txsel_tx_start_valid,
    output logic                  txsel_tx_start_drop,
    output gg_etime_t             txsel_tx_start_time,
    output logic                  txsel_tx_start_bounded,
    output gg_etime_t             txsel_tx_start_latest,
    output logic      [TPB_W-1:0] txsel_tx_tpb,

    output logic    txsel_qm_deq_valid_p,
    output gg_deq_t txsel_qm_deq_p,

    input  logic                  tx_txsel_ready_p,
    input  logic                  tx_txsel_started_p,
    input  logic                  tx_txsel_dropped_p,
    input  logic                  tx_txsel_busy_p,
    input  gg_class_t             tx_txsel_busy_class_p,
    input  gg_etime_t             tx_txsel_busy_end_p,
    output logic                  txsel_tx_start_valid_p,
    output logic                  txsel_tx_start_drop_p,
    output gg_etime_t             txsel_tx_start_time_p,
    output logic                  txsel_tx_start_bounded_p,
    output gg_etime_t             txsel_tx_start_latest_p,
    output logic      [TPB_W-1:0] txsel_tx_tpb_p,

    input  logic mm_preempt_active,
    output logic mm_hold_req,
    output logic txsel_csr_hold_evt
);

  // One cycle is taken as 3.125 ns for the lead
  localparam gg_etime_t LEAD_TIME = (ETIME_W'(LEAD_CYCLES) * ETIME_W'(3125) <<
                                     TIME_FRAC_W) / ETIME_W'(1000);

  gg_etime_t now_ext;
  gg_etime_t now_q;
  assign now_ext = {tb_epoch, tb_now};

  // Time per byte
  logic [TPB_W-1:0] tpb_q;
  logic [TPB_COARSE_W-1:0] tpb_coarse_q;

  gg_txsel_rate #(
      .PORT_ID(PORT_ID)
  ) u_rate (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_dcmd_valid(csr_dcmd_valid),
      .csr_dcmd      (csr_dcmd),
      .tpb_q         (tpb_q),
      .tpb_coarse_q  (tpb_coarse_q)
  );

  assign txsel_tx_tpb   = tpb_q;
  assign txsel_tx_tpb_p = PMAC ? tpb_q : '0;

  // pMAC channel inputs, held low without a pMAC
  logic ready_p;
  logic started_p;
  logic dropped_p;
  logic busy_p;
  gg_class_t busy_class_p;
  gg_etime_t busy_end_p;
  logic active_q;

  assign ready_p      = PMAC && tx_txsel_ready_p;
  assign started_p    = PMAC && tx_txsel_started_p;
  assign dropped_p    = PMAC && tx_txsel_dropped_p;
  assign busy_p       = PMAC && tx_txsel_busy_p;
  assign busy_class_p = PMAC ? tx_txsel_busy_class_p : '0;
  assign busy_end_p   = PMAC ? tx_txsel_busy_end_p : '0;

  // Committed frame until its first beat or its drop, per channel
  logic pending_q;
  gg_class_t pending_class_q;
  logic pending_p_q;
  gg_class_t pending_class_p_q;

  // Preemption status, class binding and hold
  logic [NUM_CLASSES-1:0] status_q;
  logic [1:0] add_frag_q;
  logic [NUM_CLASSES-1:0] chan_q;
  logic [NUM_CLASSES-1:0] use_p;
  logic [NUM_CLASSES-1:0] use_p_q;
  gg_etime_t hold_express_q;
  gg_etime_t lead_express_q;
  gg_etime_t overhead_time_q;
  gg_etime_t overhead_hold_q;
  logic hold_q;
  logic hold_evt_q;
  gg_rsp_t preempt_csr_rsp;
  logic commit;
  logic commit_p;
  gg_class_t winner;
  gg_class_t winner_p;
  gg_class_t class_p;

  // Heads as judged, one register after gg_qm
  gg_head_t [NUM_CLASSES-1:0] head_q;

  // Shaper
  logic [NUM_CLASSES-1:0] credit_ok;
  logic start_seen_q;
  logic start_seen_p_q;
  gg_rsp_t cbs_csr_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q   <= 1'b0;
      start_seen_p_q <= 1'b0;
    end else begin
      start_seen_q   <= tx_txsel_started;
      start_seen_p_q <= started_p;
    end
  end

  gg_txsel_credit #(
      .PORT_ID    (PORT_ID),
      .EN_CBS     (EN_CBS),
      .LEAD_CYCLES(LEAD_CYCLES),
      .NUM_SRC    (NUM_SRC)
  ) u_credit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_dcmd_valid      (csr_dcmd_valid),
      .csr_dcmd            (csr_dcmd),
      .cbs_csr_rsp         (cbs_csr_rsp),
      .now_q               (now_q),
      .head_q              (head_q),
      .commit              (commit),
      .winner              (winner),
      .commit_p            (commit_p),
      .class_p             (class_p),
      .txsel_qm_deq_valid  (txsel_qm_deq_valid),
      .deq_class           (txsel_qm_deq.tclass),
      .txsel_qm_deq_valid_p(txsel_qm_deq_valid_p),
      .deq_class_p         (txsel_qm_deq_p.tclass),
      .pending_q           (pending_q),
      .pending_class_q     (pending_class_q),
      .pending_p_q         (pending_p_q),
      .pending_class_p_q   (pending_class_p_q),
      .start_seen_q        (start_seen_q),
      .tx_txsel_busy_class (tx_txsel_busy_class),
      .tx_txsel_busy_end   (tx_txsel_busy_end),
      .start_seen_p_q      (start_seen_p_q),
      .busy_class_p        (busy_class_p),
      .busy_end_p          (busy_end_p),
      .credit_ok           (credit_ok)
  );

  // Time-aware gate
  logic tas_entry_bounded;
  logic tas_valid;
  logic [NUM_CLASSES-1:0] tas_gates;
  gg_etime_t tas_entry_end;
  gg_etime_t [NUM_CLASSES-1:0] tas_close;
  logic [NUM_CLASSES-1:0] tas_never;
  gg_len_t [NUM_CLASSES-1:0] tas_max_sdu;
  gg_rsp_t tas_csr_rsp;
  logic tas_list_hold;
  gg_etime_t tas_hold_close;
  logic tas_hold_never;
  logic [NUM_CLASSES-1:0] tas_hold_first;
  logic tas_release_ok;
  logic tas_release_here;
  gg_etime_t tas_release_end;
  logic [NUM_CLASSES-1:0] tas_release_gates;
  logic [NUM_CLASSES-1:0][SPAN_W-1:0] tas_release_span;
  logic [NUM_CLASSES-1:0] tas_release_never;

  if (EN_TAS) begin : g_tas
    gg_txsel_tas #(
        .PORT_ID(PORT_ID),
        .PMAC   (PMAC)
    ) u_tas (
        .clk              (clk),
        .rst_n            (rst_n),
        .tb_now           (tb_now),
        .tb_epoch         (tb_epoch),
        .tb_ptp_now       (tb_ptp_now),
        .csr_dcmd_valid   (csr_dcmd_valid),
        .csr_dcmd         (csr_dcmd),
        .tas_csr_rsp      (tas_csr_rsp),
        .tas_entry_bounded(tas_entry_bounded),
        .tas_valid        (tas_valid),
        .tas_gates        (tas_gates),
        .tas_entry_end    (tas_entry_end),
        .tas_close        (tas_close),
        .tas_never        (tas_never),
        .tas_max_sdu      (tas_max_sdu),
        .tas_list_hold    (tas_list_hold),
        .tas_hold_close   (tas_hold_close),
        .tas_hold_never   (tas_hold_never),
        .tas_hold_first   (tas_hold_first),
        .tas_release_ok   (tas_release_ok),
        .tas_release_here (tas_release_here),
        .tas_release_end  (tas_release_end),
        .tas_release_gates(tas_release_gates),
        .tas_release_span (tas_release_span),
        .tas_release_never(tas_release_never)
    );
  end else begin : g_no_tas
    localparam int GCL_ENTRY_W = $clog2(TAS_LIST);

    assign tas_entry_bounded = 1'b0;
    assign tas_valid         = 1'b1;
    assign tas_gates         = '1;
    assign tas_entry_end     = '0;
    assign tas_close         = '0;
    assign tas_never         = '1;
    assign tas_max_sdu       = '0;
    assign tas_list_hold     = 1'b0;
    assign tas_hold_close    = '0;
    assign tas_hold_never    = 1'b1;
    assign tas_hold_first    = '0;
    assign tas_release_ok    = 1'b0;
    assign tas_release_here  = 1'b0;
    assign tas_release_end   = '0;
    assign tas_release_gates = '0;
    assign tas_release_span  = '0;
    assign tas_release_never = '0;

    logic unused_ptp;
    assign unused_ptp = ^{tb_ptp_now, tas_close};
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tas_csr_rsp <= '0;
      end else begin
        tas_csr_rsp.valid <= csr_dcmd_valid && csr_dcmd.op == CMD_READ &&
            ((csr_dcmd.table_id == TBL_TAS && csr_dcmd.index == CMD_INDEX_W'(PORT_ID)) ||
             (csr_dcmd.table_id == TBL_TAS_GCL &&
              csr_dcmd.index[CMD_INDEX_W-1:GCL_ENTRY_W] ==
              (CMD_INDEX_W - GCL_ENTRY_W)'(PORT_ID)) ||
             (csr_dcmd.table_id == TBL_TAS_MAXSDU &&
              csr_dcmd.index[CMD_INDEX_W-1:CLASS_W] == (CMD_INDEX_W - CLASS_W)'(PORT_ID)));
      end
    end
  end

  assign txsel_csr_rsp = '{
          valid: cbs_csr_rsp.valid | tas_csr_rsp.valid | preempt_csr_rsp.valid,
          data: cbs_csr_rsp.data | tas_csr_rsp.data | preempt_csr_rsp.data
      };
  // Judged start. J is the later of now and the estimated end of the frame
  // on the wire, or now plus the lead on an idle port. We take now, now plus
  // the lead and the port state from registers, a cycle old, to keep the time
  // base and gg_tx out of the compares. The commit window carries one cycle
  // more, because a commit made a cycle later than the full lead costs line
  // rate on a loaded port. Each compare against J is made for all three
  // candidates and picked afterwards, so the registers below see one subtract
  // and a select. View 0 is the express channel, or both channels while
  // preemption is inactive, and view 1 the preemptable channel.
  gg_etime_t lead_now_q;
  gg_etime_t window_edge_q;
  logic port_busy_q;
  gg_etime_t port_end_q;
  gg_etime_t lead_hold_q;
  gg_etime_t end_hold_q;
  gg_etime_t now_hold_q;
  logic window_q;
  logic port_busy_p_q;
  gg_etime_t port_end_p_q;
  gg_etime_t lead_hold_p_q;
  gg_etime_t end_hold_p_q;
  gg_etime_t now_hold_p_q;
  logic window_p_q;
  logic last_p_q;
  logic busy_view;
  logic view_p;
  gg_etime_t end_view;
  gg_etime_t end_hold_express;
  gg_etime_t end_hold_preempt;

  // While inactive, J follows the channel that started a frame last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_p_q <= 1'b0;
    end else if (started_p || dropped_p) begin
      last_p_q <= 1'b1;
    end else if (tx_txsel_started || tx_txsel_dropped) begin
      last_p_q <= 1'b0;
    end
  end

  assign busy_view = tx_txsel_busy || (!active_q && busy_p);
  assign view_p = !active_q && busy_p && (last_p_q || !tx_txsel_busy);
  assign end_view = view_p ? busy_end_p : tx_txsel_busy_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q         <= '0;
      lead_now_q    <= LEAD_TIME;
      window_edge_q <= LEAD_TIME + CYCLE_TIME;
      port_busy_q   <= 1'b0;
      port_end_q    <= '0;
      port_busy_p_q <= 1'b0;
      port_end_p_q  <= '0;
    end else begin
      now_q         <= now_ext;
      lead_now_q    <= now_ext + LEAD_TIME;
      window_edge_q <= now_ext + LEAD_TIME + CYCLE_TIME;
      port_busy_q   <= busy_view;
      port_end_q    <= end_view;
      port_busy_p_q <= busy_p;
      port_end_p_q  <= busy_end_p;
    end
  end

  // The MAC may hold tready low on a first beat for up to
  // FIRST_BEAT_HOLD_CYCLES, so the gate is judged from J plus that hold, and
  // the latest start is moved the same hold earlier. The wire end needs no
  // hold, because a frame behind it goes on the wire after it anyway. Both
  // busy ends get their hold before the view is picked, because the busy
  // flags from gg_tx arrive late in the cycle.
  assign end_hold_express = etime_add(tx_txsel_busy_end, hold_express_q);
  assign end_hold_preempt = etime_add(busy_end_p, hold_express_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_hold_q   <= LEAD_TIME + HOLD_TIME;
      end_hold_q    <= HOLD_TIME;
      now_hold_q    <= HOLD_TIME;
      lead_hold_p_q <= LEAD_TIME + HOLD_TIME;
      end_hold_p_q  <= HOLD_TIME;
      now_hold_p_q  <= HOLD_TIME;
    end else begin
      lead_hold_q   <= etime_add(now_ext, lead_express_q);
      end_hold_q    <= view_p ? end_hold_preempt : end_hold_express;
      now_hold_q    <= etime_add(now_ext, hold_express_q);
      lead_hold_p_q <= now_ext + LEAD_TIME + HOLD_TIME;
      end_hold_p_q  <= busy_end_p + HOLD_TIME;
      now_hold_p_q  <= now_ext + HOLD_TIME;
    end
  end

  // Wire end
  gg_etime_t wire_end_q;
  gg_etime_t wire_gap_q;
  logic wire_on_q;
  logic wire_late;
  gg_etime_t wire_chain_end;
  gg_etime_t wire_port_end;
  logic wire_late_p;
  logic frame_on;
  gg_class_t frame_class;
  logic quiet_all;
  logic commit_quiet_express;
  logic commit_quiet_all;
  logic commit_quiet_cross;
  logic floor_on_q;
  gg_etime_t floor_time_q;
  logic fast_on_q;
  logic fast_x_q;
  gg_etime_t fast_end_q;
  gg_etime_t model_port_end;
  gg_etime_t model_express_end;
  logic wire_gap_used;

  gg_txsel_wire_end #(
      .PMAC(PMAC)
  ) u_wire_end (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now_ext             (now_ext),
      .now_q               (now_q),
      .active_q            (active_q),
      .tpb_q               (tpb_q),
      .add_frag_q          (add_frag_q),
      .floor_on_q          (floor_on_q),
      .floor_time_q        (floor_time_q),
      .start_seen_q        (start_seen_q),
      .tx_txsel_dropped    (tx_txsel_dropped),
      .tx_txsel_busy_end   (tx_txsel_busy_end),
      .start_seen_p_q      (start_seen_p_q),
      .busy_class_p        (busy_class_p),
      .busy_end_p          (busy_end_p),
      .wire_on_q           (wire_on_q),
      .wire_end_q          (wire_end_q),
      .wire_late           (wire_late),
      .wire_late_p         (wire_late_p),
      .wire_port_end       (wire_port_end),
      .wire_gap_q          (wire_gap_q),
      .wire_chain_end      (wire_chain_end),
      .wire_gap_used       (wire_gap_used),
      .fast_on_q           (fast_on_q),
      .fast_x_q            (fast_x_q),
      .fast_end_q          (fast_end_q),
      .model_port_end      (model_port_end),
      .model_express_end   (model_express_end),
      .frame_on            (frame_on),
      .frame_class         (frame_class),
      .quiet_all           (quiet_all),
      .commit_quiet_express(commit_quiet_express),
      .commit_quiet_all    (commit_quiet_all),
      .commit_quiet_cross  (commit_quiet_cross)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q   <= 1'b0;
      window_p_q <= 1'b0;
    end else begin
      window_q   <= !port_busy_q || !gg_etime_after(port_end_q, window_edge_q);
      window_p_q <= !port_busy_p_q || !gg_etime_after(port_end_p_q, window_edge_q);
    end
  end

  // Status, binding and hold
  gg_txsel_preempt #(
      .PORT_ID    (PORT_ID),
      .LEAD_CYCLES(LEAD_CYCLES),
      .PMAC       (PMAC)
  ) u_preempt (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_dcmd_valid     (csr_dcmd_valid),
      .csr_dcmd           (csr_dcmd),
      .preempt_csr_rsp    (preempt_csr_rsp),
      .mm_preempt_active  (mm_preempt_active),
      .tpb_coarse_q       (tpb_coarse_q),
      .tas_list_hold      (tas_list_hold),
      .pending_q          (pending_q),
      .pending_class_q    (pending_class_q),
      .pending_p_q        (pending_p_q),
      .pending_class_p_q  (pending_class_p_q),
      .tx_txsel_busy      (tx_txsel_busy),
      .tx_txsel_busy_class(tx_txsel_busy_class),
      .busy_p             (busy_p),
      .busy_class_p       (busy_class_p),
      .frame_on           (frame_on),
      .frame_class        (frame_class),
      .commit             (commit),
      .winner             (winner),
      .commit_p           (commit_p),
      .class_p            (class_p),
      .active_q           (active_q),
      .status_q           (status_q),
      .add_frag_q         (add_frag_q),
      .chan_q             (chan_q),
      .use_p              (use_p),
      .use_p_q            (use_p_q),
      .hold_express_q     (hold_express_q),
      .lead_express_q     (lead_express_q),
      .overhead_time_q    (overhead_time_q),
      .overhead_hold_q    (overhead_hold_q),
      .hold_q             (hold_q),
      .hold_evt_q         (hold_evt_q)
  );

  assign mm_hold_req = hold_q;
  assign txsel_csr_hold_evt = hold_evt_q;

  // Judge and pick
  logic [NUM_CLASSES-1:0] oversize_q;
  gg_etime_t [NUM_CLASSES-1:0] close_q;
  gg_time_t [NUM_CLASSES-1:0] duration_q;
  logic [NUM_CLASSES-1:0] gates_q;
  logic [NUM_CLASSES-1:0] never_q;
  logic entry_bounded_q;
  logic walk_ok_q;
  logic hold_never_q;
  logic release_ok_q;
  logic release_here_q;
  logic [NUM_CLASSES-1:0] release_never_q;
  gg_etime_t release_hold_q;
  logic [NUM_CLASSES-1:0][SPAN_W-1:0] release_span_q;
  gg_etime_t release_floor_q;
  logic [NUM_CLASSES-1:0] plain_ok;
  logic [NUM_CLASSES-1:0] relaxed;
  logic any_ok;
  logic any_ok_p;

  gg_txsel_judge #(
      .EN_TAS(EN_TAS),
      .PMAC  (PMAC)
  ) u_judge (
      .clk              (clk),
      .rst_n            (rst_n),
      .qm_txsel_head    (qm_txsel_head),
      .tpb_coarse_q     (tpb_coarse_q),
      .now_q            (now_q),
      .lead_now_q       (lead_now_q),
      .port_busy_q      (port_busy_q),
      .port_end_q       (port_end_q),
      .port_busy_p_q    (port_busy_p_q),
      .port_end_p_q     (port_end_p_q),
      .lead_hold_q      (lead_hold_q),
      .end_hold_q       (end_hold_q),
      .now_hold_q       (now_hold_q),
      .lead_hold_p_q    (lead_hold_p_q),
      .end_hold_p_q     (end_hold_p_q),
      .now_hold_p_q     (now_hold_p_q),
      .hold_express_q   (hold_express_q),
      .overhead_time_q  (overhead_time_q),
      .overhead_hold_q  (overhead_hold_q),
      .wire_late        (wire_late),
      .wire_end_q       (wire_end_q),
      .wire_late_p      (wire_late_p),
      .wire_port_end    (wire_port_end),
      .tas_entry_bounded(tas_entry_bounded),
      .tas_valid        (tas_valid),
      .tas_gates        (tas_gates),
      .tas_entry_end    (tas_entry_end),
      .tas_close        (tas_close),
      .tas_never        (tas_never),
      .tas_max_sdu      (tas_max_sdu),
      .tas_hold_close   (tas_hold_close),
      .tas_hold_never   (tas_hold_never),
      .tas_hold_first   (tas_hold_first),
      .tas_release_ok   (tas_release_ok),
      .tas_release_here (tas_release_here),
      .tas_release_end  (tas_release_end),
      .tas_release_gates(tas_release_gates),
      .tas_release_span (tas_release_span),
      .tas_release_never(tas_release_never),
      .status_q         (status_q),
      .chan_q           (chan_q),
      .use_p            (use_p),
      .use_p_q          (use_p_q),
      .hold_q           (hold_q),
      .credit_ok        (credit_ok),
      .head_q           (head_q),
      .oversize_q       (oversize_q),
      .close_q          (close_q),
      .duration_q       (duration_q),
      .gates_q          (gates_q),
      .never_q          (never_q),
      .entry_bounded_q  (entry_bounded_q),
      .walk_ok_q        (walk_ok_q),
      .hold_never_q     (hold_never_q),
      .release_ok_q     (release_ok_q),
      .release_here_q   (release_here_q),
      .release_never_q  (release_never_q),
      .release_hold_q   (release_hold_q),
      .release_span_q   (release_span_q),
      .release_floor_q  (release_floor_q),
      .plain_ok         (plain_ok),
      .relaxed          (relaxed),
      .winner           (winner),
      .winner_p         (winner_p),
      .any_ok           (any_ok),
      .any_ok_p         (any_ok_p)
  );

  // Commit and start windows
  gg_etime_t start_hold_q;
  logic relaxed_used;

  gg_txsel_commit u_commit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tx_txsel_ready          (tx_txsel_ready),
      .tx_txsel_started        (tx_txsel_started),
      .tx_txsel_dropped        (tx_txsel_dropped),
      .ready_p                 (ready_p),
      .started_p               (started_p),
      .dropped_p               (dropped_p),
      .active_q                (active_q),
      .chan_q                  (chan_q),
      .use_p_q                 (use_p_q),
      .winner                  (winner),
      .winner_p                (winner_p),
      .any_ok                  (any_ok),
      .any_ok_p                (any_ok_p),
      .window_q                (window_q),
      .window_p_q              (window_p_q),
      .walk_ok_q               (walk_ok_q),
      .quiet_express           (commit_quiet_express),
      .quiet_all               (commit_quiet_all),
      .quiet_cross             (commit_quiet_cross),
      .head_q                  (head_q),
      .oversize_q              (oversize_q),
      .never_q                 (never_q),
      .close_q                 (close_q),
      .duration_q              (duration_q),
      .hold_express_q          (hold_express_q),
      .plain_ok                (plain_ok),
      .relaxed                 (relaxed),
      .hold_never_q            (hold_never_q),
      .release_never_q         (release_never_q),
      .release_hold_q          (release_hold_q),
      .release_span_q          (release_span_q),
      .release_floor_q         (release_floor_q),
      .commit                  (commit),
      .commit_p                (commit_p),
      .class_p                 (class_p),
      .pending_q               (pending_q),
      .pending_class_q         (pending_class_q),
      .pending_p_q             (pending_p_q),
      .pending_class_p_q       (pending_class_p_q),
      .relaxed_used            (relaxed_used),
      .start_hold_q            (start_hold_q),
      .floor_on_q              (floor_on_q),
      .floor_time_q            (floor_time_q),
      .txsel_qm_deq_valid      (txsel_qm_deq_valid),
      .txsel_qm_deq            (txsel_qm_deq),
      .txsel_qm_deq_valid_p    (txsel_qm_deq_valid_p),
      .txsel_qm_deq_p          (txsel_qm_deq_p),
      .txsel_tx_start_valid    (txsel_tx_start_valid),
      .txsel_tx_start_drop     (txsel_tx_start_drop),
      .txsel_tx_start_time     (txsel_tx_start_time),
      .txsel_tx_start_bounded  (txsel_tx_start_bounded),
      .txsel_tx_start_latest   (txsel_tx_start_latest),
      .txsel_tx_start_valid_p  (txsel_tx_start_valid_p),
      .txsel_tx_start_drop_p   (txsel_tx_start_drop_p),
      .txsel_tx_start_time_p   (txsel_tx_start_time_p),
      .txsel_tx_start_bounded_p(txsel_tx_start_bounded_p),
      .txsel_tx_start_latest_p (txsel_tx_start_latest_p)
  );

  // The gate state and entry bound are kept here for the testbench's gate probe
  logic unused_source;
  assign unused_source = ^{PMAC_SRC, start_hold_q, add_frag_q, gates_q, entry_bounded_q};

endmodule
