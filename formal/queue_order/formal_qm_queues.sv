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
    input gg_etime_t                      elig_base,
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
  gg_etime_t elig_base_held_q;
  logic held_q;

  always_ff @(posedge clk) begin
    held_q           <= rst_n;
    first_held_q     <= first;
    second_held_q    <= second;
    elig_base_held_q <= elig_base;
  end

  // Extended E compared modulo 2^48, as an epoch wrap takes E past zero
  function automatic logic elig_after(gg_etime_t a, gg_etime_t b);
    gg_etime_t diff;
    diff = a - b;
    return diff != '0 && !diff[ETIME_W-1];
  endfunction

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

  function automatic qm_qid_t queue_qid(logic [2:0] queue);
    gg_deq_t named;
    named = queue_deq(queue);
    return qm_qid(named.tclass, named.shaped_queue);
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
  // little ahead of a narrow local time. In simulation the time base is an
  // input within 256 units below a wrap of local time. The proof fixes it 256
  // units below the epoch wrap, where E crosses both wraps. The queue block
  // only carries E, so one base is enough, and the solver gets no 48-bit
  // input.
  gg_etime_t time_base;

`ifdef FORMAL
  logic unused_base;

  assign time_base = {{EPOCH_W{1'b1}}, {(TIME_W - 8) {1'b1}}, 8'h00};
  assign unused_base = ^{elig_base, elig_base_held_q};
`else
  assign time_base = elig_base;
`endif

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
    enq_rec.elig = time_base + ETIME_W'(now_q) + ETIME_W'(elig_ahead);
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
      .NUM_CELLS(NUM_CELLS),
      .EN_CUT   (1'b0)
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
      .grant_entry       (grant_entry),
      .cut_open_valid    ('0),
      .cut_open_cell     ('0),
      .cut_end_valid     (1'b0),
      .cut_end           ('0)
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

  // Heads of the eight queues as selection sees them, two cycles after the
  // queue block and hidden while their port loads a head. A dequeue may name
  // any shaped queue shown here, not only the earliest one that the tree
  // offers. That is more than the selector does, and it keeps the trees and
  // their 48-bit compares out of the proof. The whole queue manager harness
  // checks the trees.
  logic [NUM_PORTS-1:0][7:0] shown_q;
  logic [NUM_PORTS-1:0][7:0] shown_d2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q    <= '0;
      shown_d2_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int u = 0; u < 8; u++) begin
          shown_q[p][u] <= dut.head_valid_q[p][queue_qid(3'(u))] && !dut.pend_q[p];
        end
      end
      shown_d2_q <= shown_q;
    end
  end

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
      deq_legal[p] = !deq_in[p] || (shown_d2_q[p][deq_queue[p]] &&
          deq_age_q[p] >= 3'(QM_HEAD_LAT - 1));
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
  logic scenario_epoch_wrap;

  assign same_queue = tracked_q[0].enqueued && tracked_q[1].enqueued &&
      tracked_q[0].port == tracked_q[1].port && tracked_q[0].qid == tracked_q[1].qid;
  assign shaped_queue = tracked_q[0].qid >= qm_qid_t'(FIFO_QUEUES);
  assign elig_in_order = !elig_after(tracked_q[0].elig, tracked_q[1].elig);
  assign scenario_second_shaped = grant_second && same_queue && shaped_queue && elig_in_order &&
      first_seen_q != '0;
  assign scenario_second_fifo = grant_second && same_queue && !shaped_queue &&
      first_seen_q != '0;
  assign scenario_enq_to_leaving = enq_in && dut.g_ok && dut.g_single &&
      dut.g_port == gg_port_t'(enq_port) && dut.g_qid == enq_qid;
  assign scenario_deq_waited = |(port_granted & deq_open_q);
  assign scenario_epoch_wrap = scenario_second_shaped &&
      tracked_q[0].elig[ETIME_W-1:TIME_W] == '1 && tracked_q[1].elig[ETIME_W-1:TIME_W] == '0;


  // Every copy in flight, for the invariants that close the induction
  localparam int COPIES = 15;
  localparam int USED_QUEUES = 8;

  logic [COPIES-1:0] live_q;
  logic [COPIES-1:0][1:0] live_port_q;
  qm_qid_t [COPIES-1:0] live_qid_q;
  qm_rec_t [COPIES-1:0] live_rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      if (grant_valid && grant_seq < 4'(COPIES)) begin
        live_q[grant_seq] <= 1'b0;
      end
      if (enq_in) begin
        live_q[seq_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enq_in) begin
      live_port_q[seq_q] <= enq_port;
      live_qid_q[seq_q]  <= enq_qid;
      live_rec_q[seq_q]  <= enq_rec;
    end
  end

  function automatic qm_link_t link_of(logic [3:0] n, qm_rec_t rec);
    return {ENTRY_W'(n), rec};
  endfunction

  // A queue holds its live copies as a chain in enqueue order: the head
  // record names the oldest, the link word at each copy names the next one
  // and the tail the newest. Right after a grant that leaves copies behind,
  // the head record still holds the granted copy for one cycle and the link
  // read data holds the next.
  logic [COPIES-1:0] i_link;
  logic [COPIES-1:0] i_live_issued;
  logic [COPIES-1:0] i_rec_cell;

  for (genvar n = 0; n < COPIES; n++) begin : g_copy
    logic has_next;
    logic [3:0] next_seq;
    qm_link_t link_word;

    assign link_word = dut.u_link.g_flops.mem_q[n];

    always_comb begin
      has_next = 1'b0;
      next_seq = '0;
      for (int m = COPIES - 1; m > n; m--) begin
        if (live_q[n] && live_q[m] && live_port_q[n] == live_port_q[m] &&
            live_qid_q[n] == live_qid_q[m]) begin
          has_next = 1'b1;
          next_seq = 4'(m);
        end
      end
    end

    assign i_link[n] = !has_next || link_word == link_of(next_seq, live_rec_q[next_seq]);
    assign i_live_issued[n] = !live_q[n] || 4'(n) < seq_q;
    assign i_rec_cell[n] = !live_q[n] || live_rec_q[n].cell_index == CELL_W'(n);
  end

  logic [NUM_PORTS-1:0][USED_QUEUES-1:0] i_queue_valid;
  logic [NUM_PORTS-1:0][USED_QUEUES-1:0] i_queue_head;
  logic [NUM_PORTS-1:0][USED_QUEUES-1:0] i_queue_reload;
  logic [NUM_PORTS-1:0][USED_QUEUES-1:0] i_queue_tail;
  logic [NUM_PORTS-1:0][PORT_QUEUES-1:0] queue_used;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue_port
    for (genvar u = 0; u < USED_QUEUES; u++) begin : g_queue
      localparam gg_deq_t NAMED = queue_deq(3'(u));
      localparam qm_qid_t QID = qm_qid(NAMED.tclass, NAMED.shaped_queue);

      logic any;
      logic [3:0] oldest;
      logic [3:0] newest;
      logic reload;

      always_comb begin
        any = 1'b0;
        oldest = '0;
        newest = '0;
        for (int n = COPIES - 1; n >= 0; n--) begin
          if (live_q[n] && live_port_q[n] == 2'(p) && live_qid_q[n] == QID) begin
            any = 1'b1;
            oldest = 4'(n);
          end
        end
        for (int n = 0; n < COPIES; n++) begin
          if (live_q[n] && live_port_q[n] == 2'(p) && live_qid_q[n] == QID) begin
            newest = 4'(n);
          end
        end
      end

      assign reload = dut.l_link_q && dut.l_port_q == 2'(p) && dut.l_qid_q == QID;
      assign i_queue_valid[p][u] = dut.head_valid_q[p][QID] == any;
      assign i_queue_head[p][u] = !any || reload ||
          dut.head_q[p][QID] == link_of(oldest, live_rec_q[oldest]);
      assign i_queue_reload[p][u] = !reload ||
          (any && dut.link_rd_data == link_of(oldest, live_rec_q[oldest]));
      assign i_queue_tail[p][u] = !any || dut.tail_q[p][QID] == ENTRY_W'(newest);
    end

    for (genvar q = 0; q < PORT_QUEUES; q++) begin : g_used
      assign queue_used[p][q] = q == 0 || q == FIFO_QUEUES - 1 || q == FIFO_QUEUES ||
          q == FIFO_QUEUES + 1 || q == FIFO_QUEUES + SHAPED_QUEUES - 1 ||
          q == FIFO_QUEUES + SHAPED_QUEUES || q == FIFO_QUEUES + SHAPED_QUEUES + 1 ||
          q == FIFO_QUEUES + 2 * SHAPED_QUEUES - 1;
    end
  end

  // Harness records against the copies
  logic i_unused_empty;
  logic [1:0] i_tracked;
  logic [NUM_PORTS-1:0] i_deq_open;

  assign i_unused_empty = (dut.head_valid_q & ~queue_used) == '0;

  assign i_tracked[0] = tracked_q[0].enqueued == (first < seq_q) && (tracked_q[0].enqueued ?
      first_seen_q == 2'(!live_q[first]) && tracked_q[0].port == live_port_q[first] &&
      tracked_q[0].qid == live_qid_q[first] && tracked_q[0].elig == live_rec_q[first].elig &&
      (live_q[first] || first_elig_q == live_rec_q[first].elig) : first_seen_q == '0);
  assign i_tracked[1] = tracked_q[1].enqueued == (second < seq_q) && (tracked_q[1].enqueued ?
      second_seen_q == 2'(!live_q[second]) && tracked_q[1].port == live_port_q[second] &&
      tracked_q[1].qid == live_qid_q[second] && tracked_q[1].elig == live_rec_q[second].elig :
      second_seen_q == '0);

  // The pair is held from the second cycle after reset, when nothing has
  // entered yet
  logic i_fresh;

  assign i_fresh = held_q || (seq_q == '0 && live_q == '0 && tracked_q == '0 &&
      first_seen_q == '0 && second_seen_q == '0);

  // A port's dequeue stays pending from its request to its head load
  logic [NUM_PORTS-1:0] i_pend;
  logic [NUM_PORTS-1:0] i_load_quiet;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_deq_open
    assign i_deq_open[p] = deq_open_q[p] == dut.wait_q[p] && (!deq_open_q[p] ||
        deq_qid_q[p] == qm_qid(dut.wait_deq_q[p].tclass, dut.wait_deq_q[p].shaped_queue) &&
        deq_age_q[p] == 3'(deq_wait_q[p]) - 3'd1);
    assign i_pend[p] = dut.pend_q[p] == (deq_open_q[p] || dut.l_valid_q && dut.l_port_q == 2'(p));

    // No new dequeue of a port while its head loads
    logic heads_shown;

    always_comb begin
      heads_shown = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        heads_shown = heads_shown || head[p][c].valid;
      end
    end

    assign i_load_quiet[p] = !(dut.l_valid_q && dut.l_port_q == 2'(p)) ||
        (!dut.wait_q[p] && (deq_age_q[p] < 3'(QM_HEAD_LAT - 1) || !heads_shown));
  end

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
      !elig_after(first_elig_q, grant_rec.elig);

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
`ifdef CHAIN_INVARIANTS
      assert (&i_live_issued);
      assert (i_unused_empty);
      assert (&i_queue_valid);
      assert (&i_queue_head);
      assert (&i_queue_reload);
      assert (&i_queue_tail);
      assert (&i_link);
      assert (&i_rec_cell);
      assert (&i_tracked);
      assert (&i_deq_open);
      assert (i_fresh);
      assert (&i_pend);
      assert (&i_load_quiet);
`endif
      c_second_shaped: cover (scenario_second_shaped);
      c_second_fifo: cover (scenario_second_fifo);
      c_enq_to_leaving: cover (scenario_enq_to_leaving);
      c_deq_waited: cover (scenario_deq_waited);
      c_epoch_wrap: cover (scenario_epoch_wrap);
    end
  end
`else
  a_env: assert property (@(posedge clk) disable iff (!rst_n)
    first < second && enq_legal && &deq_legal && &elig_base[TIME_W-1:8]);
  a_fifo_once: assert property (@(posedge clk) disable iff (!rst_n) p_fifo_once);
  a_fifo_order: assert property (@(posedge clk) disable iff (!rst_n)
    grant_second && same_queue |-> first_seen_q != '0);
  a_fifo_queue: assert property (@(posedge clk) disable iff (!rst_n)
    (grant_first |-> grant_matches[0]) and (grant_second |-> grant_matches[1]));
  a_fifo_elig_order: assert property (@(posedge clk) disable iff (!rst_n)
    grant_second && same_queue && shaped_queue && elig_in_order |->
    !elig_after(first_elig_q, grant_rec.elig));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bound
    a_fifo_grant_bound: assert property (@(posedge clk) disable iff (!rst_n)
      deq_in[p] |-> ##[0:DEQ_BOUND] port_granted[p]);
  end

  a_invariants: assert property (@(posedge clk) disable iff (!rst_n)
    &i_live_issued && i_unused_empty && &i_queue_valid && &i_queue_head && &i_queue_reload &&
    &i_queue_tail && &i_link && &i_rec_cell && &i_tracked && &i_deq_open && i_fresh && &i_pend &&
    &i_load_quiet);

  // Cover hits, reported at the end of the run
  int unsigned c_second_shaped_hits = 0;
  int unsigned c_second_fifo_hits = 0;
  int unsigned c_enq_to_leaving_hits = 0;
  int unsigned c_deq_waited_hits = 0;
  int unsigned c_epoch_wrap_hits = 0;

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
  c_epoch_wrap_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_epoch_wrap)
    c_epoch_wrap_hits++;

  function automatic void report_covers();
    $display("%-24s %0d", "c_second_shaped", c_second_shaped_hits);
    $display("%-24s %0d", "c_second_fifo", c_second_fifo_hits);
    $display("%-24s %0d", "c_enq_to_leaving", c_enq_to_leaving_hits);
    $display("%-24s %0d", "c_deq_waited", c_deq_waited_hits);
    $display("%-24s %0d", "c_epoch_wrap", c_epoch_wrap_hits);
  endfunction
`endif

endmodule
