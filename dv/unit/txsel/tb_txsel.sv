// Testbench of the selector's pMAC channel, with head and transmit models
module tb_txsel;
  import gg_pkg::*;
  import gg_tx_pkg::*;

  localparam int PORT = 8;
  localparam longint INCR = 204800;  // 3.125 ns
  localparam longint PTP_AHEAD_NS = 1000;
  localparam longint UNIT = 65536;  // one ns in time units
  localparam int RATE_MBPS = 10000;
  localparam int ACCEPT_CYCLES = 8;

  logic clk = 0;
  logic rst_n = 1;
  initial begin
    #1 rst_n = 0;
    #10 rst_n = 1;
  end
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  string test_name;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  // Local time, and gPTP time PTP_AHEAD_NS ahead of it at the same rate
  gg_time_t tb_now;
  logic [EPOCH_W-1:0] tb_epoch;
  gg_ptp_time_t tb_ptp_now;
  longint now_units;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_now <= '0;
      tb_epoch <= '0;
      tb_ptp_now <= PTP_TIME_W'(PTP_AHEAD_NS) << 16;
      now_units <= 0;
    end else begin
      {tb_epoch, tb_now} <= {tb_epoch, tb_now} + ETIME_W'(INCR);
      tb_ptp_now <= tb_ptp_now + PTP_TIME_W'(INCR);
      now_units <= now_units + INCR;
    end
  end
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic csr_dcmd_valid = 0;
  gg_cmd_t csr_dcmd = '0;
  gg_rsp_t txsel_csr_rsp;
  gg_head_t [NUM_CLASSES-1:0] heads;
  logic [1:0] deq_valid;
  gg_deq_t [1:0] deq;
  logic [1:0] ready;
  logic [1:0] started = '0;
  logic [1:0] dropped = '0;
  logic [1:0] busy = '0;
  gg_class_t [1:0] busy_class = '0;
  gg_etime_t [1:0] busy_end = '0;
  logic [1:0] start_valid;
  logic [1:0] start_drop;
  gg_etime_t [1:0] start_time;
  logic [1:0] start_bounded;
  gg_etime_t [1:0] start_latest;
  logic [1:0][TPB_W-1:0] tpb;
  logic preempt_active = 0;
  logic hold_req;
  logic hold_evt;

  gg_txsel #(
      .PORT_ID (PORT),
      .PMAC    (1'b1),
      .PMAC_SRC(13),
      .NUM_SRC (17)
  ) u_txsel (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tb_now                  (tb_now),
      .tb_epoch                (tb_epoch),
      .tb_ptp_now              (tb_ptp_now),
      .csr_dcmd_valid          (csr_dcmd_valid),
      .csr_dcmd                (csr_dcmd),
      .txsel_csr_rsp           (txsel_csr_rsp),
      .qm_txsel_head           (heads),
      .txsel_qm_deq_valid      (deq_valid[0]),
      .txsel_qm_deq            (deq[0]),
      .tx_txsel_ready          (ready[0]),
      .tx_txsel_started        (started[0]),
      .tx_txsel_dropped        (dropped[0]),
      .tx_txsel_busy           (busy[0]),
      .tx_txsel_busy_class     (busy_class[0]),
      .tx_txsel_busy_end       (busy_end[0]),
      .txsel_tx_start_valid    (start_valid[0]),
      .txsel_tx_start_drop     (start_drop[0]),
      .txsel_tx_start_time     (start_time[0]),
      .txsel_tx_start_bounded  (start_bounded[0]),
      .txsel_tx_start_latest   (start_latest[0]),
      .txsel_tx_tpb            (tpb[0]),
      .txsel_qm_deq_valid_p    (deq_valid[1]),
      .txsel_qm_deq_p          (deq[1]),
      .tx_txsel_ready_p        (ready[1]),
      .tx_txsel_started_p      (started[1]),
      .tx_txsel_dropped_p      (dropped[1]),
      .tx_txsel_busy_p         (busy[1]),
      .tx_txsel_busy_class_p   (busy_class[1]),
      .tx_txsel_busy_end_p     (busy_end[1]),
      .txsel_tx_start_valid_p  (start_valid[1]),
      .txsel_tx_start_drop_p   (start_drop[1]),
      .txsel_tx_start_time_p   (start_time[1]),
      .txsel_tx_start_bounded_p(start_bounded[1]),
      .txsel_tx_start_latest_p (start_latest[1]),
      .txsel_tx_tpb_p          (tpb[1]),
      .mm_preempt_active       (preempt_active),
      .mm_hold_req             (hold_req),
      .txsel_csr_hold_evt      (hold_evt)
  );

  // Head model. A dequeue pops the class at once and hides it for four
  // cycles, as gg_qm does on an idle unit. With stale_heads set it follows
  // the worst case of gg_qm instead: after a dequeue in cycle D the old heads
  // still show in D + 1 and D + 2 and read as not valid in D + 3, for every
  // class on an express dequeue and for the dequeued class on a preemptable
  // one. Each entry then has an id, and a dequeue names the head shown two
  // cycles before it. With hide_delay set, an express dequeue in cycle D
  // hides the dequeued class at once and the other heads only from
  // D + hide_delay, so they may be judged again before they vanish.
  int queue_len[NUM_CLASSES][$];
  int queue_id[NUM_CLASSES][$];
  int hidden[NUM_CLASSES];
  bit stale_heads = 0;
  int hide_cycles = 0;
  int hide_delay = 0;
  longint hide_from[NUM_CLASSES] = '{default: -1};
  longint hide_to[NUM_CLASSES] = '{default: -1};
  int next_id = 0;
  bit dequeued[int];
  int double_dequeues = 0;
  int blind_dequeues = 0;
  longint last_deq[NUM_CLASSES] = '{default: -100};
  int shown_id[NUM_CLASSES][4];
  longint deq_cycles[2][$];

  always @(posedge clk) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (deq_valid[ch]) deq_cycles[ch].push_back(cycle);
      if (deq_valid[ch] && stale_heads) begin
        automatic int c = deq[ch].tclass;
        automatic int id = shown_id[c][(cycle - 2) % 4];
        if (id < 0) begin
          $error("dequeue of class %0d on channel %0d without a valid head", c, ch);
          blind_dequeues++;
        end else if (dequeued.exists(id)) begin
          $error("entry %0d of class %0d dequeued twice", id, c);
          double_dequeues++;
        end else begin
          dequeued[id] = 1;
          if (queue_id[c].size() > 0 && queue_id[c][0] == id) begin
            void'(queue_id[c].pop_front());
            void'(queue_len[c].pop_front());
          end
        end
        for (int k = 0; k < NUM_CLASSES; k++) if (ch == 0 || k == c) last_deq[k] = cycle;
      end else if (deq_valid[ch]) begin
        automatic int c = deq[ch].tclass;
        if (queue_len[c].size() == 0) begin
          $error("dequeue of empty class %0d on channel %0d", c, ch);
          errors++;
        end else begin
          void'(queue_len[c].pop_front());
          void'(queue_id[c].pop_front());
        end
        hidden[c] = 4;
        for (int k = 0; k < NUM_CLASSES; k++) begin
          if (hide_cycles > 0 && (ch == 0 || k == c)) begin
            if (hide_delay == 0 || k == c) begin
              hidden[k] = hide_cycles;
            end else begin
              if (cycle > hide_to[k]) hide_from[k] = cycle + hide_delay;
              hide_to[k] = cycle + hide_cycles;
            end
          end
        end
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (hidden[c] > 0 && !(deq_valid[0] && deq[0].tclass == c) &&
          !(deq_valid[1] && deq[1].tclass == c))
        hidden[c]--;
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      automatic int id = (queue_id[c].size() > 0) ? queue_id[c][0] : -1;
      if (!stale_heads) begin
        if (hidden[c] != 0 || (cycle >= hide_from[c] && cycle <= hide_to[c])) id = -1;
      end else if (cycle == last_deq[c] + 1 || cycle == last_deq[c] + 2) begin
        id = shown_id[c][(cycle - 1) % 4];
      end else if (cycle == last_deq[c] + 3) begin
        id = -1;
      end
      shown_id[c][cycle % 4] = id;
      heads[c] = '0;
      heads[c].valid = id >= 0;
      heads[c].len = queue_len[c].size() > 0 ? LEN_W'(queue_len[c][0]) : '0;
    end
  end

  // Transmit model per channel. The first beat is offered accept_cycles
  // after the dequeue and accepted once the window opens, or the copy is
  // dropped when the latest start has passed. A stall holds it longer. With
  // shared_wire set, a first beat also waits until the other channel's frame
  // has left the wire, express first, as a merge without a FIFO would.
  typedef struct {
    longint deq_cycle;
    int channel;
    int tclass;
    int len;
    longint start;
    longint latest;
    bit bounded;
    bit sent;
    bit drop;
    longint start_units;
  } frame_t;

  frame_t frames[$];
  int pending_index[2] = '{-1, -1};
  bit quick_drop = 0;
  bit shared_wire = 0;
  int accept_cycles = ACCEPT_CYCLES;
  longint stall_until[2] = '{0, 0};
  gg_class_t deq_class_q[2];
  int head_len_at_deq[2];

  function automatic longint frame_units(int len, longint tpb_units);
    int bytes = (len < 60) ? 60 : len;
    return longint'(bytes + 24) * tpb_units;
  endfunction

  always @(posedge clk) begin
    automatic bit wire_taken = 0;
    for (int ch = 0; ch < 2; ch++) begin
      started[ch] <= 1'b0;
      dropped[ch] <= 1'b0;
      if (busy[ch] && now_units >= longint'(busy_end[ch])) busy[ch] <= 1'b0;
      if (deq_valid[ch]) begin
        deq_class_q[ch] = deq[ch].tclass;
        head_len_at_deq[ch] = int'(heads[deq[ch].tclass].len);
      end

      // Quick drop, in the cycle after the dequeue with ready kept high
      if (deq_valid[ch] && quick_drop) dropped[ch] <= 1'b1;
      if (start_valid[ch]) begin
        frame_t f;
        f.deq_cycle = cycle - 1;
        f.channel = ch;
        f.tclass = deq_class_q[ch];
        f.len = head_len_at_deq[ch];
        f.start = longint'(start_time[ch]);
        f.latest = longint'(start_latest[ch]);
        f.bounded = start_bounded[ch];
        f.drop = start_drop[ch];
        f.sent = 0;
        f.start_units = -1;
        if (quick_drop) f.drop = 1;
        frames.push_back(f);
        if (!quick_drop) pending_index[ch] = frames.size() - 1;
      end
      if (pending_index[ch] >= 0) begin
        automatic int i = pending_index[ch];
        if (cycle >= frames[i].deq_cycle + accept_cycles && cycle >= stall_until[ch] &&
            now_units >= frames[i].start && !(busy[ch] && now_units < longint'(busy_end[ch])) &&
            !(shared_wire && (wire_taken ||
              (busy[1-ch] && now_units < longint'(busy_end[1-ch]))))) begin
          if (frames[i].bounded && now_units + 4 * UNIT > frames[i].latest) begin
            dropped[ch] <= 1'b1;
            frames[i].drop = 1;
          end else begin
            started[ch] <= 1'b1;
            busy[ch] <= 1'b1;
            busy_class[ch] <= gg_class_t'(frames[i].tclass);
            busy_end[ch] <= gg_etime_t'(now_units + frame_units(frames[i].len, longint'(tpb[ch])));
            frames[i].sent = 1;
            frames[i].start_units = now_units;
            wire_taken = 1;
          end
          pending_index[ch] = -1;
        end
      end
    end
  end

  assign ready[0] = pending_index[0] < 0;
  assign ready[1] = pending_index[1] < 0;

  // Hold request trace
  longint hold_rises[$];
  longint hold_falls[$];
  int hold_events = 0;
  logic hold_prev = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (hold_req && !hold_prev) hold_rises.push_back(now_units);
      if (!hold_req && hold_prev) hold_falls.push_back(now_units);
      if (hold_evt) hold_events++;
      hold_prev <= hold_req;
    end
  end

  // Commands
  task automatic write_cmd(gg_table_e table_id, int index, logic [CMD_DATA_W-1:0] data);
    @(negedge clk);
    csr_dcmd_valid = 1'b1;
    csr_dcmd = '{op: CMD_WRITE, table_id: table_id, index: CMD_INDEX_W'(index), data: data};
    @(negedge clk);
    csr_dcmd_valid = 1'b0;
  endtask

  task automatic set_rate();
    gg_port_out_t e = '0;
    e.rate_mbps = 16'(RATE_MBPS);
    e.tx_enable = 1'b1;
    write_cmd(TBL_PORT_OUT, PORT, CMD_DATA_W'(e));
    repeat (40) @(negedge clk);
  endtask

  task automatic set_status(logic [NUM_CLASSES-1:0] preemptable);
    logic [CMD_DATA_W-1:0] e = '0;
    e[7:0] = preemptable;
    write_cmd(TBL_PREEMPT, PORT, e);
  endtask

  // Gate list with entry operations (0 SetGateStates, 1 hold, 2 release)
  task automatic set_list(int gates[], int ops[], longint intervals[], longint base_ns);
    logic [CMD_DATA_W-1:0] entry;
    longint cycle_ns = 0;
    foreach (gates[n]) begin
      entry = '0;
      entry[7:0] = 8'(gates[n]);
      entry[39:8] = 32'(intervals[n]);
      entry[41:40] = 2'(ops[n]);
      write_cmd(TBL_TAS_GCL, PORT * 64 + n, entry);
      cycle_ns += intervals[n];
    end
    entry = '0;
    entry[63:0] = 64'(base_ns);
    entry[95:64] = 32'(cycle_ns);
    entry[102:96] = 7'(gates.size());
    entry[110:103] = 8'hff;
    entry[111] = 1'b1;
    entry[112] = 1'b1;
    write_cmd(TBL_TAS, PORT, entry);
  endtask

  function automatic void expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endfunction

  // Guard band values of the specification, computed from the rate
  function automatic longint tpb_coarse_units();
    longint exact = (longint'(8000) * UNIT + RATE_MBPS - 1) / RATE_MBPS;
    return ((exact + 255) / 256) * 256;
  endfunction

  function automatic longint guard_units(int len);
    int bytes = (len + 4 < 60) ? 60 : len + 4;
    return longint'(bytes + 24) * tpb_coarse_units();
  endfunction

  localparam longint HOLD_UNITS = 50 * UNIT;

  // Committed and not started, per channel, from the dequeue to the model's
  // start or drop
  int commits[2] = '{0, 0};
  int both_pending_cycles = 0;
  int overlap_errors = 0;
  bit inactive_check = 0;
  logic [1:0] busy_since_deq = '0;

  always @(posedge clk) begin
    if (inactive_check && (deq_valid[0] || deq_valid[1])) begin
      if ((deq_valid[0] && deq_valid[1]) || busy_since_deq != '0) overlap_errors++;
    end
    for (int ch = 0; ch < 2; ch++) begin
      if (deq_valid[ch]) commits[ch]++;
      if (deq_valid[ch]) busy_since_deq[ch] <= 1'b1;
      else if (started[ch] || dropped[ch]) busy_since_deq[ch] <= 1'b0;
    end
    if (busy_since_deq == 2'b11) both_pending_cycles++;
  end

  function automatic void fill(int tclass, int count, int len);
    repeat (count) begin
      queue_len[tclass].push_back(len);
      queue_id[tclass].push_back(next_id++);
    end
  endfunction

  task automatic wait_idle(int limit);
    int waited = 0;
    while (waited < limit) begin
      bit empty = 1;
      for (int c = 0; c < NUM_CLASSES; c++) if (queue_len[c].size() != 0) empty = 0;
      if (empty && pending_index[0] < 0 && pending_index[1] < 0) break;
      @(negedge clk);
      waited++;
    end
    expect_true(waited < limit, "queues did not drain");
    repeat (400) @(negedge clk);
  endtask

  // Inactive: one selection over both channels, one frame at a time, strict
  // priority across channels
  task automatic test_inactive();
    int order[$];
    set_status(8'h02);
    repeat (4) @(negedge clk);
    inactive_check = 1;
    fill(1, 6, 200);
    fill(5, 6, 200);
    wait_idle(20000);
    inactive_check = 0;
    foreach (frames[i]) order.push_back(frames[i].tclass);
    expect_true(overlap_errors == 0, $sformatf(
                "%0d commits while a frame was committed and not started", overlap_errors));
    expect_true(frames.size() == 12, $sformatf("%0d frames, expected 12", frames.size()));
    foreach (frames[i]) begin
      expect_true(frames[i].channel == (frames[i].tclass == 1), $sformatf(
                  "class %0d frame on channel %0d", frames[i].tclass, frames[i].channel));
      // Class 5 wins every commit while it has a head, so all of it goes first
      if (i < 6)
        expect_true(frames[i].tclass == 5, $sformatf(
                    "frame %0d is class %0d, class 5 expected first", i, frames[i].tclass));
    end
    expect_true(hold_rises.size() == 0, "hold request rose while inactive");
  endtask

  // Active: the express channel commits while the pMAC has a frame committed
  // and stalled
  task automatic test_active();
    int express_during_stall = 0;
    longint stall_end;
    set_status(8'h02);
    preempt_active = 1;
    repeat (8) @(negedge clk);
    fill(1, 3, 1500);
    stall_until[1] = cycle + 400;
    stall_end = stall_until[1];
    fill(5, 4, 100);
    wait_idle(40000);
    foreach (frames[i]) begin
      if (frames[i].channel == 0 && frames[i].deq_cycle < stall_end) express_during_stall++;
      expect_true(frames[i].channel == (frames[i].tclass == 1), $sformatf(
                  "class %0d frame on channel %0d", frames[i].tclass, frames[i].channel));
    end
    expect_true(
        express_during_stall == 4, $sformatf(
        "%0d express frames committed during the pMAC stall, expected 4", express_during_stall));
    expect_true(both_pending_cycles > 0, "the channels never had frames committed at once");
    expect_true(commits[1] == 3 && commits[0] == 4, $sformatf(
                "commits %0d express, %0d preemptable", commits[0], commits[1]));
  endtask

  // Binding: class 2 turns express while its pMAC frame is stalled. Its next
  // frame is committed on the express channel only after the pMAC frame has
  // started and its estimated end has passed.
  task automatic test_binding();
    longint free_units = -1;
    int first_express = -1;
    set_status(8'h04);
    preempt_active = 1;
    repeat (8) @(negedge clk);
    stall_until[1] = cycle + 300;
    fill(2, 1, 1500);
    while (frames.size() == 0) @(negedge clk);
    set_status(8'h00);
    fill(2, 3, 1500);
    wait_idle(40000);
    foreach (frames[i]) begin
      if (frames[i].channel == 1)
        free_units = frames[i].start_units + frame_units(frames[i].len, longint'(tpb[1]));
      if (frames[i].channel == 0 && first_express < 0) first_express = i;
    end
    expect_true(frames.size() == 4 && frames[0].channel == 1, "first class 2 frame not on pMAC");
    expect_true(first_express == 1, "class 2 did not move to the express channel");
    for (int i = 1; i < frames.size(); i++)
      expect_true(frames[i].channel == 0, $sformatf("frame %0d stayed on the pMAC", i));
    if (first_express > 0)
      expect_true(longint'(frames[first_express].deq_cycle) * INCR >= free_units, $sformatf(
                  "express commit at %0d ns before the pMAC frame left the wire at %0d ns",
                  frames[first_express].deq_cycle * INCR / UNIT,
                  free_units / UNIT
                  ));
  endtask

  // Hold and release. Entry 0 opens class 1, entry 1 holds with class 5
  // open, entry 2 releases and opens release_gates. With preemption active
  // the hold request follows entries 1 and 2, and a class 1 frame that does
  // not fit before the hold is committed only when class 1 is open at the
  // release, with its latest start taken from its close after the release.
  task automatic test_hold(int release_gates, bit active);
    int gates[] = '{8'h02, 8'h20, release_gates};
    int ops[] = '{0, 1, 2};
    longint intervals[] = '{10500, 3000, 6500};
    longint hold_at = intervals[0];
    longint release_at = intervals[0] + intervals[1];
    longint base_ns = 20000;
    longint cycle_ns = 20000;
    int relaxed = 0;
    int plain = 0;
    int cut = 0;
    int cycles_seen;
    set_status(8'h02);
    preempt_active = active;
    set_list(gates, ops, intervals, base_ns);
    fill(1, 120, 1500);
    fill(5, 40, 300);
    repeat (32000) @(negedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      queue_len[c].delete();
      queue_id[c].delete();
    end
    repeat (1000) @(negedge clk);

    // Each class 1 window must match the plain rule against the next hold or
    // the release rule against its release, within the nanosecond that the
    // gPTP fraction adds. A commit is checked against the hold that follows
    // it and, when it falls in or just after a hold entry, that entry too.
    foreach (frames[i]) begin
      longint deq_ptp, pos, cycle_start, guard, got;
      longint open_after = (release_gates & 8'h02) ? intervals[2] + intervals[0] : 0;
      bit matched = 0;
      bit is_release = 0;
      if (frames[i].tclass != 1 || frames[i].drop) continue;
      deq_ptp = longint'(frames[i].deq_cycle) * INCR / UNIT + PTP_AHEAD_NS;
      // Before the list starts every gate is open and nothing is bounded
      if (deq_ptp < base_ns + 100) continue;
      pos = (deq_ptp - base_ns) % cycle_ns;
      cycle_start = deq_ptp - pos;
      guard = guard_units(frames[i].len);
      got = frames[i].latest;
      for (int k = -1; k <= 1; k++) begin
        longint hold_ptp = cycle_start + k * cycle_ns + hold_at;
        longint plain_units = (hold_ptp - PTP_AHEAD_NS) * UNIT - HOLD_UNITS - guard;
        longint release_units = (hold_ptp + 3000 - PTP_AHEAD_NS + open_after) * UNIT -
            HOLD_UNITS - guard;
        if (deq_ptp > hold_ptp + 3000 + 100 || deq_ptp + cycle_ns < hold_ptp) continue;
        if (got >= plain_units - UNIT && got <= plain_units + UNIT) matched = 1;
        if (active && open_after != 0 && got >= release_units - UNIT &&
            got <= release_units + UNIT) begin
          matched = 1;
          is_release = 1;
          if (frames[i].sent && frames[i].start_units < (hold_ptp - PTP_AHEAD_NS) * UNIT &&
              frames[i].start_units + frame_units(
                  frames[i].len, longint'(tpb[1])
              ) > (hold_ptp - PTP_AHEAD_NS) * UNIT)
            cut++;
        end
      end
      expect_true(frames[i].bounded, "class 1 window unbounded");
      expect_true(matched, $sformatf(
                  "class 1 frame committed at gPTP %0d ns: latest %0d ns", deq_ptp, got / UNIT));
      if (is_release) relaxed++;
      else if (matched) plain++;
    end

    cycles_seen = 0;
    foreach (hold_rises[i]) begin
      longint rise_ptp = hold_rises[i] / UNIT + PTP_AHEAD_NS;
      longint offset = (rise_ptp - base_ns) % cycle_ns;
      expect_true(offset >= hold_at && offset <= hold_at + 20, $sformatf(
                  "hold rose %0d ns into the cycle, expected %0d ns plus 4 cycles", offset, hold_at
                  ));
      cycles_seen++;
    end
    foreach (hold_falls[i]) begin
      longint fall_ptp = hold_falls[i] / UNIT + PTP_AHEAD_NS;
      longint offset = (fall_ptp - base_ns) % cycle_ns;
      expect_true(
          offset >= release_at && offset <= release_at + 20, $sformatf(
          "hold fell %0d ns into the cycle, expected %0d ns plus 4 cycles", offset, release_at));
    end
    expect_true(hold_events == hold_rises.size(), $sformatf(
                "%0d hold events for %0d rises", hold_events, hold_rises.size()));
    if (active) begin
      expect_true(hold_rises.size() >= 4, $sformatf("%0d hold rises", hold_rises.size()));
      if (release_gates & 8'h02) begin
        // The wire model only ever runs late, so a release-rule frame may
        // still end before the hold in this model. Crossings are reported.
        expect_true(relaxed > 0, "no release-rule commit with class 1 open at the release");
      end else begin
        expect_true(relaxed == 0, "release-rule commit with class 1 closed at the release");
      end
    end else begin
      expect_true(hold_rises.size() == 0, "hold request rose while inactive");
    end
    expect_true(plain > 0, "no class 1 frame took the plain window");
    $display("hold test: %0d plain, %0d release-rule commits, %0d across the hold, %0d holds",
             plain, relaxed, cut, hold_rises.size());
  endtask

  // Commit gap. Every frame of two classes on one channel is dropped in the
  // cycle after its dequeue, so only the dequeue spacing of QM_HEAD_LAT + 2
  // cycles keeps a commit off the stale heads that gg_qm may show.
  task automatic test_commit_gap(int ch);
    localparam int SPACING = QM_HEAD_LAT + 2;
    int low = ch ? 1 : 3;
    int high = ch ? 2 : 4;
    int total = 0;
    int close = 0;
    set_status(ch ? 8'h06 : 8'h00);
    preempt_active = 1;
    stale_heads = 1;
    quick_drop = 1;
    repeat (8) @(negedge clk);
    fill(low, 8, 64);
    fill(high, 8, 64);
    wait_idle(4000);
    for (int i = 1; i < deq_cycles[ch].size(); i++)
      if (deq_cycles[ch][i] - deq_cycles[ch][i-1] < SPACING) begin
        $error("dequeues in cycles %0d and %0d on channel %0d", deq_cycles[ch][i-1],
               deq_cycles[ch][i], ch);
        close++;
      end
    foreach (dequeued[id]) total++;
    expect_true(close == 0, $sformatf("%0d dequeues closer than %0d cycles", close, SPACING));
    expect_true(double_dequeues == 0, $sformatf("%0d entries dequeued twice", double_dequeues));
    expect_true(blind_dequeues == 0, $sformatf("%0d dequeues without a head", blind_dequeues));
    expect_true(total == 16, $sformatf("%0d entries dequeued, expected 16", total));
    expect_true(deq_cycles[ch].size() == 16 && deq_cycles[1-ch].size() == 0, $sformatf(
                "%0d dequeues on channel %0d, %0d on the other, expected 16 and 0",
                deq_cycles[ch].size(), ch, deq_cycles[1-ch].size()));
  endtask

  // Frames sent from index first on, in start order, must follow each other
  // on the wire without a gap of a cycle or more
  task automatic check_back_to_back(int first, int expected, string mode);
    frame_t sent[$];
    int gaps = 0;
    longint largest = 0;
    for (int i = first; i < frames.size(); i++) if (frames[i].sent) sent.push_back(frames[i]);
    sent.sort(f) with (f.start_units);
    foreach (sent[k]) begin
      if (k > 0) begin
        longint prev_end = sent[k-1].start_units +
            frame_units(sent[k-1].len, longint'(tpb[sent[k-1].channel]));
        if (sent[k].start_units - prev_end > largest) largest = sent[k].start_units - prev_end;
        if (sent[k].start_units - prev_end >= INCR) begin
          gaps++;
          if (gaps <= 4)
            $display("%s: gap of %0d ns before frame %0d (class %0d)", mode,
                     (sent[k].start_units - prev_end) / UNIT, k, sent[k].tclass);
        end
      end
    end
    expect_true(sent.size() == expected, $sformatf("%s: %0d frames sent, expected %0d", mode,
                                                   sent.size(), expected));
    expect_true(gaps == 0, $sformatf("%s: %0d gaps on the wire", mode, gaps));
    $display("%s: %0d frames, largest gap %0d ps", mode, sent.size(), largest * 1000 / UNIT);
  endtask

  // Line rate. 64-byte frames (60 bytes without FCS) wait on an express and
  // a preemptable class, and the transmit path offers each first beat 15
  // cycles after the commit, two more than gg_tx takes for an unedited frame
  // at the top level. Every frame must start as the one ahead leaves the
  // wire: with preemption inactive, and active with either class alone and
  // with both.
  task automatic line_rate_run(int express, int preempt, string mode);
    int first = frames.size();
    fill(5, express, 60);
    fill(1, preempt, 60);
    wait_idle(20000);
    check_back_to_back(first, express + preempt, mode);
  endtask

  task automatic test_line_rate();
    accept_cycles = 14;
    shared_wire = 1;
    set_status(8'h02);
    repeat (4) @(negedge clk);
    line_rate_run(24, 24, "inactive");
    preempt_active = 1;
    repeat (8) @(negedge clk);
    line_rate_run(24, 0, "active, express");
    line_rate_run(0, 24, "active, preemptable");
    line_rate_run(24, 24, "active, both");
  endtask

  // Shaper behind hidden heads. Class 3 is shaped at 2.5 Gb/s and has a
  // backlog, and class 7 sends bursts of 20 frames every 10 us. After every
  // express dequeue the head model hides every head for 18 cycles, close to
  // the worst case of gg_qm with 17 dequeue sources. Class 3 earns credit
  // while each burst blocks it, although its head is hidden most of that
  // time, so over whole burst periods it must get its idle slope.
  task automatic write_cbs(int tclass, real idle_gbps, int hi_bits, int lo_bits);
    logic [CMD_DATA_W-1:0] e = '0;
    e[31:0] = 32'(longint'(idle_gbps * 3.125 * 65536.0));
    e[63:32] = 32'(longint'((idle_gbps - 10.0) * 3.125 * 65536.0));
    e[95:64] = 32'(hi_bits);
    e[127:96] = 32'(lo_bits);
    e[128] = 1'b1;
    write_cmd(TBL_CBS, PORT * 8 + tclass, e);
  endtask

  task automatic test_cbs_hidden();
    localparam int PERIODS = 12;
    localparam int PERIOD_CYCLES = 3200;
    int count = 0;
    longint from_units;
    longint to_units;
    real gbps;
    shared_wire = 1;
    hide_cycles = 18;
    write_cbs(3, 2.5, 20000, -20000);
    repeat (4) @(negedge clk);
    fill(3, 400, 200);
    repeat (2000) @(negedge clk);
    from_units = now_units;
    repeat (PERIODS) begin
      fill(7, 20, 200);
      repeat (PERIOD_CYCLES) @(negedge clk);
    end
    to_units = now_units;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      queue_len[c].delete();
      queue_id[c].delete();
    end
    repeat (1000) @(negedge clk);

    foreach (frames[i])
      if (frames[i].sent && frames[i].tclass == 3 && frames[i].start_units >= from_units &&
          frames[i].start_units < to_units)
        count++;
    gbps = count * 224.0 * 8.0 / (real'(to_units - from_units) / UNIT);
    $display("class 3 behind class 7 bursts: %0d frames, %.3f Gb/s (idle slope 2.5)", count, gbps);
    // Above the slope only by the credit that the window starts with, at
    // most hi_credit and one frame
    expect_true(gbps >= 0.97 * 2.5 && count * 224.0 * 8.0 <=
                2.5 * (real'(to_units - from_units) / UNIT) + 20000.0 + 224.0 * 8.0, $sformatf(
                "class 3 at %.3f Gb/s, idle slope 2.5 Gb/s", gbps));
  endtask

  // Shaper behind a hidden winner. A shaped class with a backlog is the
  // selector's choice without a commit when an express dequeue of another
  // class hides its head for 18 cycles, and it was never dequeued, so it
  // waits all along and earns the idle slope from its first head. Express:
  // class 3 is express and class 7 frames win every commit, each dequeue
  // hiding class 7 at once and the other heads from three cycles later, so
  // class 3 is judged again in between. pMAC: class 1 is preemptable and
  // backlogged behind a class 2 frame that the pMAC model stalls, and class 5
  // frames are dequeued on the express channel. Afterwards the shaped class
  // must spend all it earned up to the end of a window.
  task automatic test_cbs_hidden_wait(bit express);
    localparam int STALL_CYCLES = 3000;
    localparam int WINDOW_CYCLES = 3000;
    localparam int BURST_FRAMES = 100;
    localparam int LEN = 200;
    localparam real IDLE_GBPS = 2.5;
    int shaped = express ? 3 : 1;
    int burst_class = express ? 7 : 5;
    real frame_bits = real'(LEN + 24) * 8.0;
    int burst_sent = 0;
    int count = 0;
    longint valid_units;
    longint release_units;
    longint end_units;
    longint last_burst_units = 0;
    real earned_bits;
    real expected;
    hide_cycles = 18;
    if (express) begin
      hide_delay = 3;
    end else begin
      set_status(8'h06);
      preempt_active = 1;
    end
    write_cbs(shaped, IDLE_GBPS, 200000, -200000);
    repeat (8) @(negedge clk);

    // Backlog, burst and, on the pMAC, the stalled frame ahead
    if (!express) begin
      stall_until[1] = cycle + STALL_CYCLES;
      fill(2, 1, LEN);
      while (frames.size() == 0) @(negedge clk);
      @(negedge clk);
    end
    fill(burst_class, BURST_FRAMES, 60);
    @(negedge clk);
    fill(shaped, 200, LEN);
    @(negedge clk);
    valid_units = now_units;

    if (express) begin
      while (queue_len[burst_class].size() != 0) @(negedge clk);
    end else begin
      while (cycle < stall_until[1]) @(negedge clk);
    end
    release_units = now_units;
    repeat (WINDOW_CYCLES) @(negedge clk);
    end_units = now_units;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      queue_len[c].delete();
      queue_id[c].delete();
    end
    repeat (1000) @(negedge clk);

    foreach (frames[i]) begin
      if (frames[i].sent && frames[i].tclass == burst_class) begin
        burst_sent++;
        if (frames[i].start_units > last_burst_units) last_burst_units = frames[i].start_units;
      end
      if (frames[i].sent && frames[i].tclass == shaped && frames[i].start_units < end_units)
        count++;
      if (!express && frames[i].sent && frames[i].tclass == shaped)
        expect_true(frames[i].start_units >= release_units, $sformatf(
                    "class 1 frame started at %0d ns, before the pMAC stall ended at %0d ns",
                    frames[i].start_units / UNIT, release_units / UNIT));
    end
    expect_true(burst_sent == BURST_FRAMES && last_burst_units < release_units + 100 * UNIT,
                $sformatf("%0d class %0d frames, the last at %0d ns, expected %0d by %0d ns",
                          burst_sent, burst_class, last_burst_units / UNIT, BURST_FRAMES,
                          release_units / UNIT + 100));

    // Every frame costs its wire bits against the idle slope earned from the
    // first head to the window end. The last start may come with credit down
    // to -24 cycles of idle slope, and every frame may cost one more cycle.
    earned_bits = IDLE_GBPS * real'(end_units - valid_units) / UNIT;
    expected = earned_bits / frame_bits;
    $display("class %0d: %0d frames, %.1f expected from %.0f bits earned", shaped, count,
             expected, earned_bits);
    expect_true(real'(count) >= expected - 2.0 && real'(count) <= expected + 1.0, $sformatf(
                "class %0d sent %0d frames, expected %.1f", shaped, count, expected));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "inactive";
    @(posedge rst_n);
    repeat (4) @(negedge clk);
    set_rate();
    case (test_name)
      "inactive": test_inactive();
      "active": test_active();
      "binding": test_binding();
      "hold_release": test_hold(8'h02, 1'b1);
      "hold_closed": test_hold(8'h04, 1'b1);
      "hold_inactive": test_hold(8'h02, 1'b0);
      "commit_gap": test_commit_gap(1);
      "commit_gap_express": test_commit_gap(0);
      "line_rate": test_line_rate();
      "cbs_hidden": test_cbs_hidden();
      "cbs_hidden_wait": test_cbs_hidden_wait(1'b1);
      "cbs_hidden_wait_pmac": test_cbs_hidden_wait(1'b0);
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $error("TEST FAILED: watchdog");
    $finish;
  end

endmodule
