// Per-port class queues as linked lists of entries. A queue keeps its head
// record and tail entry in flops, and the link word stored at an entry holds
// the whole record of its successor, so a dequeue needs one link read to load
// the next head. Dequeues of all sources share that read, one grant per cycle
// in round-robin order, and heads are hidden from selection until the head
// load has passed through the output stages: all heads of the port after an
// express dequeue, only the dequeued class after a preemptable one. A
// pending cut-through copy gets its real length from the end broadcast while
// it is a head, or from a small length table when it becomes a head later.
module gg_qm_queues
  import gg_pkg::*;
  import gg_qm_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_CELLS = 4096,
    parameter int NUM_SRC = NUM_PORTS,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0,
    parameter bit EN_CUT = 1'b1,
    localparam int SRC_IDX_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1
) (
    input logic clk,
    input logic rst_n,

    // Enqueue, at most one copy per cycle
    input logic      enq_valid,
    input gg_port_t  enq_port,
    input qm_qid_t   enq_qid,
    input qm_entry_t enq_entry,
    input qm_rec_t   enq_rec,

    // Dequeue requests and heads
    input  logic     [  NUM_SRC-1:0]                  txsel_qm_deq_valid,
    input  gg_deq_t  [  NUM_SRC-1:0]                  txsel_qm_deq,
    output gg_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] qm_txsel_head,

    // Granted dequeue
    output logic                      grant_any,
    output logic                      grant_valid,
    output logic      [SRC_IDX_W-1:0] grant_source,
    output gg_port_t                  grant_port,
    output gg_class_t                 grant_class,
    output gg_cell_t                  grant_cell,
    output qm_entry_t                 grant_entry,

    // Cut-through frames whose end is not yet known, and end broadcasts
    input logic        [NUM_PORTS-1:0] cut_open_valid,
    input gg_cell_t    [NUM_PORTS-1:0] cut_open_cell,
    input logic                        cut_end_valid,
    // Only the head cell and the length matter to the heads
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_cut_end_t                 cut_end
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int POOL = 2 * NUM_CELLS;
  localparam int ADDR_W = $clog2(POOL);
  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // Queue state
  logic [NUM_PORTS-1:0][PORT_QUEUES-1:0] head_valid_q;
  qm_link_t [NUM_PORTS-1:0][PORT_QUEUES-1:0] head_q;
  qm_entry_t [NUM_PORTS-1:0][PORT_QUEUES-1:0] tail_q;

  // Dequeue requests
  logic [NUM_SRC-1:0] wait_q;
  gg_deq_t [NUM_SRC-1:0] wait_deq_q;
  logic [NUM_SRC-1:0] pend_q;
  gg_class_t [NUM_SRC-1:0] pend_class_q;
  logic [NUM_SRC-1:0] req;
  logic [NUM_SRC-1:0] req_open;
  gg_deq_t [NUM_SRC-1:0] req_deq;
  logic [NUM_SRC-1:0] ring_req;
  logic [NUM_SRC-1:0] ring_gnt;
  logic [NUM_SRC-1:0] gnt;
  logic gnt_any;
  gg_port_t [NUM_SRC-1:0] source_port;
  // The ring place of the winner is not needed, only its one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SRC_IDX_W-1:0] ring_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Requested queue of each source
  qm_qid_t [NUM_SRC-1:0] req_qid;
  qm_link_t [NUM_SRC-1:0] req_head;
  logic [NUM_SRC-1:0] req_head_valid;
  qm_entry_t [NUM_SRC-1:0] req_tail;

  // Heads hidden while a dequeue loads
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] hide;

  // Granted queue
  logic [SRC_IDX_W-1:0] g_src;
  gg_port_t g_port;
  gg_deq_t g_deq;
  qm_qid_t g_qid;
  qm_link_t g_head;
  logic g_head_valid;
  qm_entry_t g_tail;
  logic g_ok;
  logic g_single;
  logic g_link;

  // Head load, one cycle after the grant
  logic l_valid_q;
  logic l_link_q;
  logic [SRC_IDX_W-1:0] l_src_q;
  logic [PORT_IDX_W-1:0] l_port_q;
  qm_qid_t l_qid_q;
  qm_link_t link_rd_data;

  // Lengths of pending heads
  logic [NUM_PORTS-1:0][PORT_QUEUES-1:0] end_hit;
  logic [NUM_PORTS-1:0][PORT_QUEUES-1:0] fix_hit;
  gg_len_t fix_len;

  // Enqueue
  logic [PORT_IDX_W-1:0] enq_index;
  logic enq_head_valid;
  logic enq_to_empty;
  logic enq_link;
  // Entries above the pool size are always zero in smaller builds
  /* verilator lint_off UNUSEDSIGNAL */
  qm_entry_t enq_tail;
  /* verilator lint_on UNUSEDSIGNAL */

  // Requests, new or waiting for the link read. A preemptable channel holds
  // back while the express channel of its port requests.
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      req[s] = txsel_qm_deq_valid[s] || wait_q[s];
      req_deq[s] = wait_q[s] ? wait_deq_q[s] : txsel_qm_deq[s];
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_source
    localparam int PORT = qm_source_port(NUM_PORTS, PMAC_PORTS, s);

    assign source_port[s] = gg_port_t'(PORT);

    if (s < NUM_PORTS) begin : g_express
      assign req_open[s] = req[s];
    end else begin : g_pmac
      assign req_open[s] = req[s] && !req[PORT];
    end

    // Requested queue of the source's port, looked up while the arbiter
    // decides. Queues are selected by compare, because a queue index can
    // hold values past the end of the arrays.
    always_comb begin
      req_qid[s] = qm_qid(req_deq[s].tclass, req_deq[s].shaped_queue);
      req_head[s] = '0;
      req_head_valid[s] = 1'b0;
      req_tail[s] = '0;
      for (int q = 0; q < PORT_QUEUES; q++) begin
        if (req_qid[s] == qm_qid_t'(q)) begin
          req_head[s] = head_q[PORT][q];
          req_head_valid[s] = head_valid_q[PORT][q];
          req_tail[s] = tail_q[PORT][q];
        end
      end
    end
  end

  // Round robin over the ring order of the sources
  for (genvar k = 0; k < NUM_SRC; k++) begin : g_ring
    localparam int SOURCE = qm_ring_source(NUM_PORTS, NUM_SRC, PMAC_PORTS, k);

    assign ring_req[k] = req_open[SOURCE];
    assign gnt[SOURCE] = ring_gnt[k];
  end

  gg_rr_arb #(
      .N(NUM_SRC)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ring_req),
      .advance  (1'b1),
      .gnt      (ring_gnt),
      .gnt_index(ring_index),
      .gnt_valid(gnt_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      pend_q <= '0;
      pend_class_q <= '0;
    end else begin
      wait_q <= req & ~gnt;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (txsel_qm_deq_valid[s]) begin
          pend_q[s] <= 1'b1;
          pend_class_q[s] <= txsel_qm_deq[s].tclass;
        end else if (l_valid_q && l_src_q == SRC_IDX_W'(s)) begin
          pend_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SRC; s++) begin
      if (txsel_qm_deq_valid[s] && !wait_q[s]) begin
        wait_deq_q[s] <= txsel_qm_deq[s];
      end
    end
  end

  // Granted queue and its successor
  always_comb begin
    g_src = '0;
    g_port = '0;
    g_deq = '0;
    g_qid = '0;
    g_head = '0;
    g_head_valid = 1'b0;
    g_tail = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      g_src = g_src | (gnt[s] ? SRC_IDX_W'(s) : '0);
      g_port = g_port | (gnt[s] ? source_port[s] : '0);
      g_deq = g_deq | (gnt[s] ? req_deq[s] : '0);
      g_qid = g_qid | (gnt[s] ? req_qid[s] : '0);
      g_head = g_head | (gnt[s] ? req_head[s] : '0);
      g_head_valid = g_head_valid | (gnt[s] && req_head_valid[s]);
      g_tail = g_tail | (gnt[s] ? req_tail[s] : '0);
    end
  end

  assign g_ok = gnt_any && g_head_valid;
  assign g_single = g_tail == g_head.entry;
  assign g_link = g_ok && !g_single;

  assign grant_any = gnt_any;
  assign grant_valid = g_ok;
  assign grant_source = g_src;
  assign grant_port = g_port;
  assign grant_class = g_deq.tclass;
  assign grant_cell = g_head.rec.cell_index;
  assign grant_entry = g_head.entry;

  // Enqueue target
  assign enq_index = PORT_IDX_W'(enq_port);

  always_comb begin
    enq_tail = '0;
    enq_head_valid = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < PORT_QUEUES; q++) begin
        if (enq_index == PORT_IDX_W'(p) && enq_qid == qm_qid_t'(q)) begin
          enq_tail = tail_q[p][q];
          enq_head_valid = head_valid_q[p][q];
        end
      end
    end
  end

  assign enq_to_empty = !enq_head_valid ||
      (g_ok && g_single && g_port == enq_port && g_qid == enq_qid);
  assign enq_link = enq_valid && !enq_to_empty;

  // Link words
  gg_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH($bits(qm_link_t))
  ) u_link (
      .clk    (clk),
      .rd_en  (gnt_any),
      .rd_addr(g_head.entry[ADDR_W-1:0]),
      .rd_data(link_rd_data),
      .wr_en  (enq_link),
      .wr_addr(enq_tail[ADDR_W-1:0]),
      .wr_data({enq_entry, enq_rec})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_valid_q <= 1'b0;
      l_link_q  <= 1'b0;
      l_src_q   <= '0;
      l_port_q  <= '0;
      l_qid_q   <= '0;
    end else begin
      l_valid_q <= gnt_any;
      l_link_q  <= g_link;
      if (gnt_any) begin
        l_src_q  <= g_src;
        l_port_q <= PORT_IDX_W'(g_port);
        l_qid_q  <= g_qid;
      end
    end
  end

  // Head valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
    end else begin
      if (g_ok && g_single) begin
        head_valid_q[PORT_IDX_W'(g_port)][g_qid] <= 1'b0;
      end
      if (l_link_q) begin
        head_valid_q[l_port_q][l_qid_q] <= 1'b1;
      end
      if (enq_valid && enq_to_empty) begin
        head_valid_q[enq_index][enq_qid] <= 1'b1;
      end
    end
  end

  // Pending heads. The end broadcast completes every head of its frame. A
  // pending copy that becomes a head after its frame closed is shown pending
  // for three cycles more, while its length is read from the table that the
  // broadcast writes.
  if (EN_CUT) begin : g_cut
    localparam int CELL_IDX_W = $clog2(NUM_CELLS);

    logic load_open;
    logic fix_valid_q;
    logic [PORT_IDX_W-1:0] fix_port_q;
    qm_qid_t fix_qid_q;
    gg_cell_t fix_cell_q;
    logic fix2_valid_q;
    logic [PORT_IDX_W-1:0] fix2_port_q;
    qm_qid_t fix2_qid_q;
    gg_cell_t fix2_cell_q;

    always_comb begin
      load_open = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        load_open = load_open ||
            (cut_open_valid[i] && cut_open_cell[i] == link_rd_data.rec.cell_index);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fix_valid_q  <= 1'b0;
        fix2_valid_q <= 1'b0;
      end else begin
        fix_valid_q  <= l_link_q && link_rd_data.rec.pending && !load_open;
        fix2_valid_q <= fix_valid_q;
      end
    end

    always_ff @(posedge clk) begin
      if (l_link_q) begin
        fix_port_q <= l_port_q;
        fix_qid_q  <= l_qid_q;
        fix_cell_q <= link_rd_data.rec.cell_index;
      end
      if (fix_valid_q) begin
        fix2_port_q <= fix_port_q;
        fix2_qid_q  <= fix_qid_q;
        fix2_cell_q <= fix_cell_q;
      end
    end

    gg_ram_1r1w #(
        .DEPTH(NUM_CELLS),
        .WIDTH(LEN_W)
    ) u_cut_len (
        .clk    (clk),
        .rd_en  (fix_valid_q),
        .rd_addr(fix_cell_q[CELL_IDX_W-1:0]),
        .rd_data(fix_len),
        .wr_en  (cut_end_valid),
        .wr_addr(cut_end.head_cell[CELL_IDX_W-1:0]),
        .wr_data(cut_end.len)
    );

    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int q = 0; q < PORT_QUEUES; q++) begin
          logic pending;
          pending = head_valid_q[p][q] && head_q[p][q].rec.pending;
          end_hit[p][q] = cut_end_valid && pending &&
              head_q[p][q].rec.cell_index == cut_end.head_cell;
          fix_hit[p][q] = fix2_valid_q && pending && fix2_port_q == PORT_IDX_W'(p) &&
              fix2_qid_q == qm_qid_t'(q) && head_q[p][q].rec.cell_index == fix2_cell_q;
        end
      end
    end
  end else begin : g_no_cut
    logic unused_cut;

    assign unused_cut = ^{cut_open_valid, cut_open_cell, cut_end_valid, cut_end};
    assign end_hit = '0;
    assign fix_hit = '0;
    assign fix_len = '0;
  end

  // Head records and tails. A new head replaces a completed one.
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < PORT_QUEUES; q++) begin
        if (end_hit[p][q] || fix_hit[p][q]) begin
          head_q[p][q].rec.len <= end_hit[p][q] ? cut_end.len : fix_len;
          head_q[p][q].rec.pending <= 1'b0;
        end
      end
    end
    if (l_link_q) begin
      head_q[l_port_q][l_qid_q] <= link_rd_data;
    end
    if (enq_valid) begin
      tail_q[enq_index][enq_qid] <= enq_entry;
      if (enq_to_empty) begin
        head_q[enq_index][enq_qid] <= {enq_entry, enq_rec};
      end
    end
  end

  // Hidden heads: every class of the port while its express dequeue loads,
  // the dequeued class while its preemptable dequeue loads
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_hide
    localparam int PMAC_SRC = qm_pmac_source(NUM_PORTS, NUM_SRC, PMAC_PORTS, p);

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      if (PMAC_SRC >= 0) begin : g_pmac
        assign hide[p][c] = pend_q[p] ||
            (pend_q[PMAC_SRC] && pend_class_q[PMAC_SRC] == gg_class_t'(c));
      end else begin : g_express
        assign hide[p][c] = pend_q[p];
      end
    end
  end

  // Heads offered to selection
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_heads
    logic [FIFO_QUEUES-1:0] fifo_valid_q;
    qm_rec_t [FIFO_QUEUES-1:0] fifo_rec_q;
    logic [SHAPED_QUEUES-1:0] lo_valid;
    logic [SHAPED_QUEUES-1:0] hi_valid;
    gg_etime_t [SHAPED_QUEUES-1:0] lo_elig;
    gg_etime_t [SHAPED_QUEUES-1:0] hi_elig;
    gg_len_t [SHAPED_QUEUES-1:0] lo_len;
    gg_len_t [SHAPED_QUEUES-1:0] hi_len;

    // FIFO classes take the same two stages as the trees
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fifo_valid_q <= '0;
      end else begin
        fifo_valid_q <= head_valid_q[p][FIFO_QUEUES-1:0];
      end
    end

    always_ff @(posedge clk) begin
      for (int q = 0; q < FIFO_QUEUES; q++) begin
        fifo_rec_q[q] <= head_q[p][q].rec;
      end
    end

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      if (c != ATS_CLASS_LO && c != ATS_CLASS_HI) begin : g_fifo
        localparam int Q = int'(qm_qid(gg_class_t'(c), '0));
        logic hide_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            hide_q <= 1'b0;
            qm_txsel_head[p][c] <= '0;
          end else begin
            hide_q <= hide[p][c];
            qm_txsel_head[p][c].valid <= fifo_valid_q[Q] && !hide_q;
            qm_txsel_head[p][c].len <= fifo_rec_q[Q].len;
            qm_txsel_head[p][c].elig <= fifo_rec_q[Q].elig;
            qm_txsel_head[p][c].shaped_queue <= '0;
            qm_txsel_head[p][c].pending <= fifo_rec_q[Q].pending;
          end
        end
      end
    end

    for (genvar s = 0; s < SHAPED_QUEUES; s++) begin : g_leaf
      assign lo_valid[s] = head_valid_q[p][FIFO_QUEUES+s];
      assign lo_elig[s]  = head_q[p][FIFO_QUEUES+s].rec.elig;
      assign lo_len[s]   = head_q[p][FIFO_QUEUES+s].rec.len;
      assign hi_valid[s] = head_valid_q[p][FIFO_QUEUES+SHAPED_QUEUES+s];
      assign hi_elig[s]  = head_q[p][FIFO_QUEUES+SHAPED_QUEUES+s].rec.elig;
      assign hi_len[s]   = head_q[p][FIFO_QUEUES+SHAPED_QUEUES+s].rec.len;
    end

    gg_qm_mintree u_tree_lo (
        .clk       (clk),
        .rst_n     (rst_n),
        .leaf_valid(lo_valid),
        .leaf_elig (lo_elig),
        .leaf_len  (lo_len),
        .hide      (hide[p][ATS_CLASS_LO]),
        .head      (qm_txsel_head[p][ATS_CLASS_LO])
    );

    gg_qm_mintree u_tree_hi (
        .clk       (clk),
        .rst_n     (rst_n),
        .leaf_valid(hi_valid),
        .leaf_elig (hi_elig),
        .leaf_len  (hi_len),
        .hide      (hide[p][ATS_CLASS_HI]),
        .head      (qm_txsel_head[p][ATS_CLASS_HI])
    );
  end

endmodule
