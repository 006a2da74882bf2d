// Cell buffer checker: handshakes, op spacing and cell conservation
module gg_bm_chk
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_SRC = NUM_PORTS,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0,
    parameter int NUM_CELLS = 4096,
    parameter bit EN_CUT = 1'b0,
    parameter int WALKER_WAIT = 6,
    localparam int CIDX_W = $clog2(NUM_CELLS),
    localparam int PIDX_W = $clog2(NUM_PORTS),
    localparam int SIDX_W = $clog2(NUM_SRC),
    localparam int CNT_W = CELL_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done_q,

    input logic [NUM_SRC-1:0] rx_bm_alloc_req,
    input logic [NUM_SRC-1:0] bm_rx_alloc_gnt,
    input logic [NUM_SRC-1:0] rx_bm_wr_req,
    input logic [NUM_SRC-1:0] bm_rx_wr_gnt,
    input logic [NUM_SRC-1:0] tx_bm_rd_req,
    input logic [NUM_SRC-1:0] bm_tx_rd_gnt,
    input logic [NUM_SRC-1:0] urgent_req,
    input logic [NUM_SRC-1:0] urgent_write_req,
    input logic sel_write,
    input logic sel_read,
    input logic [CIDX_W-1:0] write_cell,
    input logic [CIDX_W-1:0] read_cell,
    input logic [NUM_BANKS-1:0] word_valid_q,
    input logic [NUM_BANKS-1:0][SIDX_W-1:0] word_source_q,
    input logic qm_bm_disc_valid,
    input logic [CELL_CNT_W-1:0] disc_cells,
    input logic bm_qm_disc_ready,
    input logic sel_disc,
    input logic walker_req,

    input logic alloc_ok,
    input logic [SIDX_W-1:0] alloc_source,
    input logic [NUM_PORTS-1:0] alloc_port_gnt,
    input logic [NUM_PORTS-1:0] free_onehot_s3,
    input logic [CIDX_W-1:0] ready_cell,
    input logic free_s3,
    input logic [CIDX_W-1:0] free_cell_s3,
    input logic [PIDX_W-1:0] free_port_s3,
    input logic count_op_s3,
    input logic [COPY_W-1:0] count_old_s3,
    input logic [COPY_W-1:0] copies_s3,
    input logic fetch,
    input logic [CIDX_W:0] list_count_q,
    input logic ready_empty,
    input logic ready_full,
    input logic fresh_push,
    input logic fetch_pending_q,
    input logic [CNT_W-1:0] free_count_q,
    input logic [NUM_PORTS-1:0][CNT_W-1:0] used_q,
    input logic [NUM_PORTS-1:0][CELL_W-1:0] reserve_q,
    input logic [CNT_W+PORT_W-1:0] unused_q,
    input logic [NUM_PORTS-1:0][CNT_W:0] limit_q,
    input logic [NUM_PORTS-1:0][3:0] shift_q
);

  // Checks start one cycle after reset so that no reset net is sampled synchronously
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

  // Shadow of the allocated cells
  logic held_q[NUM_CELLS];
  logic [CNT_W-1:0] held_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        held_q[c] <= 1'b0;
      end
      held_count_q <= '0;
    end else begin
      if (alloc_ok) begin
        held_q[ready_cell] <= 1'b1;
      end
      if (free_s3) begin
        held_q[free_cell_s3] <= 1'b0;
      end
      held_count_q <= held_count_q + CNT_W'(alloc_ok) - CNT_W'(free_s3);
    end
  end

  function automatic logic [CNT_W+PORT_W-1:0] used_sum(logic [NUM_PORTS-1:0][CNT_W-1:0] used);
    used_sum = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      used_sum = used_sum + (CNT_W + PORT_W)'(used[p]);
    end
  endfunction

  function automatic logic [CNT_W+PORT_W-1:0] unused_sum(logic [NUM_PORTS-1:0][CNT_W-1:0] used,
                                                         logic [NUM_PORTS-1:0][CELL_W-1:0] reserve);
    unused_sum = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (CNT_W'(reserve[p]) > used[p]) begin
        unused_sum = unused_sum + (CNT_W + PORT_W)'(CNT_W'(reserve[p]) - used[p]);
      end
    end
  endfunction

  // Handshakes
  a_alloc_gnt_req :
  assert property (@(posedge clk) disable iff (!checking) (bm_rx_alloc_gnt & ~rx_bm_alloc_req) == '0);
  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(bm_rx_alloc_gnt));
  a_wr_gnt_req :
  assert property (@(posedge clk) disable iff (!checking) (bm_rx_wr_gnt & ~rx_bm_wr_req) == '0);
  a_rd_gnt_req :
  assert property (@(posedge clk) disable iff (!checking) (bm_tx_rd_gnt & ~tx_bm_rd_req) == '0);
  a_one_op :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {bm_rx_wr_gnt, bm_tx_rd_gnt, sel_disc}
  ));
  a_no_gnt_in_init :
  assert property (@(posedge clk) disable iff (!checking)
      !init_done_q |-> (bm_rx_wr_gnt == '0 && bm_tx_rd_gnt == '0 &&
      !bm_qm_disc_ready));

  // Cell conservation
  a_no_double_alloc :
  assert property (@(posedge clk) disable iff (!checking) alloc_ok |-> !held_q[ready_cell]);
  a_free_held :
  assert property (@(posedge clk) disable iff (!checking) free_s3 |-> held_q[free_cell_s3]);
  a_alloc_free_differ :
  assert property (@(posedge clk) disable iff (!checking)
      alloc_ok && free_s3 |-> ready_cell != free_cell_s3);
  a_count_below_copies :
  assert property (@(posedge clk) disable iff (!checking) count_op_s3 |-> count_old_s3 < copies_s3);
  a_count_on_held :
  assert property (@(posedge clk) disable iff (!checking) count_op_s3 |-> held_q[free_cell_s3]);
  a_list_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) fetch |-> list_count_q != '0);
  a_list_no_overflow :
  assert property (@(posedge clk) disable iff (!checking) list_count_q <= (CIDX_W + 1)'(NUM_CELLS));
  a_ready_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
      (fresh_push || fetch_pending_q) |-> !ready_full);
  a_ready_one_push :
  assert property (@(posedge clk) disable iff (!checking) !(fresh_push && fetch_pending_q));
  a_ready_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) alloc_ok |-> !ready_empty);
  a_conservation :
  assert property (@(posedge clk) disable iff (!checking)
      free_count_q + held_count_q == CNT_W'(NUM_CELLS));
  a_port_counts :
  assert property (@(posedge clk) disable iff (!checking) used_sum(
      used_q
  ) == (CNT_W + PORT_W)'(held_count_q));
  a_unused_reserve :
  assert property (@(posedge clk) disable iff (!checking) unused_q == unused_sum(
      used_q, reserve_q
  ));
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_limit
    logic [CNT_W+PORT_W-1:0] shared;
    assign shared = ((CNT_W + PORT_W)'(free_count_q) > unused_q) ?
        (CNT_W + PORT_W)'(free_count_q) - unused_q : '0;

    a_share_limit :
    assert property (@(posedge clk) disable iff (!checking)
        active_q |=> limit_q[p] == (CNT_W + 1)'($past(
        (CNT_W + PORT_W)'(reserve_q[p]) + (shared >> shift_q[p])
    )));
  end

  // Decoded selects agree with the port indices
  function automatic int port_of(int source);
    return (source < NUM_PORTS) ? source : gg_pmac_port(PMAC_PORTS, source - NUM_PORTS);
  endfunction

  a_alloc_source :
  assert property (@(posedge clk) disable iff (!checking)
      alloc_ok |-> bm_rx_alloc_gnt == NUM_SRC'(1) << alloc_source);
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_source
    // Both interfaces of a preemption port count against that port
    a_alloc_port :
    assert property (@(posedge clk) disable iff (!checking)
        bm_rx_alloc_gnt[s] |-> alloc_port_gnt == NUM_PORTS'(1) << port_of(
        s
    ));
  end
  a_free_onehot :
  assert property (@(posedge clk) disable iff (!checking)
      free_s3 |-> free_onehot_s3 == NUM_PORTS'(1) << free_port_s3);
  a_free_port_used :
  assert property (@(posedge clk) disable iff (!checking) free_s3 |-> used_q[free_port_s3] != '0);

  // Walker time
  localparam int WALKER_TIME_W = CELL_CNT_W + $clog2(WALKER_WAIT + 3);

  logic walker_busy_q;
  logic [WALKER_TIME_W-1:0] walker_elapsed_q;
  logic [WALKER_TIME_W-1:0] walker_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_busy_q <= 1'b0;
      walker_elapsed_q <= '0;
      walker_limit_q <= '0;
    end else if (qm_bm_disc_valid && bm_qm_disc_ready && disc_cells != '0) begin
      walker_busy_q <= 1'b1;
      walker_elapsed_q <= WALKER_TIME_W'(1);
      walker_limit_q <= WALKER_TIME_W'(WALKER_WAIT + 2) * WALKER_TIME_W'(disc_cells);
    end else if (bm_qm_disc_ready) begin
      walker_busy_q <= 1'b0;
    end else if (walker_busy_q) begin
      walker_elapsed_q <= walker_elapsed_q + 1'b1;
    end
  end

  // A request of n cells is done within (WALKER_WAIT + 2) x n cycles of its acceptance
  a_walker_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      walker_busy_q && !bm_qm_disc_ready |-> walker_elapsed_q < walker_limit_q);

  // The urgent read bound takes the due walker as one slot in WALKER_WAIT + 2, which holds
  // only while the walker never asks in the cycle after its grant
  logic sel_disc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_disc_q <= 1'b0;
    end else begin
      sel_disc_q <= sel_disc;
    end
  end

  a_walker_pause :
  assert property (@(posedge clk) disable iff (!checking) sel_disc_q |-> !walker_req);

  // Bounded class wait
  // The wait counts the cycles in which an urgent continuing read, or an urgent write of a
  // network port, is eligible and not granted. It restarts whenever the request drops out of
  // the class.
  localparam int URGENT_BOUND = gg_urgent_read_bound(gg_bounded_sources(NUM_PORTS, NUM_SRC, EN_CUT));
  localparam int URGENT_WAIT_W = $clog2(URGENT_BOUND + 2);

  logic [NUM_SRC-1:0][URGENT_WAIT_W-1:0] urgent_wait_q;
  logic [NUM_SRC-1:0][URGENT_WAIT_W-1:0] urgent_write_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_wait_q <= '0;
      urgent_write_wait_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!urgent_req[s] || bm_tx_rd_gnt[s]) begin
          urgent_wait_q[s] <= '0;
        end else if (urgent_wait_q[s] != URGENT_WAIT_W'(URGENT_BOUND + 1)) begin
          urgent_wait_q[s] <= urgent_wait_q[s] + 1'b1;
        end
        if (!urgent_write_req[s] || bm_rx_wr_gnt[s]) begin
          urgent_write_wait_q[s] <= '0;
        end else if (urgent_write_wait_q[s] != URGENT_WAIT_W'(URGENT_BOUND + 1)) begin
          urgent_write_wait_q[s] <= urgent_write_wait_q[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_urgent
    a_urgent_bound :
    assert property (@(posedge clk) disable iff (!checking)
        urgent_req[s] |-> urgent_wait_q[s] <= URGENT_WAIT_W'(URGENT_BOUND));
    a_urgent_write_bound :
    assert property (@(posedge clk) disable iff (!checking)
        urgent_write_req[s] |-> urgent_write_wait_q[s] <= URGENT_WAIT_W'(URGENT_BOUND));
  end

  // Written cells
  // A cell is marked written at the grant of its write op and unmarked when it is freed, so a
  // read op granted on an unmarked cell has overtaken its write.
  logic written_q[NUM_CELLS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        written_q[c] <= 1'b0;
      end
    end else begin
      if (free_s3) begin
        written_q[free_cell_s3] <= 1'b0;
      end
      if (sel_write) begin
        written_q[write_cell] <= 1'b1;
      end
    end
  end

  a_write_held :
  assert property (@(posedge clk) disable iff (!checking) sel_write |-> held_q[write_cell]);
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!checking) sel_read |-> written_q[read_cell]);

  // Op spacing keeps every reader at one word per cycle
  for (genvar j = 0; j < NUM_BANKS; j++) begin : g_word_j
    for (genvar k = j + 1; k < NUM_BANKS; k++) begin : g_word_k
      a_one_word_per_port :
      assert property (@(posedge clk) disable iff (!checking)
          !(word_valid_q[j] && word_valid_q[k] && word_source_q[j] == word_source_q[k]));
    end
  end

endmodule

bind gg_bm gg_bm_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_SRC    (NUM_SRC),
    .PMAC_PORTS (PMAC_PORTS),
    .NUM_CELLS  (NUM_CELLS),
    .EN_CUT     (EN_CUT),
    .WALKER_WAIT(WALKER_WAIT)
) u_gg_bm_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done_q     (init_done_q),
    .rx_bm_alloc_req (rx_bm_alloc_req),
    .bm_rx_alloc_gnt (bm_rx_alloc_gnt),
    .rx_bm_wr_req    (rx_bm_wr_req),
    .bm_rx_wr_gnt    (bm_rx_wr_gnt),
    .tx_bm_rd_req    (tx_bm_rd_req),
    .bm_tx_rd_gnt    (bm_tx_rd_gnt),
    .urgent_req      (u_sched.urgent_req),
    .urgent_write_req(u_sched.urgent_write_req),
    .sel_write       (sel_write),
    .sel_read        (sel_read),
    .write_cell      (CIDX_W'(write_sel.cell_index)),
    .read_cell       (CIDX_W'(read_sel.cell_index)),
    .walker_req      (walker_req),
    .word_valid_q    (word_valid_q),
    .word_source_q   (word_source_q),
    .qm_bm_disc_valid(qm_bm_disc_valid),
    .disc_cells      (qm_bm_disc.cell_cnt),
    .bm_qm_disc_ready(bm_qm_disc_ready),
    .sel_disc        (sel_disc),
    .alloc_ok        (alloc_ok),
    .alloc_source    (u_admit.alloc_source),
    .alloc_port_gnt  (u_admit.alloc_gnt),
    .free_onehot_s3  (free_onehot_s3),
    .ready_cell      (ready_cell),
    .free_s3         (free_s3),
    .free_cell_s3    (free_cell_s3),
    .free_port_s3    (free_port_s3),
    .count_op_s3     (count_op_s3),
    .count_old_s3    (count_old_s3),
    .copies_s3       (copies_s3),
    .fetch           (fetch),
    .list_count_q    (list_count_q),
    .ready_empty     (ready_empty),
    .ready_full      (ready_full),
    .fresh_push      (fresh_push),
    .fetch_pending_q (fetch_pending_q),
    .free_count_q    (u_admit.free_count_q),
    .used_q          (u_admit.used_q),
    .reserve_q       (u_admit.reserve_q),
    .unused_q        (u_admit.unused_q),
    .limit_q         (u_admit.limit_q),
    .shift_q         (u_admit.shift_q)
);
