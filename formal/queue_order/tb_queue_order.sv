// Queue order properties under random legal frames and dequeues
module tb_queue_order;
  import gg_pkg::*;
  import gg_qm_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int NUM_CELLS = 16;
  localparam int FRAMES = NUM_CELLS - 1;
  localparam int CYCLES = 3000;

  logic clk = 1'b0;
  logic frame_valid;
  gg_item_t item_free;
  logic [19:0] elig_ahead;
  logic [3:0] now_step;
  logic cmd_valid;
  gg_cmd_t cmd;
  logic [CELL_W:0] free_cells;
  logic disc_ready;
  logic [NUM_PORTS-1:0] deq_valid;
  gg_deq_t [NUM_PORTS-1:0] deq;

  logic [3:0] first;
  logic [3:0] second;
  logic [1:0] port;

  always #5 clk = ~clk;

  formal_qm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_harness (
      .clk        (clk),
      .frame_valid(frame_valid),
      .item_free  (item_free),
      .elig_ahead (elig_ahead),
      .now_step   (now_step),
      .cmd_valid  (cmd_valid),
      .cmd        (cmd),
      .free_cells (free_cells),
      .disc_ready (disc_ready),
      .deq_valid  (deq_valid),
      .deq        (deq),
      .first      (first),
      .second     (second),
      .port       (port)
  );

  int setup_cycles;

  // Tracked pair in a shaped or a FIFO queue; with hold, no dequeue until every
  // frame is in, so the watched class fills and admission refuses copies
  bit shaped;
  bit hold;
  gg_item_t first_item;
  logic [19:0] first_ahead;

  task automatic drive();
    gg_head_t head;
    int c;
    frame_valid = 1'b0;
    cmd_valid = 1'b0;
    item_free = '0;
    cmd = '0;
    elig_ahead = 20'($urandom_range(20'hf_ffff));
    now_step = 4'($urandom_range(15));
    free_cells = hold ? '0 : (CELL_W + 1)'($urandom_range(NUM_CELLS, NUM_CELLS / 2));
    disc_ready = $urandom_range(3) != 0;

    // Shaped queue map first, then frames
    if (setup_cycles > 0) begin
      setup_cycles--;
      cmd_valid = 1'b1;
      cmd.op = CMD_WRITE;
      cmd.table_id = TBL_SQ_MAP;
      cmd.index = CMD_INDEX_W'($urandom_range(NUM_PORTS * 8 - 1));
      cmd.data[SQ_W-1:0] = SQ_W'($urandom_range(3));
    end else if (u_harness.seq_q < (CELL_W + 1)'(FRAMES) && !u_harness.frame_last_q &&
        $urandom_range(3) == 0) begin
      frame_valid = 1'b1;
      item_free.eof.port = PORT_W'($urandom_range(NUM_PORTS - 1));
      item_free.eof.cell_cnt = 8'($urandom_range(4, 1));
      item_free.eof.len = LEN_W'($urandom_range(512, 64));
      item_free.eof.drop = $urandom_range(7) == 0 ? DROP_RED : DROP_NONE;
      item_free.fwd.dst_mask = MAX_PORTS'($urandom_range(15));
      item_free.fwd.rx_prio = 3'($urandom_range(7));
      item_free.fwd.prio = $urandom_range(1) ? 3'($urandom_range(6, 5)) : 3'($urandom_range(7));
      if (hold) begin
        item_free.fwd.dst_mask[port] = 1'b1;
        item_free.fwd.prio = shaped ? 3'(ATS_CLASS_LO) : 3'd0;
      end
      if (u_harness.seq_q == (CELL_W + 1)'(first)) begin
        item_free.eof.drop = DROP_NONE;
        item_free.fwd.dst_mask[port] = 1'b1;
        item_free.fwd.prio = shaped ? 3'($urandom_range(6, 5)) : 3'($urandom_range(4));
        first_item = item_free;
        first_ahead = elig_ahead;
      end
      if (u_harness.seq_q == (CELL_W + 1)'(second)) begin
        item_free.eof.drop = DROP_NONE;
        item_free.eof.port = first_item.eof.port;
        item_free.fwd.dst_mask[port] = 1'b1;
        item_free.fwd.rx_prio = first_item.fwd.rx_prio;
        item_free.fwd.prio = first_item.fwd.prio;
        // An E no earlier than the first frame's, so that p_elig_order has a case
        elig_ahead = 20'($urandom_range(20'hf_ffff, first_ahead));
      end
    end

    // Dequeue a valid head of a random class
    for (int p = 0; p < NUM_PORTS; p++) begin
      deq_valid[p] = 1'b0;
      deq[p] = '0;
      c = $urandom_range(NUM_CLASSES - 1);
      head = u_harness.head[p][c];
      if (head.valid && u_harness.deq_age_q[p] >= 3'(QM_HEAD_LAT - 1) &&
          !(hold && u_harness.seq_q < (CELL_W + 1)'(FRAMES)) &&
          $urandom_range(1) == 0) begin
        deq_valid[p] = 1'b1;
        deq[p].tclass = gg_class_t'(c);
        deq[p].shaped_queue = head.shaped_queue;
      end
    end
  endtask

  int copies_out;
  int copies_admitted;

  always @(posedge clk) begin
    copies_out <= copies_out + $countones(u_harness.copy_valid);
  end

  initial begin
    int a;
    int b;
    a = $urandom_range(FRAMES - 2);
    b = $urandom_range(FRAMES - 1, a + 1);
    first = 4'(a);
    second = 4'(b);
    port = 2'($urandom_range(NUM_PORTS - 1));
    shaped = !$test$plusargs("fifo");
    hold = $test$plusargs("hold");
    first_item = '0;
    first_ahead = '0;
    copies_out = 0;
    setup_cycles = 8;
    frame_valid = 1'b0;
    item_free = '0;
    elig_ahead = '0;
    now_step = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    free_cells = (CELL_W + 1)'(NUM_CELLS);
    disc_ready = 1'b1;
    deq_valid = '0;
    deq = '0;
    wait (u_harness.qm_init_done);
    repeat (CYCLES) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    frame_valid = 1'b0;
    deq_valid = '0;
    repeat (20) @(negedge clk);

    // Every admitted copy left exactly once
    copies_admitted = 0;
    for (int f = 0; f < FRAMES; f++) begin
      if (!u_harness.u_shadow.decided_q[f]) begin
        $error("frame %0d never passed admission", f);
      end
      copies_admitted += $countones(u_harness.u_shadow.admitted_q[f]);
    end
    if (copies_out != copies_admitted) begin
      $error("%0d copies admitted, %0d dequeued", copies_admitted, copies_out);
    end
    $display("frames %0d, copies admitted %0d, dequeued %0d", FRAMES, copies_admitted, copies_out);
    // Scenarios this run must have reached
    u_harness.u_shadow.report_covers();
    if (!hold && (shaped ? u_harness.u_shadow.c_second_shaped_hits :
        u_harness.u_shadow.c_second_fifo_hits) == 0) begin
      $error("the tracked pair never left one queue in turn");
    end
    if (u_harness.u_shadow.c_multicast_copy_hits == 0) begin
      $error("no copy of a multicast frame left the watched port");
    end
    if (hold && u_harness.u_shadow.c_refused_hits == 0) begin
      $error("admission refused no copy for the watched port");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (CYCLES + 10000));
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
