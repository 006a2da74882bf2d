// Testbench of the merge inside gg_psfp, checked against the merge order of the specification
module tb_psfp_merge;
  import gg_pkg::*;
  import gg_psfp_pkg::*;

  parameter int NUM_PORTS = 13;
  parameter logic [MAX_PORTS-1:0] PMAC_PORTS = PMAC_PORTS_10G;

  localparam int NUM_PMAC = $countones(PMAC_PORTS);
  localparam int NUM_SRC = NUM_PORTS + NUM_PMAC;
  localparam longint INCR = 204800;
  localparam int LKP_DELAY = 6;

  // Figures of the specification. A receive interface queues up to four
  // records, the merge four more per source and four commits, and it starts
  // with 32 credits.
  localparam int RX_RECORDS = 4;
  localparam int MERGE_RECORDS = 4;
  localparam int MERGE_COMMITS = 4;
  localparam int CREDITS = 32;
  localparam int WORST_ENTRIES = NUM_SRC * (RX_RECORDS + MERGE_RECORDS) + MERGE_COMMITS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string test_name;
  int watchdog;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Time
  gg_time_t tb_now;
  gg_ptp_time_t tb_ptp_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_now <= '0;
      tb_ptp_now <= '0;
    end else begin
      tb_now <= tb_now + TIME_W'(INCR);
      tb_ptp_now <= tb_ptp_now + PTP_TIME_W'(INCR);
    end
  end

  // Device under test
  logic psfp_init_done;
  logic [NUM_SRC-1:0] rx_psfp_last;
  logic [NUM_SRC-1:0] rx_psfp_eof_valid;
  logic [NUM_SRC-1:0] psfp_rx_eof_ready;
  gg_eof_t [NUM_SRC-1:0] rx_psfp_eof;
  logic csr_psfp_cmd_valid;
  logic psfp_csr_cmd_ready;
  gg_cmd_t csr_psfp_cmd;
  gg_item_t psfp_lkp_item;
  gg_item_t lkp_psfp_item;
  gg_item_t psfp_ats_item;
  logic qm_psfp_credit;
  psfp_stage_t psfp_frer_stage;
  psfp_stage_t frer_psfp_stage;
  gg_rsp_t psfp_csr_rsp;

  gg_psfp #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SRC   (NUM_SRC),
      .PMAC_PORTS(PMAC_PORTS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .psfp_init_done     (psfp_init_done),
      .tb_now             (tb_now),
      .tb_ptp_now         (tb_ptp_now),
      .rx_psfp_last       (rx_psfp_last),
      .rx_psfp_eof_valid  (rx_psfp_eof_valid),
      .psfp_rx_eof_ready  (psfp_rx_eof_ready),
      .rx_psfp_eof        (rx_psfp_eof),
      .csr_psfp_cmd_valid (csr_psfp_cmd_valid),
      .psfp_csr_cmd_ready (psfp_csr_cmd_ready),
      .csr_psfp_cmd       (csr_psfp_cmd),
      .psfp_lkp_item      (psfp_lkp_item),
      .lkp_psfp_item      (lkp_psfp_item),
      .psfp_ats_item      (psfp_ats_item),
      .qm_psfp_credit     (qm_psfp_credit),
      .psfp_frer_stage    (psfp_frer_stage),
      .frer_psfp_stage    (frer_psfp_stage),
      .frer_psfp_stream_en(1'b0),
      .csr_cut_cfg        ('0),
      .psfp_csr_rsp       (psfp_csr_rsp)
  );

  // Lookup and FRER stand-ins, plain delays
  gg_item_t lkp_pipe_q[LKP_DELAY];
  psfp_stage_t frer_pipe_q[FRER_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LKP_DELAY; i++) lkp_pipe_q[i] <= '0;
      for (int i = 0; i < FRER_LAT; i++) frer_pipe_q[i] <= '0;
    end else begin
      lkp_pipe_q[0] <= psfp_lkp_item;
      for (int i = 1; i < LKP_DELAY; i++) lkp_pipe_q[i] <= lkp_pipe_q[i-1];
      frer_pipe_q[0] <= psfp_frer_stage;
      for (int i = 1; i < FRER_LAT; i++) frer_pipe_q[i] <= frer_pipe_q[i-1];
    end
  end

  assign lkp_psfp_item   = lkp_pipe_q[LKP_DELAY-1];
  assign frer_psfp_stage = frer_pipe_q[FRER_LAT-1];

  // Sources. Source s below NUM_PORTS is port s, and source NUM_PORTS + i the
  // pMAC interface of the i-th preemption port.
  function automatic int source_port(int source);
    int seen = 0;
    if (source < NUM_PORTS) return source;
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (PMAC_PORTS[p]) begin
        if (seen == source - NUM_PORTS) return p;
        seen++;
      end
    end
    return -1;
  endfunction

  // Merge order within one cycle: ascending port, eMAC ahead of pMAC
  function automatic int order_key(int source);
    return 2 * source_port(source) + int'(source >= NUM_PORTS);
  endfunction

  // Items are told apart by a serial number, in len for a frame and in the
  // index of a commit
  typedef struct {
    bit commit;
    int serial;
    int entry;
  } expect_t;

  gg_eof_t rx_queue[NUM_SRC][$];
  expect_t expected[$];
  int serial = 0;
  int entries = 0;
  int entries_open = 0;
  int entries_peak = 0;
  int entry_left[int];
  int frames_seen = 0;
  int commits_seen = 0;
  int credits_owed = 0;
  bit credits_on = 1'b0;

  // One cycle of stimulus, driven at the falling edge and taken at the next
  // rising edge. Records pulsed in this cycle are offered from the next.
  task automatic step(bit [NUM_SRC-1:0] pulse, bit commit);
    int order[$];
    @(negedge clk);

    for (int s = 0; s < NUM_SRC; s++) begin
      rx_psfp_eof_valid[s] = rx_queue[s].size() != 0;
      rx_psfp_eof[s] = rx_psfp_eof_valid[s] ? rx_queue[s][0] : '0;
    end
    #0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (rx_psfp_eof_valid[s] && psfp_rx_eof_ready[s]) void'(rx_queue[s].pop_front());
    end

    qm_psfp_credit = credits_on && credits_owed != 0;
    if (qm_psfp_credit) credits_owed--;

    // Pulses, held back as the receive unit's tready would be
    for (int s = 0; s < NUM_SRC; s++) begin
      if (pulse[s]) begin
        check(rx_queue[s].size() < RX_RECORDS, $sformatf("source %0d pulsed with a full queue", s));
        order.push_back(s);
      end
    end
    order.sort() with (order_key(item));
    rx_psfp_last = pulse;
    foreach (order[i]) begin
      gg_eof_t record;
      record = '0;
      record.port = PORT_W'(source_port(order[i]));
      record.pmac = order[i] >= NUM_PORTS;
      record.len = LEN_W'(serial);
      record.t_eof = tb_now;
      rx_queue[order[i]].push_back(record);
      expected.push_back('{commit: 1'b0, serial: serial, entry: entries});
      serial++;
    end

    csr_psfp_cmd_valid = commit;
    csr_psfp_cmd = '0;
    if (commit) begin
      check(psfp_csr_cmd_ready, "commit refused");
      csr_psfp_cmd.op = CMD_WRITE;
      csr_psfp_cmd.table_id = TBL_VLAN;
      csr_psfp_cmd.index = CMD_INDEX_W'(serial);
      expected.push_back('{commit: 1'b1, serial: serial, entry: entries});
      serial++;
    end

    if (order.size() != 0 || commit) begin
      entry_left[entries] = order.size() + int'(commit);
      entries++;
      entries_open++;
      if (entries_open > entries_peak) entries_peak = entries_open;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step('0, 1'b0);
  endtask

  // Issued items against the expected order
  always @(negedge clk) begin
    bit is_commit;
    int got;
    expect_t head;
    if (rst_n && psfp_lkp_item.kind inside {ITEM_FRAME, ITEM_CMD}) begin
      is_commit = psfp_lkp_item.kind == ITEM_CMD;
      got = is_commit ? int'(psfp_lkp_item.cmd.index) : int'(psfp_lkp_item.eof.len);
      if (expected.size() == 0) begin
        check(0, $sformatf("unexpected %s %0d", is_commit ? "commit" : "frame", got));
      end else begin
        head = expected.pop_front();
        check(head.commit == is_commit && head.serial == got, $sformatf(
              "issued %s %0d, expected %s %0d",
              is_commit ? "commit" : "frame",
              got,
              head.commit ? "commit" : "frame",
              head.serial
              ));
        entry_left[head.entry]--;
        if (entry_left[head.entry] == 0) entries_open--;
      end
      if (is_commit) begin
        commits_seen++;
      end else begin
        frames_seen++;
        credits_owed++;
      end
    end
  end

  task automatic wait_drained(string what);
    int waited = 0;
    while (expected.size() != 0 && waited < watchdog) begin
      idle(1);
      waited++;
    end
    check(expected.size() == 0, $sformatf("%s: %0d items never issued", what, expected.size()));
  endtask

  // Worst case of the order FIFO. We spend every credit, so that no frame can
  // leave, and then pulse every source in cycles of its own until it holds
  // records in both queues, with each commit alone in its cycle as well. Then
  // the credits come back and everything must leave in merge order.
  task automatic test_fill();
    int sources[$];
    bit [NUM_SRC-1:0] pulse;

    credits_on = 1'b0;
    for (int k = 0; k < CREDITS; k++) begin
      pulse = '0;
      pulse[k%NUM_SRC] = 1'b1;
      step(pulse, 1'b0);
      idle(1);
    end
    wait_drained("credit spending");
    check(frames_seen == CREDITS, $sformatf("%0d frames before the stall", frames_seen));
    check(entries_open == 0, "entries open before the fill");
    entries_peak = 0;
    idle(20);

    for (int round = 0; round < RX_RECORDS + MERGE_RECORDS; round++) begin
      sources = {};
      for (int s = 0; s < NUM_SRC; s++) sources.push_back(s);
      sources.shuffle();
      foreach (sources[i]) begin
        pulse = '0;
        pulse[sources[i]] = 1'b1;
        step(pulse, 1'b0);
        if ($urandom_range(3) == 0) idle(1);
      end
      if (round % 2 == 1) step('0, 1'b1);
    end
    idle(50);
    check(frames_seen == CREDITS, "a frame left without a credit");
    check(entries_peak == WORST_ENTRIES, $sformatf(
          "order entries reached %0d, expected %0d", entries_peak, WORST_ENTRIES));
    for (int s = 0; s < NUM_SRC; s++) begin
      check(rx_queue[s].size() == RX_RECORDS, $sformatf(
            "source %0d holds %0d records upstream", s, rx_queue[s].size()));
    end

    credits_on = 1'b1;
    wait_drained("fill");
    check(commits_seen == MERGE_COMMITS, $sformatf("%0d commits issued", commits_seen));
    check(frames_seen == CREDITS + NUM_SRC * (RX_RECORDS + MERGE_RECORDS), $sformatf(
          "%0d frames issued", frames_seen));
  endtask

  initial begin
    rx_psfp_last = '0;
    rx_psfp_eof_valid = '0;
    rx_psfp_eof = '0;
    csr_psfp_cmd_valid = 1'b0;
    csr_psfp_cmd = '0;
    qm_psfp_credit = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fill";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 40000;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    wait (psfp_init_done);
    idle(8);

    case (test_name)
      "fill":  test_fill();
      default: check(0, $sformatf("unknown test %s", test_name));
    endcase

    idle(20);
    check(entries_open == 0, $sformatf("%0d entries left open", entries_open));
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #1;
    wait (cycle == longint'(watchdog) + 4 * INIT_MIN_CYCLES);
    $error("TEST FAILED: watchdog");
    $finish;
  end

endmodule
