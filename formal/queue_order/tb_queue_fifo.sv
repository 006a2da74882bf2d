// Queue block order properties under random legal enqueues and dequeues
module tb_queue_fifo;
  import gg_pkg::*;
  import gg_qm_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int NUM_CELLS = 16;
  localparam int COPIES = 15;
  localparam int CYCLES = 600;

  logic clk = 1'b0;
  logic enq_valid;
  logic [1:0] enq_port;
  logic [2:0] enq_queue;
  logic [3:0] elig_ahead;
  logic [5:0] enq_len;
  logic [1:0] now_step;
  gg_etime_t elig_base;
  logic [NUM_PORTS-1:0] deq_valid;
  logic [NUM_PORTS-1:0][2:0] deq_queue;
  logic [3:0] first;
  logic [3:0] second;

  always #5 clk = ~clk;

  formal_qm_queues #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_harness (
      .clk       (clk),
      .enq_valid (enq_valid),
      .enq_port  (enq_port),
      .enq_queue (enq_queue),
      .elig_ahead(elig_ahead),
      .enq_len   (enq_len),
      .now_step  (now_step),
      .elig_base (elig_base),
      .deq_valid (deq_valid),
      .deq_queue (deq_queue),
      .first     (first),
      .second    (second)
  );

  // The tracked pair shares one queue, shaped or FIFO by plusarg.
  // With hold, no port dequeues before every copy is in, so ports meet at the
  // link read.
  bit shaped;
  bit hold;
  logic [1:0] first_port;
  logic [2:0] first_queue;

  task automatic drive();
    gg_head_t head;
    enq_valid = 1'b0;
    enq_port = 2'($urandom_range(NUM_PORTS - 1));
    enq_queue = 3'($urandom_range(7));
    elig_ahead = 4'($urandom_range(15));
    enq_len = 6'($urandom_range(63));
    now_step = 2'($urandom_range(3));

    // Local time stands one unit short of the epoch wrap until the first
    // tracked copy is in, so the tracked pair sits on both sides of the wrap
    if (u_harness.seq_q <= first) begin
      now_step = '0;
    end

    if (u_harness.seq_q < 4'(COPIES) && $urandom_range(2) == 0) begin
      enq_valid = 1'b1;
      if (u_harness.seq_q == first) begin
        enq_queue = shaped ? 3'($urandom_range(7, 2)) : 3'($urandom_range(1));
        elig_ahead = '0;
        first_port = enq_port;
        first_queue = enq_queue;
      end
      if (u_harness.seq_q == second) begin
        enq_port   = first_port;
        enq_queue  = first_queue;
        elig_ahead = '1;
      end
    end

    // Dequeue a valid head of a random queue. With hold, every port that has
    // a head looks for one from a random start, so the ports ask at once.
    for (int p = 0; p < NUM_PORTS; p++) begin
      gg_deq_t named;
      deq_valid[p] = 1'b0;
      deq_queue[p] = 3'($urandom_range(7));
      named = u_harness.queue_deq(deq_queue[p]);
      head = u_harness.head[p][named.tclass];
      for (int k = 0; hold && k < 8; k++) begin
        if (!(head.valid && head.shaped_queue == named.shaped_queue)) begin
          deq_queue[p] = deq_queue[p] + 3'd1;
          named = u_harness.queue_deq(deq_queue[p]);
          head = u_harness.head[p][named.tclass];
        end
      end
      if (head.valid && head.shaped_queue == named.shaped_queue &&
          u_harness.deq_age_q[p] >= 3'(QM_HEAD_LAT - 1) &&
          !(hold && u_harness.seq_q < 4'(COPIES)) && (hold || $urandom_range(2) == 0)) begin
        deq_valid[p] = 1'b1;
      end
    end
  endtask

  // Every grant against what its copy was given, not only the tracked pair
  int grants;
  int port_of[COPIES];
  int qid_of[COPIES];
  gg_etime_t elig_of[COPIES];
  bit granted[COPIES];

  always @(posedge clk) begin
    int n;
    if (u_harness.enq_in) begin
      n = int'(u_harness.seq_q);
      port_of[n] = int'(u_harness.enq_port);
      qid_of[n]  = int'(u_harness.enq_qid);
      elig_of[n] = u_harness.enq_rec.elig;
    end
    if (u_harness.rst_n && u_harness.grant_valid) begin
      grants <= grants + 1;
      n = int'(u_harness.grant_seq);
      if (n >= COPIES || granted[n] || port_of[n] != int'(u_harness.grant_port) ||
          qid_of[n] != int'(u_harness.grant_qid) || elig_of[n] != u_harness.grant_rec.elig) begin
        $error("copy %0d granted twice or from the wrong queue or with the wrong E", n);
      end
      if (n < COPIES) begin
        granted[n] = 1'b1;
      end
    end
  end

  initial begin
    int a;
    int b;
    a = $urandom_range(COPIES - 2);
    b = $urandom_range(COPIES - 1, a + 1);
    first = 4'(a);
    second = 4'(b);
    elig_base = '1;
    shaped = !$test$plusargs("fifo");
    hold = $test$plusargs("hold");
    first_port = '0;
    first_queue = '0;
    grants = 0;
    enq_valid = 1'b0;
    enq_port = '0;
    enq_queue = '0;
    elig_ahead = '0;
    enq_len = '0;
    now_step = '0;
    deq_valid = '0;
    deq_queue = '0;
    repeat (CYCLES) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    enq_valid = 1'b0;
    deq_valid = '0;
    repeat (10) @(negedge clk);

    // Every copy left exactly once
    if (grants != COPIES) begin
      $error("%0d copies enqueued, %0d granted", COPIES, grants);
    end
    u_harness.report_covers();
    if ((shaped ? u_harness.c_second_shaped_hits : u_harness.c_second_fifo_hits) == 0)
    begin
      $error("the tracked pair never left one queue in turn");
    end
    if (shaped && u_harness.c_epoch_wrap_hits == 0) begin
      $error("the tracked pair never sat on both sides of the epoch wrap");
    end
    if (hold && u_harness.c_deq_waited_hits == 0) begin
      $error("no dequeue waited for the link read");
    end
    $display("copies %0d, granted %0d", COPIES, grants);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (CYCLES + 1000));
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
