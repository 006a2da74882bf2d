// Queue order proof harness for the gg_qm queue block
module formal_qm_queues
  import gg_pkg::*;
  import gg_qm_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int NUM_CELLS = 16
) (
    input logic                           clk,
    input logic                           enq_valid,
    input logic     [              1:0]   enq_port,
    input logic     [              2:0]   enq_queue,
    input logic     [              3:0]   elig_ahead,
    input logic     [              5:0]   enq_len,
    input logic     [              1:0]   now_step,
    input logic     [NUM_PORTS-1:0]       deq_valid,
    input logic     [NUM_PORTS-1:0][2:0]  deq_queue,
    input logic     [              3:0]   first,
    input logic     [              3:0]   second
);

  localparam int DEQ_BOUND = NUM_PORTS - 1;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Tracked copies, by their order of enqueue. The solver picks them once and
  // holds them.
  logic [3:0] first_held_q;
  logic [3:0] second_held_q;
  logic held_q;

  always_ff @(posedge clk) begin
    held_q        <= rst_n;
    first_held_q  <= first;
    second_held_q <= second;
  end

  // Eight queues of every port take copies: the queues of classes 0 and 7,
  // and the first, second and last shaped queue of each ATS class. The other
  // queues are copies of these in the RTL. Dequeues name the same eight, as
  // a dequeue of any other queue would find no head.
  function automatic gg_deq_t queue_deq(logic [2:0] queue);
    gg_deq_t named;
    named = '0;
    case (queue)
      3'd0: named.tclass = gg_class_t'(0);
      3'd1: named.tclass = gg_class_t'(NUM_CLASSES - 1);
      3'd2, 3'd3, 3'd4: named.tclass = gg_class_t'(ATS_CLASS_LO);
      default: named.tclass = gg_class_t'(ATS_CLASS_HI);
    endcase
    case (queue)
      3'd3, 3'd6: named.shaped_queue = SQ_W'(1);
      3'd4, 3'd7: named.shaped_queue = SQ_W'(SHAPED_QUEUES - 1);
      default: named.shaped_queue = '0;
    endcase
    return named;
  endfunction

  qm_qid_t enq_qid;
  gg_deq_t enq_named;
  gg_deq_t [NUM_PORTS-1:0] deq;

  assign enq_named = queue_deq(enq_queue);
  assign enq_qid = qm_qid(enq_named.tclass, enq_named.shaped_queue);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      deq[p] = queue_deq(deq_queue[p]);
    end
  end

  // Copy n takes entry n, as the entry free list hands out its never-used
  // entries in order after reset, and carries n as its cell index and an E a
  // little ahead of a narrow local time
  logic [7:0] now_q;
  logic [3:0] seq_q;
  logic enq_in;
  qm_rec_t enq_rec;

  assign enq_in = rst_n && enq_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      seq_q <= '0;
    end else begin
      now_q <= now_q + 8'(now_step);
      if (enq_in) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  always_comb begin
    enq_rec = '0;
    enq_rec.cell_index = CELL_W'(seq_q);
    enq_rec.elig = ETIME_W'(now_q) + ETIME_W'(elig_ahead);
    enq_rec.len = LEN_W'(enq_len);
  end

  gg_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head;
  logic [NUM_PORTS-1:0] deq_in;
  logic grant_any;
  logic grant_valid;
  gg_port_t grant_port;
  gg_class_t grant_class;
  gg_cell_t grant_cell;
  qm_entry_t grant_entry;

  assign deq_in = rst_n ? deq_valid : '0;

  gg_qm_queues #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .enq_valid         (enq_in),
      .enq_port          (gg_port_t'(enq_port)),
      .enq_qid           (enq_qid),
      .enq_entry         (ENTRY_W'(seq_q)),
      .enq_rec           (enq_rec),
      .txsel_qm_deq_valid(deq_in),
      .txsel_qm_deq      (deq),
      .qm_txsel_head     (head),
      .grant_any         (grant_any),
      .grant_valid       (grant_valid),
      .grant_port        (grant_port),
      .grant_class       (grant_class),
      .grant_cell        (grant_cell),
      .grant_entry       (grant_entry)
  );

  // Granted head record, for its E
  qm_rec_t grant_rec;

  assign grant_rec = dut.g_head.rec;

  // Dequeues of each port waiting for their grant, and the queue each named
  logic [NUM_PORTS-1:0] deq_open_q;
  logic [NUM_PORTS-1:0][1:0] deq_wait_q;
  qm_qid_t [NUM_PORTS-1:0] deq_qid_q;
  logic [NUM_PORTS-1:0] port_granted;

  // What the two tracked copies were given
  typedef struct packed {
    logic enqueued;
    logic [1:0] port;
    qm_qid_t qid;
    gg_etime_t elig;
  } tracked_t;

  tracked_t [1:0] tracked_q;
  logic [1:0] first_seen_q;
  logic [1:0] second_seen_q;
  gg_etime_t first_elig_q;

  logic grant_first;
  logic grant_second;
  logic [3:0] grant_seq;
  qm_qid_t grant_qid;
  tracked_t enq_tracked;

  assign grant_seq = grant_cell[3:0];
  assign grant_qid = deq_open_q[grant_port[1:0]] ? deq_qid_q[grant_port[1:0]] :
      qm_qid(deq[grant_port[1:0]].tclass, deq[grant_port[1:0]].shaped_queue);
  assign grant_first = grant_valid && grant_seq == first;
  assign grant_second = grant_valid && grant_seq == second;
  assign enq_tracked = '{enqueued: 1'b1, port: enq_port, qid: enq_qid, elig: enq_rec.elig};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= '0;
      first_seen_q <= '0;
      second_seen_q <= '0;
      first_elig_q <= '0;
    end else begin
      if (enq_in) begin
        if (seq_q == first) begin
          tracked_q[0] <= enq_tracked;
        end
        if (seq_q == second) begin
          tracked_q[1] <= enq_tracked;
        end
      end
      if (grant_first) begin
        first_seen_q <= first_seen_q + 2'd1;
        first_elig_q <= grant_rec.elig;
      end
      if (grant_second) begin
        second_seen_q <= second_seen_q + 2'd1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_granted[p] = grant_any && grant_port == PORT_W'(p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_open_q <= '0;
      deq_wait_q <= '0;
      deq_qid_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_granted[p]) begin
          deq_open_q[p] <= 1'b0;
          deq_wait_q[p] <= '0;
        end else if (deq_in[p]) begin
          deq_open_q[p] <= 1'b1;
          deq_wait_q[p] <= 2'd1;
          deq_qid_q[p]  <= qm_qid(deq[p].tclass, deq[p].shaped_queue);
        end else if (deq_open_q[p] && deq_wait_q[p] != '1) begin
          deq_wait_q[p] <= deq_wait_q[p] + 2'd1;
        end
      end
    end
  end

  // Environment
  logic [NUM_PORTS-1:0][2:0] deq_age_q;
  logic [NUM_PORTS-1:0] deq_legal;
  logic enq_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_age_q <= '1;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (deq_in[p]) begin
          deq_age_q[p] <= '0;
        end else if (deq_age_q[p] != '1) begin
          deq_age_q[p] <= deq_age_q[p] + 3'd1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      deq_legal[p] = !deq_in[p] || (head[p][deq[p].tclass].valid &&
          deq_age_q[p] >= 3'(QM_HEAD_LAT - 1) &&
          (deq[p].tclass != gg_class_t'(ATS_CLASS_LO) &&
          deq[p].tclass != gg_class_t'(ATS_CLASS_HI) ||
          deq[p].shaped_queue == head[p][deq[p].tclass].shaped_queue));
    end
  end

  // At most 15 copies, so every copy has its own number
  assign enq_legal = !enq_in || seq_q != '1;

  // Scenarios that the properties must see
  logic same_queue;
  logic shaped_queue;
  logic elig_in_order;
  logic scenario_second_shaped;
  logic scenario_second_fifo;
  logic scenario_enq_to_leaving;
  logic scenario_deq_waited;

  assign same_queue = tracked_q[0].enqueued && tracked_q[1].enqueued &&
      tracked_q[0].port == tracked_q[1].port && tracked_q[0].qid == tracked_q[1].qid;
  assign shaped_queue = tracked_q[0].qid >= qm_qid_t'(FIFO_QUEUES);
  assign elig_in_order = tracked_q[0].elig <= tracked_q[1].elig;
  assign scenario_second_shaped = grant_second && same_queue && shaped_queue && elig_in_order &&
      first_seen_q != '0;
  assign scenario_second_fifo = grant_second && same_queue && !shaped_queue &&
      first_seen_q != '0;
  assign scenario_enq_to_leaving = enq_in && dut.g_ok && dut.g_single &&
      dut.g_port == gg_port_t'(enq_port) && dut.g_qid == enq_qid;
  assign scenario_deq_waited = |(port_granted & deq_open_q);

  // Properties
  logic p_fifo_once;
  logic p_fifo_order;
  logic p_fifo_queue;
  logic p_fifo_elig_order;
  logic [NUM_PORTS-1:0] p_fifo_grant_bound;

  assign p_fifo_once = (!grant_first || first_seen_q == '0) &&
      (!grant_second || second_seen_q == '0);
  assign p_fifo_order = !(grant_second && same_queue) || first_seen_q != '0;
  // A tracked copy may be any copy, so checking the two covers every grant
  logic [1:0] tracked_granted;
  logic [1:0] grant_matches;

  assign tracked_granted = {grant_second, grant_first};

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      grant_matches[k] = tracked_q[k].enqueued && grant_port == PORT_W'(tracked_q[k].port) &&
          grant_qid == tracked_q[k].qid && grant_rec.elig == tracked_q[k].elig;
    end
  end

  assign p_fifo_queue = (tracked_granted & ~grant_matches) == '0;
  assign p_fifo_elig_order = !(grant_second && same_queue && shaped_queue && elig_in_order) ||
      grant_rec.elig >= first_elig_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      p_fifo_grant_bound[p] = !deq_open_q[p] || port_granted[p] ||
          deq_wait_q[p] < 2'(DEQ_BOUND);
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assume (first < second);
      assume (!held_q || (first == first_held_q && second == second_held_q));
      assume (enq_legal);
      assume (&deq_legal);
      assert (p_fifo_once);
      assert (p_fifo_order);
      assert (p_fifo_queue);
      assert (p_fifo_elig_order);
      assert (&p_fifo_grant_bound);
      c_second_shaped: cover (scenario_second_shaped);
      c_second_fifo: cover (scenario_second_fifo);
      c_enq_to_leaving: cover (scenario_enq_to_leaving);
      c_deq_waited: cover (scenario_deq_waited);
    end
  end
`else
  a_env: assert property (@(posedge clk) disable iff (!rst_n)
    first < second && enq_legal && &deq_legal);
  a_fifo_once: assert property (@(posedge clk) disable iff (!rst_n) p_fifo_once);
  a_fifo_order: assert property (@(posedge clk) disable iff (!rst_n)
    grant_second && same_queue |-> first_seen_q != '0);
  a_fifo_queue: assert property (@(posedge clk) disable iff (!rst_n)
    (grant_first |-> grant_matches[0]) and (grant_second |-> grant_matches[1]));
  a_fifo_elig_order: assert property (@(posedge clk) disable iff (!rst_n)
    grant_second && same_queue && shaped_queue && elig_in_order |->
    grant_rec.elig >= first_elig_q);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bound
    a_fifo_grant_bound: assert property (@(posedge clk) disable iff (!rst_n)
      deq_in[p] |-> ##[0:DEQ_BOUND] port_granted[p]);
  end

  // Cover hits, reported at the end of the run
  int unsigned c_second_shaped_hits = 0;
  int unsigned c_second_fifo_hits = 0;
  int unsigned c_enq_to_leaving_hits = 0;
  int unsigned c_deq_waited_hits = 0;

  c_second_shaped_sva: cover property (@(posedge clk) disable iff (!rst_n)
    scenario_second_shaped)
    c_second_shaped_hits++;
  c_second_fifo_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_second_fifo)
    c_second_fifo_hits++;
  c_enq_to_leaving_sva: cover property (@(posedge clk) disable iff (!rst_n)
    scenario_enq_to_leaving)
    c_enq_to_leaving_hits++;
  c_deq_waited_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_deq_waited)
    c_deq_waited_hits++;

  function automatic void report_covers();
    $display("%-24s %0d", "c_second_shaped", c_second_shaped_hits);
    $display("%-24s %0d", "c_second_fifo", c_second_fifo_hits);
    $display("%-24s %0d", "c_enq_to_leaving", c_enq_to_leaving_hits);
    $display("%-24s %0d", "c_deq_waited", c_deq_waited_hits);
  endfunction
`endif

endmodule
