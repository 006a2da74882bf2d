// Queue manager assertions, bound into gg_qm
module gg_qm_chk
  import gg_pkg::*;
  import gg_qm_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_CELLS = 4096,
    parameter int NUM_SRC = NUM_PORTS,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0
) (
    input logic clk,
    input logic rst_n,

    input logic inq_push,
    input logic inq_full,

    input logic     qm_bm_disc_valid,
    input logic     bm_qm_disc_ready,
    input gg_disc_t qm_bm_disc,
    input logic     disc_extra,

    input logic                 s1_fire,
    input logic                 s1_to_disc,
    input logic                 qm_csr_in_evt_valid,
    input logic                 s1_to_queues,
    input logic [NUM_PORTS-1:0] s1_admitted,
    input logic [   COPY_W-1:0] s1_copies,
    input logic [NUM_PORTS-1:0] r_remaining_q,
    input logic [NUM_PORTS-1:0] r_pick_q,
    input logic                 r_enq,
    input logic                 alloc_avail,

    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_FULL_W-1:0] port_cells,
    input logic [NUM_PORTS-1:0][ENTRY_W:0] port_entries,
    input logic [ENTRY_W:0] used_entries,
    input logic [ENTRY_W:0] free_entries,

    input logic        [NUM_SRC-1:0] tx_qm_release_valid,
    input gg_release_t [NUM_SRC-1:0] tx_qm_release,

    input logic      [NUM_SRC-1:0] txsel_qm_deq_valid,
    // The classes are checked only on preemption ports
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_deq_t   [NUM_SRC-1:0] txsel_qm_deq,
    input logic      [NUM_SRC-1:0] deq_pending,
    input gg_class_t [NUM_SRC-1:0] deq_pending_class,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_SRC-1:0] deq_requests,
    input logic      [NUM_SRC-1:0] grant_sources,
    input logic                    grant_any,
    input logic                    grant_valid,
    input logic      [NUM_SRC-1:0] qm_tx_copy_valid,
    // Only the head cell and pending flag of a copy are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_copy_t                qm_tx_copy,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cut-through, of whose records only the checked fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input qm_frame_t                         s1_frame,
    input qm_cut_t                           cut_state,
    input gg_cut_end_t                       qm_tx_cut_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              s1_cut_start,
    input logic                              s1_cut_end,
    input logic                              cut_active,
    input logic                              return_valid,
    input logic        [      NUM_PORTS-1:0] return_ports,
    input gg_class_t   [      NUM_PORTS-1:0] return_class,
    input logic        [CELL_CNT_FULL_W-1:0] return_cells,
    input logic                              s2_end,
    input logic                              qm_tx_cut_end_valid,
    input logic        [      NUM_PORTS-1:0] admit_commit,
    input gg_class_t   [      NUM_PORTS-1:0] admit_class,
    input logic        [     CELL_CNT_W-1:0] admit_cells
);

  localparam int POOL = 2 * NUM_CELLS;

  // Nothing is defined before the first reset, so we start this flag low
  // with an initial value to keep the checks off until then
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;

  logic [ ENTRY_W:0] port_entry_sum;
  logic [COPY_W-1:0] copies_q;
  logic [COPY_W-1:0] queued_q;

  always_comb begin
    port_entry_sum = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_entry_sum = port_entry_sum + port_entries[p];
    end
  end

  // Copies queued for the frame in the replicator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copies_q <= '0;
      queued_q <= '0;
    end else if (s1_fire && s1_to_queues) begin
      copies_q <= s1_copies;
      queued_q <= '0;
    end else if (r_enq) begin
      queued_q <= queued_q + 1'b1;
    end
  end

  // Counter events
  a_in_evt_spacing :
  assert property (@(posedge clk) disable iff (!checking)
      qm_csr_in_evt_valid |=> !qm_csr_in_evt_valid);

  // Input queue
  a_inq_no_overflow :
  assert property (@(posedge clk) disable iff (!checking) inq_push |-> !inq_full);

  // Discard handshake
  a_disc_hold :
  assert property (@(posedge clk) disable iff (!checking)
      qm_bm_disc_valid && !bm_qm_disc_ready |=> qm_bm_disc_valid && $stable(
      qm_bm_disc
  ));

  a_disc_has_cells :
  assert property (@(posedge clk) disable iff (!checking)
      qm_bm_disc_valid |-> qm_bm_disc.cell_cnt != '0 &&
      (disc_extra ? qm_bm_disc.cell_cnt == CELL_CNT_W'(1) && qm_bm_disc.copies > COPY_W'(1) :
      qm_bm_disc.copies == COPY_W'(1)));

  // The extra reference is loaded in a cycle that no frame discard can use
  a_disc_one_source :
  assert property (@(posedge clk) disable iff (!checking) !(s2_end && s1_fire && s1_to_disc));

  // Entry pool conservation
  a_entry_conservation :
  assert property (@(posedge clk) disable iff (!checking)
      used_entries == (ENTRY_W + 1)'(POOL) - free_entries +
      (ENTRY_W + 1)'($countones(
      r_remaining_q
  )));

  a_entry_port_sum :
  assert property (@(posedge clk) disable iff (!checking) port_entry_sum == used_entries);

  // Registered pick is the lowest remaining port
  a_pick_lowest :
  assert property (@(posedge clk) disable iff (!checking)
      r_pick_q == (r_remaining_q & (~r_remaining_q + 1'b1)));

  // Admitted copies always find a free entry
  a_entry_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) free_entries >= (ENTRY_W + 1)'($countones(
      r_remaining_q
  )));

  a_alloc_when_needed :
  assert property (@(posedge clk) disable iff (!checking)
      r_remaining_q != '0 && free_entries >= (ENTRY_W + 1)'(NUM_PORTS) |-> ##[0:4] alloc_avail);

  // Copy count equals copies queued
  a_copies_match_mask :
  assert property (@(posedge clk) disable iff (!checking)
      s1_fire && s1_to_queues |-> s1_copies == COPY_W'($countones(
      s1_admitted
  )));

  a_copies_queued :
  assert property (@(posedge clk) disable iff (!checking) r_enq && $countones(
      r_remaining_q
  ) == 1 |-> queued_q + 1'b1 == copies_q);

  // Cells released in this cycle by both channels of each port
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_FULL_W:0] released;

  always_comb begin
    released = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      int port;
      port = qm_source_port(NUM_PORTS, PMAC_PORTS, s);
      if (tx_qm_release_valid[s]) begin
        released[port][tx_qm_release[s].tclass] += (CELL_CNT_FULL_W + 1)'(tx_qm_release[s].cell_cnt);
      end
    end
  end

  // Cell counts never fall below zero, with the returns of cut-through
  // frames, which are negative when a frame took more than its bound
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      int next_cells;

      always_comb begin
        next_cells = int'(port_cells[p][c]) - int'(released[p][c]);
        if (admit_commit[p] && admit_class[p] == gg_class_t'(c)) begin
          next_cells += int'(admit_cells);
        end
        if (return_valid && return_ports[p] && return_class[p] == gg_class_t'(c)) begin
          next_cells -= int'($signed(return_cells));
        end
      end

      a_release_covered :
      assert property (@(posedge clk) disable iff (!checking)
          (CELL_CNT_FULL_W + 1)'(port_cells[p][c]) >= released[p][c]);

      a_cells_no_underflow :
      assert property (@(posedge clk) disable iff (!checking) next_cells >= 0);
    end
  end

  // Dequeues name a queued head and come one at a time per source
  a_deq_after_update :
  assert property (@(posedge clk) disable iff (!checking) (txsel_qm_deq_valid & deq_pending) == '0);

  a_deq_of_head :
  assert property (@(posedge clk) disable iff (!checking) grant_any |-> grant_valid);

  // The granted queue is picked by OR over the sources, so one source at most
  a_grant_one_source :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      grant_sources
  ) && grant_any == (grant_sources != '0));

  // Every source is served within NUM_SRC - 1 cycles of its dequeue
  logic [NUM_SRC-1:0][$clog2(NUM_SRC+1):0] wait_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_age_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!deq_requests[s] || grant_sources[s]) begin
          wait_age_q[s] <= '0;
        end else begin
          wait_age_q[s] <= wait_age_q[s] + 1'b1;
        end
      end
    end
  end

  // Each dequeue gets exactly one copy, to its own source. The source
  // dequeues again only once its heads are up to date, two cycles after the copy.
  logic [NUM_SRC-1:0] copy_owed_q;
  logic [NUM_SRC-1:0] copy_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_owed_q <= '0;
      copy_seen_q <= '0;
    end else begin
      copy_owed_q <= (copy_owed_q & ~qm_tx_copy_valid) | txsel_qm_deq_valid;
      copy_seen_q <= qm_tx_copy_valid;
    end
  end

  a_copy_after_deq :
  assert property (@(posedge clk) disable iff (!checking) (qm_tx_copy_valid & ~copy_owed_q) == '0);

  a_one_deq_in_flight :
  assert property (@(posedge clk) disable iff (!checking)
      (txsel_qm_deq_valid & (copy_owed_q | copy_seen_q)) == '0);

  a_one_copy :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(qm_tx_copy_valid));

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_source
    a_grant_bound :
    assert property (@(posedge clk) disable iff (!checking)
        deq_requests[s] |-> wait_age_q[s] < ($clog2(
        NUM_SRC + 1
    ) + 1)'(NUM_SRC));
  end

  // The two channels of a preemption port: express first in a tie, and never
  // both on one class while the class loads
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_channels
    localparam int PMAC_SRC = qm_pmac_source(NUM_PORTS, NUM_SRC, PMAC_PORTS, p);

    if (PMAC_SRC >= 0) begin : g_pmac
      a_express_first :
      assert property (@(posedge clk) disable iff (!checking)
          grant_sources[PMAC_SRC] |-> !deq_requests[p]);

      a_pmac_class_free :
      assert property (@(posedge clk) disable iff (!checking)
          txsel_qm_deq_valid[PMAC_SRC] |->
          !(deq_pending[p] && deq_pending_class[p] == txsel_qm_deq[PMAC_SRC].tclass) &&
          !(txsel_qm_deq_valid[p] && txsel_qm_deq[p].tclass == txsel_qm_deq[PMAC_SRC].tclass));

      a_express_class_free :
      assert property (@(posedge clk) disable iff (!checking)
          txsel_qm_deq_valid[p] |->
          !(deq_pending[PMAC_SRC] && deq_pending_class[PMAC_SRC] == txsel_qm_deq[p].tclass));

      c_tie :
      cover property (@(posedge clk) txsel_qm_deq_valid[p] && txsel_qm_deq_valid[PMAC_SRC]);
    end
  end

  // Cut-through state of each receive interface. A header item with an
  // admitted copy starts a frame only on an idle interface, and the EOF record
  // that ends it is the announced one with the same head cell.
  logic extra_taken;

  assign extra_taken = qm_bm_disc_valid && bm_qm_disc_ready && disc_extra;

  a_cut_start_idle :
  assert property (@(posedge clk) disable iff (!checking)
      s1_fire && s1_cut_start && s1_to_queues |-> !cut_active && !s1_frame.pmac &&
      int'(s1_frame.in_port) < NUM_PORTS - 1);

  a_cut_end_matches :
  assert property (@(posedge clk) disable iff (!checking)
      s1_fire && s1_cut_end |-> s1_frame.announced &&
      s1_frame.head_cell == cut_state.head_cell);

  // The real cell count never passes the bound taken at the header item
  a_cut_end_within_bound :
  assert property (@(posedge clk) disable iff (!checking)
      s1_fire && s1_cut_end |-> s1_frame.cell_cnt <= cut_state.cells);

  a_cut_eof_announced :
  assert property (@(posedge clk) disable iff (!checking)
      s1_fire && !s1_frame.header && !s1_frame.pmac && cut_active |-> s1_cut_end);

  a_cut_state_consistent :
  assert property (@(posedge clk) disable iff (!checking)
      s1_fire && s1_cut_end |-> cut_state.admitted != '0 &&
      (cut_state.admitted & cut_state.refused) == '0 &&
      cut_state.copies == COPY_W'($countones(
      cut_state.admitted
  )) && (32'(cut_state.admitted) >> NUM_PORTS) == '0);

  // One extra reference per cut-through frame, kept by head cell and dropped
  // exactly once. The interface can start its next frame while the discard
  // still waits for the walker.
  localparam int CELL_IDX_W = $clog2(NUM_CELLS);

  logic [NUM_CELLS-1:0] owed_q;
  logic [CELL_IDX_W-1:0] start_index;
  logic [CELL_IDX_W-1:0] taken_index;
  logic cut_started;

  assign cut_started = s1_fire && s1_cut_start && s1_to_queues;
  assign start_index = s1_frame.head_cell[CELL_IDX_W-1:0];
  assign taken_index = qm_bm_disc.head_cell[CELL_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (extra_taken) begin
        owed_q[taken_index] <= 1'b0;
      end
      if (cut_started) begin
        owed_q[start_index] <= 1'b1;
      end
    end
  end

  a_extra_ref_once :
  assert property (@(posedge clk) disable iff (!checking) extra_taken |-> owed_q[taken_index]);

  a_extra_ref_new :
  assert property (@(posedge clk) disable iff (!checking)
      cut_started |-> !owed_q[start_index] || (extra_taken && taken_index == start_index));

  // A pending copy is never handed on from the cycle of its end broadcast
  // on. Reads in flight are patched, and the window covers them.
  logic [2:0] end_seen_q;
  gg_cell_t [2:0] end_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_seen_q <= '0;
      end_cell_q <= '0;
    end else begin
      end_seen_q <= {end_seen_q[1:0], qm_tx_cut_end_valid};
      end_cell_q <= {end_cell_q[1:0], qm_tx_cut_end.head_cell};
    end
  end

  logic copy_after_end;

  always_comb begin
    copy_after_end = qm_tx_cut_end_valid && qm_tx_cut_end.head_cell == qm_tx_copy.head_cell;
    for (int k = 0; k < 3; k++) begin
      copy_after_end = copy_after_end || (end_seen_q[k] && end_cell_q[k] == qm_tx_copy.head_cell);
    end
  end

  a_copy_done_after_end :
  assert property (@(posedge clk) disable iff (!checking)
      qm_tx_copy_valid != '0 && qm_tx_copy.desc.pending |-> !copy_after_end);

  c_cut_end :
  cover property (@(posedge clk) s1_fire && s1_cut_end);

  c_cut_copy_patched :
  cover property (@(posedge clk) qm_tx_copy_valid != '0 && qm_tx_copy.desc.cut && copy_after_end);

endmodule

bind gg_qm gg_qm_chk #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_CELLS (NUM_CELLS),
    .NUM_SRC   (NUM_SRC),
    .PMAC_PORTS(PMAC_PORTS)
) u_qm_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .inq_push           (inq_push),
    .inq_full           (inq_full),
    .qm_bm_disc_valid   (qm_bm_disc_valid),
    .bm_qm_disc_ready   (bm_qm_disc_ready),
    .qm_bm_disc         (qm_bm_disc),
    .disc_extra         (disc_extra_q),
    .s1_fire            (s1_fire),
    .s1_to_disc         (s1_to_disc),
    .qm_csr_in_evt_valid(qm_csr_in_evt_valid),
    .s1_to_queues       (s1_to_queues),
    .s1_admitted        (s1_admitted),
    .s1_copies          (s1_copies),
    .r_remaining_q      (r_remaining_q),
    .r_pick_q           (r_pick_q),
    .r_enq              (r_enq),
    .alloc_avail        (alloc_avail),
    .port_cells         (port_cells),
    .port_entries       (port_entries),
    .used_entries       (used_entries),
    .free_entries       (free_entries),
    .tx_qm_release_valid(tx_qm_release_valid),
    .tx_qm_release      (tx_qm_release),
    .txsel_qm_deq_valid (txsel_qm_deq_valid),
    .txsel_qm_deq       (txsel_qm_deq),
    .deq_pending        (u_queues.pend_q),
    .deq_pending_class  (u_queues.pend_class_q),
    .deq_requests       (u_queues.req),
    .grant_sources      (u_queues.gnt),
    .grant_any          (grant_any),
    .grant_valid        (grant_valid),
    .qm_tx_copy_valid   (qm_tx_copy_valid),
    .qm_tx_copy         (copy_q),
    .s1_frame           (s1_frame_q),
    .s1_cut_start       (s1_cut_start),
    .s1_cut_end         (s1_cut_end),
    .cut_active         (cut_active),
    .cut_state          (cut_state),
    .return_valid       (cut_return_valid),
    .return_ports       (cut_state.admitted[NUM_PORTS-1:0]),
    .return_class       (cut_state.tclass[NUM_PORTS-1:0]),
    .return_cells       (cut_return_cells),
    .s2_end             (s2_desc_valid_q && s2_end_q),
    .qm_tx_cut_end_valid(qm_tx_cut_end_valid),
    .qm_tx_cut_end      (qm_tx_cut_end),
    .admit_commit       (s1_fire ? s1_admitted : '0),
    .admit_class        (s1_class_q),
    .admit_cells        (s1_cells_q)
);
