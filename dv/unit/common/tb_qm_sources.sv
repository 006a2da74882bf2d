// Queue block with a preemptable dequeue source on port 2, against a queue model
module tb_qm_sources;
  import gg_pkg::*;
  import gg_qm_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int NUM_CELLS = 64;
  localparam logic [MAX_PORTS-1:0] PMAC_PORTS = 16'h0004;
  localparam int NUM_SRC = NUM_PORTS + 1;
  localparam int PMAC_PORT = 2;
  localparam int PMAC_SOURCE = NUM_PORTS;
  localparam int POOL = 2 * NUM_CELLS;
  localparam int RANDOM_CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic enq_valid;
  gg_port_t enq_port;
  qm_qid_t enq_qid;
  qm_entry_t enq_entry;
  qm_rec_t enq_rec;
  logic [NUM_SRC-1:0] deq_valid;
  gg_deq_t [NUM_SRC-1:0] deq;
  gg_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head;
  logic grant_any;
  logic grant_valid;
  logic [$clog2(NUM_SRC)-1:0] grant_source;
  gg_port_t grant_port;
  gg_class_t grant_class;
  gg_cell_t grant_cell;
  qm_entry_t grant_entry;

  gg_qm_queues #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_CELLS (NUM_CELLS),
      .NUM_SRC   (NUM_SRC),
      .PMAC_PORTS(PMAC_PORTS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .enq_valid         (enq_valid),
      .enq_port          (enq_port),
      .enq_qid           (enq_qid),
      .enq_entry         (enq_entry),
      .enq_rec           (enq_rec),
      .txsel_qm_deq_valid(deq_valid),
      .txsel_qm_deq      (deq),
      .qm_txsel_head     (head),
      .grant_any         (grant_any),
      .grant_valid       (grant_valid),
      .grant_source      (grant_source),
      .grant_port        (grant_port),
      .grant_class       (grant_class),
      .grant_cell        (grant_cell),
      .grant_entry       (grant_entry),
      .cut_open_valid    ('0),
      .cut_open_cell     ('0),
      .cut_end_valid     (1'b0),
      .cut_end           ('0)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Queue model, FIFO classes only, by port and class
  int model[NUM_PORTS][NUM_CLASSES][$];
  int free_entries[$];
  int next_cell = 0;

  // Dequeues in flight, by source
  bit open[NUM_SRC];
  int open_class[NUM_SRC];
  longint open_cycle[NUM_SRC];
  longint granted_cycle[NUM_SRC];
  int longest_wait = 0;
  int ties = 0;

  function automatic int source_port(int source);
    return (source < NUM_PORTS) ? source : PMAC_PORT;
  endfunction

  // Classes 0 to 3 of port 2 are preemptable, the rest express
  function automatic bit owns(int source, int tclass);
    if (source == PMAC_SOURCE) return tclass < 4;
    if (source == PMAC_PORT) return tclass >= 4;
    return 1'b1;
  endfunction

  function automatic bit fifo_class(int tclass);
    return tclass != ATS_CLASS_LO && tclass != ATS_CLASS_HI;
  endfunction

  // Stimulus is driven between clock edges
  task automatic enqueue(int port, int tclass);
    int entry;
    entry = free_entries.pop_front();
    enq_valid = 1'b1;
    enq_port = gg_port_t'(port);
    enq_qid = qm_qid(gg_class_t'(tclass), '0);
    enq_entry = qm_entry_t'(entry);
    enq_rec = '0;
    enq_rec.cell_index = gg_cell_t'(next_cell);
    enq_rec.len = gg_len_t'(64 + next_cell % 1000);
    model[port][tclass].push_back(next_cell);
    next_cell = (next_cell + 1) % 4096;
  endtask

  task automatic dequeue(int source, int tclass);
    deq_valid[source] = 1'b1;
    deq[source] = '{tclass: gg_class_t'(tclass), shaped_queue: '0};
    open[source] = 1'b1;
    open_class[source] = tclass;
    open_cycle[source] = cycle;
  endtask

  task automatic idle_inputs();
    enq_valid = 1'b0;
    deq_valid = '0;
  endtask

  // Grants against the model
  always @(posedge clk) begin
    if (rst_n && grant_any) begin
      int source;
      int port;
      source = int'(grant_source);
      port   = source_port(source);
      checks++;
      if (!grant_valid || !open[source]) begin
        $error("grant to source %0d with no dequeue open or no head", source);
        errors++;
      end else if (model[port][open_class[source]].size() == 0 ||
                   int'(grant_cell) != model[port][open_class[source]][0]) begin
        $error("source %0d class %0d: granted cell %0d", source, open_class[source], grant_cell);
        errors++;
      end else begin
        void'(model[port][open_class[source]].pop_front());
        free_entries.push_back(int'(grant_entry));
      end
      if (int'(grant_port) != port || int'(grant_class) != open_class[source]) begin
        $error("grant port %0d class %0d for source %0d", grant_port, grant_class, source);
        errors++;
      end
      if (cycle - open_cycle[source] > NUM_SRC - 1) begin
        $error("source %0d served %0d cycles after its dequeue", source,
               cycle - open_cycle[source]);
        errors++;
      end
      if (cycle - open_cycle[source] > longest_wait)
        longest_wait = int'(cycle - open_cycle[source]);
      if (source == PMAC_SOURCE && open[PMAC_PORT] && granted_cycle[PMAC_PORT] < open_cycle[PMAC_PORT]) begin
        $error("preemptable channel served ahead of a waiting express dequeue");
        errors++;
      end
      if (source == PMAC_PORT && open[PMAC_SOURCE] &&
          granted_cycle[PMAC_SOURCE] < open_cycle[PMAC_SOURCE] && open_cycle[PMAC_SOURCE] <= open_cycle[PMAC_PORT]) begin
        ties++;
      end
      granted_cycle[source] = cycle;
    end
  end

  // A source may dequeue again once its heads are up to date, four cycles
  // after its grant
  function automatic bit source_free(int source);
    return !open[source] || (granted_cycle[source] >= open_cycle[source] &&
                             cycle >= granted_cycle[source] + 4);
  endfunction

  // Inputs change at the falling edge, so cycle names the cycle that the
  // next rising edge ends
  task automatic wait_cycles(int n);
    repeat (n) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic expect_head(int port, int tclass, bit valid, string what);
    checks++;
    if (head[port][tclass].valid !== valid) begin
      $error("%s: head of port %0d class %0d valid %0d", what, port, tclass,
             head[port][tclass].valid);
      errors++;
    end else if (valid && int'(head[port][tclass].len) != 64 + model[port][tclass][0] % 1000) begin
      $error("%s: head of port %0d class %0d is not the queue head", what, port, tclass);
      errors++;
    end
  endtask

  // A preemptable dequeue leaves the express heads shown, and an express
  // frame queued one cycle after it is served at once
  task automatic test_express_after_pmac();
    longint d;
    for (int i = 0; i < 3; i++) begin
      next_cycle();
      enqueue(PMAC_PORT, 0);
    end
    next_cycle();
    enqueue(PMAC_PORT, 4);
    wait_cycles(6);
    expect_head(PMAC_PORT, 0, 1, "before");
    dequeue(PMAC_SOURCE, 0);
    d = cycle;
    next_cycle();
    enqueue(PMAC_PORT, 7);
    wait_cycles(1);
    expect_head(PMAC_PORT, 4, 1, "express class during the preemptable dequeue, D + 2");
    wait_cycles(1);
    expect_head(PMAC_PORT, 0, 0, "dequeued class, D + 3");
    expect_head(PMAC_PORT, 4, 1, "express class, D + 3");
    wait_cycles(1);
    expect_head(PMAC_PORT, 7, 1, "express frame queued at D + 1, D + 4");
    expect_head(PMAC_PORT, 0, 1, "dequeued class up to date, D + 4");
    dequeue(PMAC_PORT, 7);
    next_cycle();
    if (granted_cycle[PMAC_PORT] != cycle - 1) begin
      $error("express dequeue at D + 4 served %0d cycles late",
             cycle - 1 - granted_cycle[PMAC_PORT]);
      errors++;
    end
    checks++;
    $display("express_after_pmac: preemptable dequeue at %0d, express frame served at %0d", d,
             granted_cycle[PMAC_PORT]);
    wait_cycles(8);
  endtask

  // Both channels dequeue in one cycle, with the ring pointer in each place
  task automatic test_tie();
    next_cycle();
    enqueue(PMAC_PORT, 3);
    for (int round = 0; round < NUM_SRC; round++) begin
      longint d;
      next_cycle();
      enqueue(PMAC_PORT, 1);
      next_cycle();
      enqueue(PMAC_PORT, 7);
      next_cycle();
      enqueue(round % NUM_PORTS, 2);
      wait_cycles(6);
      // Move the ring pointer past another source first
      dequeue(round % NUM_PORTS, 2);
      wait_cycles(6);
      dequeue(PMAC_SOURCE, 1);
      dequeue(PMAC_PORT, 7);
      d = cycle;
      wait_cycles(3);
      expect_head(PMAC_PORT, 3, 0, "express dequeue hides every class, D + 3");
      wait_cycles(1);
      expect_head(PMAC_PORT, 3, 1, "class 3 up to date, D + 4");
      checks++;
      if (granted_cycle[PMAC_PORT] != d || granted_cycle[PMAC_SOURCE] != d + 1) begin
        $error("tie %0d: express served at D + %0d, preemptable at D + %0d", round,
               granted_cycle[PMAC_PORT] - d, granted_cycle[PMAC_SOURCE] - d);
        errors++;
      end
      wait_cycles(8);
    end
  endtask

  // Random traffic on every source
  task automatic test_random();
    for (int k = 0; k < RANDOM_CYCLES; k++) begin
      next_cycle();
      if (free_entries.size() > 0 && $urandom_range(0, 99) < 45) begin
        int port;
        int tclass;
        port = $urandom_range(0, NUM_PORTS - 1);
        do tclass = $urandom_range(0, NUM_CLASSES - 1); while (!fifo_class(tclass));
        enqueue(port, tclass);
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (source_free(s) && $urandom_range(0, 99) < 40) begin
          int choices[$];
          choices = {};
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (fifo_class(c) && owns(s, c) && head[source_port(s)][c].valid) choices.push_back(c);
          end
          if (choices.size() > 0) dequeue(s, choices[$urandom_range(0, choices.size()-1)]);
        end
      end
    end
    wait_cycles(40);
  endtask

  initial begin
    idle_inputs();
    enq_port = '0;
    enq_qid = '0;
    enq_entry = '0;
    enq_rec = '0;
    deq = '0;
    for (int e = 0; e < POOL; e++) free_entries.push_back(e);
    for (int s = 0; s < NUM_SRC; s++) begin
      open[s] = 1'b0;
      open_cycle[s] = 0;
      granted_cycle[s] = -1;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    test_express_after_pmac();
    test_tie();
    test_random();
    $display("random: longest wait %0d cycles (bound %0d), %0d ties served express first",
             longest_wait, NUM_SRC - 1, ties);
    if (errors == 0 && checks > 100) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
