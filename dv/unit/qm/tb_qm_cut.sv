// Cut-through frames through the queue manager, checked against the queues section
module tb_qm_cut;
  import gg_pkg::*;
  import gg_qm_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int NUM_CELLS = 64;
  localparam int NUM_SRC = NUM_PORTS;
  localparam int MAX_LEN = 1518;
  localparam int BOUND_CELLS = 12;
  localparam int BOUND_LEN = MAX_LEN + CUT_TAG_GROWTH;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic qm_init_done;
  gg_time_t tb_now;
  gg_cfg_t csr_qm_cfg;
  logic csr_dcmd_valid;
  gg_cmd_t csr_dcmd;
  gg_rsp_t qm_csr_rsp;
  gg_item_t ats_qm_item;
  logic qm_psfp_credit;
  logic qm_bm_disc_valid;
  logic bm_qm_disc_ready;
  gg_disc_t qm_bm_disc;
  gg_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head;
  logic [NUM_SRC-1:0] deq_valid;
  gg_deq_t [NUM_SRC-1:0] deq;
  logic [NUM_SRC-1:0] copy_valid;
  gg_copy_t [NUM_SRC-1:0] copy;
  logic [NUM_SRC-1:0] release_valid;
  gg_release_t [NUM_SRC-1:0] release_rec;
  logic in_evt_valid;
  gg_in_evt_t in_evt;
  logic [NUM_PORTS-1:0] drop_valid;
  gg_len_t drop_len;
  logic cut_end_valid;
  gg_cut_end_t cut_end;

  gg_qm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_SRC  (NUM_SRC),
      .EN_CUT   (1'b1)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .qm_init_done       (qm_init_done),
      .tb_now             (tb_now),
      .tb_epoch           ('0),
      .csr_qm_cfg         (csr_qm_cfg),
      .csr_dcmd_valid     (csr_dcmd_valid),
      .csr_dcmd           (csr_dcmd),
      .qm_csr_rsp         (qm_csr_rsp),
      .ats_qm_item        (ats_qm_item),
      .qm_psfp_credit     (qm_psfp_credit),
      .qm_bm_disc_valid   (qm_bm_disc_valid),
      .bm_qm_disc_ready   (bm_qm_disc_ready),
      .qm_bm_disc         (qm_bm_disc),
      .bm_qm_free_cells   ((CELL_W + 1)'(NUM_CELLS)),
      .qm_txsel_head      (head),
      .txsel_qm_deq_valid (deq_valid),
      .txsel_qm_deq       (deq),
      .qm_tx_copy_valid   (copy_valid),
      .qm_tx_copy         (copy),
      .tx_qm_release_valid(release_valid),
      .tx_qm_release      (release_rec),
      .qm_csr_in_evt_valid(in_evt_valid),
      .qm_csr_in_evt      (in_evt),
      .qm_csr_drop_valid  (drop_valid),
      .qm_csr_drop_len    (drop_len),
      .qm_tx_cut_end_valid(cut_end_valid),
      .qm_tx_cut_end      (cut_end)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int items = 0;
  int credits = 0;

  // What the unit put out, with the cycle it showed
  typedef struct {
    longint cycle;
    int source;
    gg_copy_t copy;
  } copy_seen_t;

  typedef struct {
    longint cycle;
    gg_cut_end_t info;
  } end_seen_t;

  typedef struct {
    longint   cycle;
    gg_disc_t disc;
  } disc_seen_t;

  copy_seen_t copies_seen[$];
  end_seen_t ends_seen[$];
  disc_seen_t discs_seen[$];
  gg_in_evt_t events_seen[$];
  logic [NUM_PORTS-1:0] drops_seen[$];
  gg_len_t drop_lens_seen[$];

  // Refusals of every counter event, kept for the random phase
  logic [NUM_PORTS-1:0] event_drops[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (qm_psfp_credit) credits++;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (copy_valid[s]) copies_seen.push_back('{cycle, s, copy[s]});
      end
      if (cut_end_valid) ends_seen.push_back('{cycle, cut_end});
      if (qm_bm_disc_valid && bm_qm_disc_ready) discs_seen.push_back('{cycle, qm_bm_disc});
      if (in_evt_valid) begin
        events_seen.push_back(in_evt);
        event_drops.push_back(drop_valid);
      end
      if (drop_valid != '0) begin
        drops_seen.push_back(drop_valid);
        drop_lens_seen.push_back(drop_len);
      end
    end
  end

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // Inputs change at the falling edge, and every driver clears its own
  // pulse, so that two drivers can run side by side
  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) next_cycle();
  endtask

  // Items leave the merge at most every other cycle
  task automatic send(gg_item_t item);
    @(negedge clk);
    ats_qm_item = item;
    items++;
    @(negedge clk);
    ats_qm_item = '0;
  endtask

  function automatic gg_item_t header_item(int port, int first_cell, logic [NUM_PORTS-1:0] dst,
                                           int prio, bit cut);
    gg_item_t item;
    item = '0;
    item.kind = ITEM_FRAME;
    item.eof.port = gg_port_t'(port);
    item.eof.head_cell = gg_cell_t'(first_cell);
    item.eof.header = 1'b1;
    item.eof.drop = DROP_NONE;
    item.fwd.dst_mask = gg_pmask_t'(dst);
    item.fwd.prio = PCP_W'(prio);
    item.fwd.rx_prio = PCP_W'(prio);
    item.fwd.vid = VID_W'(100 + port);
    item.fwd.cut = cut;
    return item;
  endfunction

  function automatic gg_item_t eof_item(int port, int first_cell, int cells, int len,
                                        logic [NUM_PORTS-1:0] dst, int prio, bit cut,
                                        gg_drop_e drop);
    gg_item_t item;
    item = header_item(port, first_cell, dst, prio, cut);
    item.eof.header = 1'b0;
    item.eof.announced = cut;
    item.eof.tail_cell = gg_cell_t'(first_cell + cells - 1);
    item.eof.cell_cnt = CELL_CNT_W'(cells);
    item.eof.len = gg_len_t'(len);
    item.eof.drop = drop;
    return item;
  endfunction

  task automatic write_admit(int port, int cell_reserve, int cell_shift);
    qm_admit_t entry;
    entry = '{
        entry_shift: 4'd1,
        entry_reserve: 16'd32,
        cell_shift: 4'(cell_shift),
        cell_reserve: 16'(cell_reserve)
    };
    @(negedge clk);
    csr_dcmd_valid = 1'b1;
    csr_dcmd = '0;
    csr_dcmd.op = CMD_WRITE;
    csr_dcmd.table_id = TBL_QM_ADMIT;
    csr_dcmd.index = CMD_INDEX_W'(port);
    csr_dcmd.data = CMD_DATA_W'(entry);
    @(negedge clk);
    csr_dcmd_valid = 1'b0;
    wait_cycles(2);
  endtask

  // Dequeue the head of a class and return the copy. A source waits four
  // cycles after its copy before it dequeues again.
  task automatic dequeue(int port, int tclass, output copy_seen_t seen);
    int copies_before;
    int waited;
    waited = 0;
    while (!head[port][tclass].valid && waited < 200) begin
      next_cycle();
      waited++;
    end
    check(head[port][tclass].valid, $sformatf("no head on port %0d class %0d", port, tclass));
    copies_before = copies_seen.size();
    @(negedge clk);
    deq_valid[port] = 1'b1;
    deq[port] = '{tclass: gg_class_t'(tclass), shaped_queue: '0};
    @(negedge clk);
    deq_valid[port] = 1'b0;
    waited = 0;
    while (copies_seen.size() == copies_before && waited < 50) begin
      next_cycle();
      waited++;
    end
    check(copies_seen.size() == copies_before + 1, "one copy per dequeue");
    seen = copies_seen[$];
    check(seen.source == port, "copy goes to the dequeuing source");
    wait_cycles(4);
  endtask

  task automatic release_copy(int port, int tclass, int cells);
    @(negedge clk);
    release_valid[port] = 1'b1;
    release_rec[port]   = '{tclass: gg_class_t'(tclass), cell_cnt: CELL_CNT_W'(cells)};
    @(negedge clk);
    release_valid[port] = 1'b0;
  endtask

  task automatic expect_cells(int port, int tclass, int cells, string what);
    check(int'(u_dut.u_admit.cells_q[port][tclass]) == cells, $sformatf(
          "%s: port %0d class %0d counts %0d cells, not %0d",
          what,
          port,
          tclass,
          u_dut.u_admit.cells_q[port][tclass],
          cells
          ));
  endtask

  task automatic expect_pending_head(int port, int tclass, string what);
    check(
        head[port][tclass].valid && head[port][tclass].pending &&
          int'(head[port][tclass].len) == BOUND_LEN,
        $sformatf(
        "%s: head of port %0d class %0d valid %0d pending %0d len %0d",
        what,
        port,
        tclass,
        head[port][tclass].valid,
        head[port][tclass].pending,
        head[port][tclass].len
        ));
  endtask

  task automatic expect_end(int first_cell, int cells, int len, bit error, string what);
    end_seen_t seen;
    check(ends_seen.size() == 1, $sformatf("%s: %0d end broadcasts", what, ends_seen.size()));
    if (ends_seen.size() == 0) return;
    seen = ends_seen[0];
    check(
        int'(seen.info.head_cell) == first_cell && int'(seen.info.cell_cnt) == cells &&
          int'(seen.info.len) == len && int'(seen.info.tail_cell) == first_cell + cells - 1 &&
          seen.info.error == error,
        $sformatf("%s: end broadcast fields", what));
  endtask

  // The one-first_cell discard of the extra reference, taken no earlier than the broadcast
  task automatic expect_extra_discard(int port, int first_cell, int frame_copies, string what);
    check(discs_seen.size() == 1, $sformatf("%s: %0d discards", what, discs_seen.size()));
    if (discs_seen.size() == 0) return;
    check(
        int'(discs_seen[0].disc.head_cell) == first_cell && discs_seen[0].disc.cell_cnt == 1 &&
          int'(discs_seen[0].disc.copies) == frame_copies + 1 &&
          int'(discs_seen[0].disc.in_port) == port,
        $sformatf("%s: discard fields", what));
    if (ends_seen.size() > 0) begin
      check(discs_seen[0].cycle >= ends_seen[0].cycle, $sformatf(
            "%s: discard before the end broadcast", what));
    end
  endtask

  task automatic clear_seen();
    copies_seen.delete();
    ends_seen.delete();
    discs_seen.delete();
    events_seen.delete();
    drops_seen.delete();
    drop_lens_seen.delete();
  endtask

  // Two copies, one dequeued before the end and one after
  task automatic test_basic();
    copy_seen_t first;
    copy_seen_t second;
    clear_seen();
    send(header_item(0, 10, 4'b0110, 2, 1'b1));
    wait_cycles(8);
    expect_pending_head(1, 2, "basic");
    expect_pending_head(2, 2, "basic");
    expect_cells(1, 2, BOUND_CELLS, "basic header");
    check(events_seen.size() == 0 && drops_seen.size() == 0 && discs_seen.size() == 0,
          "a header item counts and discards nothing");

    dequeue(1, 2, first);
    check(
        first.copy.head_cell == 10 && first.copy.desc.cut && first.copy.desc.pending &&
          first.copy.desc.copies == 2 && first.copy.desc.len == 0 &&
          first.copy.desc.cell_cnt == 0,
        "basic: copy before the end is pending");

    send(eof_item(0, 10, 6, 700, 4'b0110, 2, 1'b1, DROP_NONE));
    wait_cycles(12);
    expect_end(10, 6, 700, 1'b0, "basic");
    expect_extra_discard(0, 10, 2, "basic");
    check(
        events_seen.size() == 1 && events_seen[0].len == 700 && events_seen[0].drop == DROP_NONE
          && events_seen[0].in_port == 0,
        "basic: one receive event at the EOF record");
    check(drops_seen.size() == 0, "basic: nothing refused");
    check(head[2][2].valid && !head[2][2].pending && head[2][2].len == 700,
          "basic: queued head shows the real length");
    expect_cells(1, 2, 6, "basic end");
    expect_cells(2, 2, 6, "basic end");

    dequeue(2, 2, second);
    check(
        second.copy.desc.cut && !second.copy.desc.pending && !second.copy.desc.error &&
          second.copy.desc.len == 700 && second.copy.desc.cell_cnt == 6 &&
          second.copy.desc.tail_cell == 15 && second.copy.desc.copies == 2,
        "basic: copy after the end carries the complete descriptor");
    release_copy(1, 2, 6);
    release_copy(2, 2, 6);
    wait_cycles(2);
    expect_cells(1, 2, 0, "basic released");
    expect_cells(2, 2, 0, "basic released");
  endtask

  // A copy refused at the header item counts at the EOF record with the real length
  task automatic test_refused();
    copy_seen_t seen;
    clear_seen();
    write_admit(3, 0, 15);
    send(header_item(1, 20, 4'b1001, 0, 1'b1));
    wait_cycles(8);
    expect_pending_head(0, 0, "refused");
    check(!head[3][0].valid, "refused: no copy on the refusing port");
    check(drops_seen.size() == 0, "refused: nothing counted at the header item");
    send(eof_item(1, 20, 3, 300, 4'b1001, 0, 1'b1, DROP_NONE));
    wait_cycles(12);
    expect_end(20, 3, 300, 1'b0, "refused");
    expect_extra_discard(1, 20, 1, "refused");
    check(drops_seen.size() == 1 && drops_seen[0] == 4'b1000 && drop_lens_seen[0] == 300,
          "refused: one refusal with the real length");
    dequeue(0, 0, seen);
    check(!seen.copy.desc.pending && seen.copy.desc.len == 300 && seen.copy.desc.copies == 1,
          "refused: complete descriptor");
    release_copy(0, 0, 3);
    write_admit(3, 16, 1);
  endtask

  // No copy fits the bound, so the EOF record is admitted at its real length
  task automatic test_fallback();
    copy_seen_t seen;
    clear_seen();
    write_admit(1, 4, 15);
    send(header_item(2, 30, 4'b0010, 3, 1'b1));
    wait_cycles(8);
    check(!head[1][3].valid, "fallback: header item queues nothing");
    send(eof_item(2, 30, 3, 350, 4'b0010, 3, 1'b1, DROP_NONE));
    wait_cycles(8);
    check(ends_seen.size() == 0 && discs_seen.size() == 0, "fallback: no broadcast, no discard");
    check(events_seen.size() == 1 && drops_seen.size() == 0, "fallback: one event, no refusal");
    check(head[1][3].valid && !head[1][3].pending && head[1][3].len == 350,
          "fallback: queued at the real length");
    expect_cells(1, 3, 3, "fallback");
    dequeue(1, 3, seen);
    check(
        !seen.copy.desc.cut && !seen.copy.desc.pending && seen.copy.desc.len == 350 &&
          seen.copy.desc.copies == 1,
        "fallback: store-and-forward descriptor");
    release_copy(1, 3, 3);
    write_admit(1, 16, 1);
  endtask

  // A header item that is not cut through returns its credit and nothing else
  task automatic test_ignored();
    copy_seen_t seen;
    clear_seen();
    send(header_item(0, 35, 4'b0100, 1, 1'b0));
    wait_cycles(8);
    check(!head[2][1].valid && events_seen.size() == 0 && discs_seen.size() == 0,
          "ignored header item");
    send(eof_item(0, 35, 2, 200, 4'b0100, 1, 1'b0, DROP_NONE));
    wait_cycles(8);
    check(events_seen.size() == 1 && ends_seen.size() == 0 && discs_seen.size() == 0,
          "ignored: EOF record as any frame");
    dequeue(2, 1, seen);
    check(!seen.copy.desc.cut && seen.copy.desc.len == 200, "ignored: plain descriptor");
    release_copy(2, 1, 2);
  endtask

  // An errored frame keeps its copies and drops only the extra reference
  task automatic test_error();
    copy_seen_t seen;
    clear_seen();
    send(header_item(1, 40, 4'b0001, 4, 1'b1));
    wait_cycles(8);
    send(eof_item(1, 40, 4, 400, 4'b0001, 4, 1'b1, DROP_RX_ERROR));
    wait_cycles(12);
    expect_end(40, 4, 400, 1'b1, "error");
    expect_extra_discard(1, 40, 1, "error");
    check(events_seen.size() == 1 && events_seen[0].drop == DROP_RX_ERROR,
          "error: receive event with its reason");
    dequeue(0, 4, seen);
    check(seen.copy.desc.error && !seen.copy.desc.pending && seen.copy.desc.len == 400,
          "error: descriptor marks the error");
    release_copy(0, 4, 4);
  endtask

  // A header item passes while the walker holds a discard back
  task automatic test_walker_busy();
    copy_seen_t seen;
    clear_seen();
    bm_qm_disc_ready = 1'b0;
    send(eof_item(0, 60, 2, 200, 4'b0010, 2, 1'b0, DROP_RX_ERROR));
    send(header_item(2, 61, 4'b0010, 2, 1'b1));
    wait_cycles(8);
    expect_pending_head(1, 2, "walker busy");
    bm_qm_disc_ready = 1'b1;
    wait_cycles(2);
    check(
        discs_seen.size() == 1 && discs_seen[0].disc.head_cell == 60 &&
          discs_seen[0].disc.cell_cnt == 2,
        "walker busy: the held discard goes on");
    clear_seen();
    send(eof_item(2, 61, 4, 450, 4'b0010, 2, 1'b1, DROP_NONE));
    wait_cycles(12);
    expect_extra_discard(2, 61, 1, "walker busy");
    dequeue(1, 2, seen);
    check(!seen.copy.desc.pending && seen.copy.desc.len == 450, "walker busy: complete copy");
    release_copy(1, 2, 4);
  endtask

  // The egress release of a copy that finished early comes before the EOF record
  task automatic test_release_first();
    copy_seen_t seen;
    clear_seen();
    send(header_item(2, 45, 4'b1000, 0, 1'b1));
    wait_cycles(8);
    dequeue(3, 0, seen);
    check(seen.copy.desc.pending, "release first: pending copy");
    release_copy(3, 0, 5);
    expect_cells(3, 0, BOUND_CELLS - 5, "release first");
    send(eof_item(2, 45, 5, 520, 4'b1000, 0, 1'b1, DROP_NONE));
    wait_cycles(12);
    expect_cells(3, 0, 0, "release first end");
    expect_extra_discard(2, 45, 1, "release first");
  endtask

  // A copy queued behind another frame becomes a head after its end is known,
  // and shows the real length once the length table has been read
  task automatic test_late_head();
    copy_seen_t seen;
    bit wrong;
    bit fixed;
    clear_seen();
    send(eof_item(0, 50, 1, 100, 4'b0100, 3, 1'b0, DROP_NONE));
    send(header_item(1, 51, 4'b0100, 3, 1'b1));
    send(eof_item(1, 51, 8, 900, 4'b0100, 3, 1'b1, DROP_NONE));
    wait_cycles(10);
    check(head[2][3].valid && head[2][3].len == 100, "late head: first frame at the head");
    dequeue(2, 3, seen);
    check(seen.copy.head_cell == 50, "late head: first frame dequeued");
    wrong = 1'b0;
    fixed = 1'b0;
    for (int k = 0; k < 12; k++) begin
      if (head[2][3].valid && !head[2][3].pending && head[2][3].len != 900) wrong = 1'b1;
      if (head[2][3].valid && !head[2][3].pending && head[2][3].len == 900) fixed = 1'b1;
      next_cycle();
    end
    check(!wrong && fixed, "late head: the real length follows, never a wrong one");
    dequeue(2, 3, seen);
    check(seen.copy.head_cell == 51 && !seen.copy.desc.pending && seen.copy.desc.len == 900,
          "late head: complete descriptor");
    release_copy(2, 3, 1);
    release_copy(2, 3, 8);
  endtask

  // The copy behind becomes a head in the cycles around its frame's end, when
  // neither the broadcast nor the length table alone would complete it
  task automatic test_late_head_race();
    for (int offset = -3; offset <= 5; offset++) begin
      copy_seen_t seen;
      int ahead;
      int behind;
      int len;
      ahead = 30 + 2 * (offset + 3);
      behind = ahead + 1;
      len = 600 + 10 * offset;
      clear_seen();
      send(eof_item(0, ahead, 1, 100, 4'b0100, 4, 1'b0, DROP_NONE));
      send(header_item(1, behind, 4'b0100, 4, 1'b1));
      wait_cycles(8);
      fork
        begin
          wait_cycles(6);
          send(eof_item(1, behind, 5, len, 4'b0100, 4, 1'b1, DROP_NONE));
        end
        begin
          wait_cycles(6 + offset);
          dequeue(2, 4, seen);
        end
      join
      wait_cycles(10);
      check(head[2][4].valid && !head[2][4].pending && int'(head[2][4].len) == len, $sformatf(
            "late head race %0d: head valid %0d pending %0d len %0d, not %0d",
            offset,
            head[2][4].valid,
            head[2][4].pending,
            head[2][4].len,
            len
            ));
      dequeue(2, 4, seen);
      check(
          int'(seen.copy.head_cell) == behind && !seen.copy.desc.pending &&
            int'(seen.copy.desc.len) == len,
          $sformatf("late head race %0d: copy", offset));
      release_copy(2, 4, 1);
      release_copy(2, 4, 5);
    end
  endtask

  // Dequeues around the end of the frame: a copy handed on before the
  // broadcast is pending, and from the broadcast's cycle on it is complete
  task automatic test_race();
    int pending_copies;
    int complete_copies;
    pending_copies  = 0;
    complete_copies = 0;
    for (int offset = -4; offset <= 6; offset++) begin
      copy_seen_t seen;
      int first_cell;
      first_cell = 2 + offset + 4;
      clear_seen();
      send(header_item(2, first_cell, 4'b0010, 1, 1'b1));
      wait_cycles(8);
      fork
        begin
          wait_cycles(6);
          send(eof_item(2, first_cell, 3, 260, 4'b0010, 1, 1'b1, DROP_NONE));
        end
        begin
          wait_cycles(6 + offset);
          dequeue(1, 1, seen);
        end
      join
      wait_cycles(10);
      expect_end(first_cell, 3, 260, 1'b0, $sformatf("race %0d", offset));
      if (ends_seen.size() > 0) begin
        if (seen.cycle < ends_seen[0].cycle) begin
          pending_copies++;
          check(seen.copy.desc.pending, $sformatf("race %0d: early copy is pending", offset));
        end else begin
          complete_copies++;
          check(
              !seen.copy.desc.pending && seen.copy.desc.len == 260 &&
                seen.copy.desc.cell_cnt == 3 && seen.copy.desc.tail_cell == gg_cell_t'(first_cell + 2),
              $sformatf(
              "race %0d: copy at cycle %0d, end at %0d, is not complete",
              offset,
              seen.cycle,
              ends_seen[0].cycle
              ));
        end
      end
      release_copy(1, 1, 3);
    end
    check(pending_copies > 0 && complete_copies > 0, "race: both sides of the end were hit");
  endtask

  // Random phase. Three receive ports send plain frames, cut-through frames
  // and frames whose header item is not cut through, interleaved, while every
  // egress port dequeues whatever FIFO head it finds and releases each copy
  // after a random delay, and the walker is ready one cycle in three. The
  // frames are then accounted for one by one.
  typedef enum int {
    KIND_PLAIN,
    KIND_CUT,
    KIND_IGNORED
  } kind_e;

  typedef struct {
    kind_e kind;
    int port;
    int head_cell;
    logic [NUM_PORTS-1:0] dst;
    int prio;
    int len;
    int cells;
    gg_drop_e drop;
    int event_index;
    logic [NUM_PORTS-1:0] copy_ports;
    int copies;
    longint end_cycle;
  } frame_t;

  frame_t frames[$];
  int cell_owner[NUM_CELLS];
  int eof_count = 0;
  bit random_done = 1'b0;
  int random_copies = 0;
  int random_pending = 0;

  typedef struct {
    int cells;
    int tclass;
    longint due;
  } release_t;

  release_t releases[NUM_PORTS][$];

  function automatic int frame_of(gg_cell_t head_cell);
    return cell_owner[int'(head_cell)%NUM_CELLS];
  endfunction

  // The end broadcasts of the random phase, by frame
  always @(posedge clk) begin
    if (rst_n && cut_end_valid && frames.size() > 0) begin
      int f;
      f = frame_of(cut_end.head_cell);
      if (f >= 0 && f < frames.size()) frames[f].end_cycle = cycle;
    end
  end

  // Copies are checked against the frame as soon as they are handed on
  task automatic check_random_copy(copy_seen_t seen, gg_head_t shown);
    int f;
    f = frame_of(seen.copy.head_cell);
    check(f >= 0 && f < frames.size(), "random: copy of an unknown frame");
    if (f < 0 || f >= frames.size()) return;
    frames[f].copies++;
    frames[f].copy_ports[seen.source] = 1'b1;
    random_copies++;
    if (seen.copy.desc.pending) begin
      random_pending++;
      check(
          frames[f].kind == KIND_CUT && seen.copy.desc.cut &&
            (frames[f].end_cycle < 0 || seen.cycle < frames[f].end_cycle),
          $sformatf(
          "random: frame %0d pending copy at %0d, end at %0d", f, seen.cycle, frames[f].end_cycle));
    end else begin
      check(
          int'(seen.copy.desc.len) == frames[f].len &&
            int'(seen.copy.desc.cell_cnt) == frames[f].cells &&
            seen.copy.desc.error == (frames[f].drop != DROP_NONE),
          $sformatf("random: frame %0d complete copy fields", f));
      if (seen.copy.desc.cut) begin
        check(frames[f].end_cycle >= 0 && seen.cycle >= frames[f].end_cycle, $sformatf(
              "random: frame %0d complete copy at %0d before its end", f, seen.cycle));
      end
    end
    if (shown.pending) begin
      check(seen.copy.desc.cut && int'(shown.len) == BOUND_LEN, $sformatf(
            "random: frame %0d pending head of length %0d", f, shown.len));
    end else begin
      check(int'(shown.len) == frames[f].len, $sformatf(
            "random: frame %0d head shows %0d bytes, not %0d", f, shown.len, frames[f].len));
    end
  endtask

  task automatic random_dequeuer(int port);
    int classes[$];
    int pick;
    copy_seen_t seen;
    gg_head_t shown;
    int copies_before;
    int waited;
    while (!random_done) begin
      next_cycle();
      classes.delete();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (c != ATS_CLASS_LO && c != ATS_CLASS_HI && head[port][c].valid) classes.push_back(c);
      end
      if (classes.size() == 0 || $urandom_range(3) == 0) continue;
      pick = classes[$urandom_range(classes.size()-1)];
      shown = head[port][pick];
      copies_before = copies_seen.size();
      deq_valid[port] = 1'b1;
      deq[port] = '{tclass: gg_class_t'(pick), shaped_queue: '0};
      @(negedge clk);
      deq_valid[port] = 1'b0;
      waited = 0;
      while (waited < 50) begin
        int found;
        found = -1;
        for (int k = copies_before; k < copies_seen.size(); k++) begin
          if (copies_seen[k].source == port) found = k;
        end
        if (found >= 0) begin
          seen = copies_seen[found];
          break;
        end
        next_cycle();
        waited++;
      end
      check(waited < 50, $sformatf("random: no copy for the dequeue of port %0d", port));
      check_random_copy(seen, shown);
      begin
        int f;
        f = frame_of(seen.copy.head_cell);
        if (f >= 0 && f < frames.size()) begin
          releases[port].push_back('{frames[f].cells, pick, cycle + $urandom_range(30)});
        end
      end
      wait_cycles(4);
    end
  endtask

  task automatic random_releaser(int port);
    while (!random_done || releases[port].size() > 0) begin
      next_cycle();
      if (releases[port].size() > 0 && cycle >= releases[port][0].due) begin
        release_t next;
        next = releases[port].pop_front();
        release_valid[port] = 1'b1;
        release_rec[port] = '{
            tclass: gg_class_t'(next.tclass),
            cell_cnt: CELL_CNT_W'(next.cells)
        };
        @(negedge clk);
        release_valid[port] = 1'b0;
      end
    end
  endtask

  task automatic random_sender(int count);
    int open_frame  [3];
    int sent;
    int next_cell;
    int first_event;
    first_event = events_seen.size();
    next_cell = 0;
    sent = 0;
    for (int i = 0; i < 3; i++) open_frame[i] = -1;
    while (sent < count || open_frame[0] >= 0 || open_frame[1] >= 0 || open_frame[2] >= 0) begin
      int port;
      int f;
      port = $urandom_range(2);
      wait_cycles($urandom_range(6));
      if (open_frame[port] >= 0) begin
        f = open_frame[port];
        open_frame[port] = -1;
      end else if (sent < count) begin
        frame_t frame;
        int pick;
        // A cell index is used again only long after its frame is done
        frame.kind = kind_e'($urandom_range(2));
        frame.port = port;
        frame.head_cell = next_cell;
        next_cell = (next_cell + 1) % NUM_CELLS;
        frame.dst = 4'($urandom_range(15)) & ~(4'b1 << port);
        if (frame.dst == '0 || $urandom_range(1) == 0) frame.dst = (port == 1) ? 4'b1000 : 4'b0010;
        pick = $urandom_range(5);
        frame.prio = (pick == 5) ? 7 : pick;
        frame.len = $urandom_range(129, MAX_LEN);
        frame.cells = (frame.len + 127) / 128;
        frame.drop = ($urandom_range(7) == 0) ? DROP_RX_ERROR : DROP_NONE;
        frame.event_index = -1;
        frame.copy_ports = '0;
        frame.copies = 0;
        frame.end_cycle = -1;
        frames.push_back(frame);
        f = frames.size() - 1;
        cell_owner[frame.head_cell] = f;
        sent++;
        if (frame.kind != KIND_PLAIN) begin
          send(header_item(port, frame.head_cell, frame.dst, frame.prio, frame.kind == KIND_CUT));
          open_frame[port] = f;
          continue;
        end
      end else begin
        continue;
      end
      send(eof_item(
           frames[f].port,
           frames[f].head_cell,
           frames[f].cells,
           frames[f].len,
           frames[f].dst,
           frames[f].prio,
           frames[f].kind == KIND_CUT,
           frames[f].drop
           ));
      frames[f].event_index = first_event + eof_count;
      eof_count++;
    end
  endtask

  // Every frame against its counter event, copies, broadcast and discards
  task automatic check_random_frames();
    int extra_discards;
    int frame_discards;
    int want_extra;
    int want_frame;
    extra_discards = 0;
    frame_discards = 0;
    want_extra = 0;
    want_frame = 0;
    foreach (discs_seen[k]) begin
      if (discs_seen[k].disc.cell_cnt == 1 && discs_seen[k].disc.copies > 1) extra_discards++;
      else frame_discards++;
    end
    foreach (frames[f]) begin
      int e;
      logic [NUM_PORTS-1:0] refused;
      logic [NUM_PORTS-1:0] want_ports;
      bit started;
      e = frames[f].event_index;
      check(e >= 0 && e < events_seen.size(), $sformatf("random: frame %0d has no event", f));
      if (e < 0 || e >= events_seen.size()) continue;
      check(
          int'(events_seen[e].in_port) == frames[f].port &&
            int'(events_seen[e].len) == frames[f].len && events_seen[e].drop == frames[f].drop,
          $sformatf("random: frame %0d counter event", f));
      refused = event_drops[e];
      started = frames[f].end_cycle >= 0;
      check(!started || frames[f].kind == KIND_CUT, $sformatf(
            "random: frame %0d of kind %0d broadcast", f, frames[f].kind));
      if (started) begin
        want_ports = frames[f].dst & ~refused;
        want_extra++;
      end else if (frames[f].drop == DROP_NONE) begin
        want_ports = frames[f].dst & ~refused;
        if (want_ports == '0) want_frame++;
      end else begin
        want_ports = '0;
        check(refused == '0, $sformatf("random: errored frame %0d refused copies", f));
        want_frame++;
      end
      check(frames[f].copy_ports == want_ports && frames[f].copies == $countones(want_ports),
            $sformatf("random: frame %0d copies %b, not %b", f, frames[f].copy_ports, want_ports));
    end
    check(extra_discards == want_extra && frame_discards == want_frame, $sformatf(
          "random: %0d extra and %0d frame discards, not %0d and %0d",
          extra_discards,
          frame_discards,
          want_extra,
          want_frame
          ));
  endtask

  task automatic test_random(int count);
    clear_seen();
    event_drops.delete();
    for (int c = 0; c < NUM_CELLS; c++) cell_owner[c] = -1;

    // Tight limits on two ports, so that header items are refused at the bound
    // and some of their frames fall back to store-and-forward
    write_admit(1, 12, 15);
    write_admit(3, 12, 15);
    fork
      // A busy walker takes a discard now and then
      while (!random_done) begin
        next_cycle();
        bm_qm_disc_ready = $urandom_range(2) == 0;
      end
      random_sender(count);
      random_dequeuer(0);
      random_dequeuer(1);
      random_dequeuer(2);
      random_dequeuer(3);
      random_releaser(0);
      random_releaser(1);
      random_releaser(2);
      random_releaser(3);
      begin
        wait (eof_count == count);
        wait_cycles(400);
        random_done = 1'b1;
      end
    join
    bm_qm_disc_ready = 1'b1;
    wait_cycles(20);
    write_admit(1, 16, 1);
    write_admit(3, 16, 1);
    check_random_frames();
    check(random_pending > 0 && random_copies > random_pending, $sformatf(
          "random: %0d copies, %0d of them pending", random_copies, random_pending));
    begin
      int refusals;
      int ended;
      int fallback;
      refusals = 0;
      ended = 0;
      fallback = 0;
      foreach (event_drops[k]) refusals += $countones(event_drops[k]);
      foreach (frames[f]) begin
        if (frames[f].end_cycle >= 0) ended++;
        else if (frames[f].kind == KIND_CUT) fallback++;
      end
      check(ended > 0 && fallback > 0, "random: cut-through frames and fallbacks were both hit");
      $display(
          "random phase: %0d frames, %0d cut through, %0d fallbacks, %0d copies, %0d pending, %0d refusals",
          count, ended, fallback, random_copies, random_pending, refusals);
    end
  endtask

  initial begin
    ats_qm_item = '0;
    csr_dcmd_valid = 1'b0;
    deq_valid = '0;
    release_valid = '0;
    csr_dcmd = '0;
    deq = '0;
    release_rec = '0;
    tb_now = '0;
    csr_qm_cfg = '0;
    csr_qm_cfg.max_frame_len = gg_len_t'(MAX_LEN);
    bm_qm_disc_ready = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (qm_init_done);
    wait_cycles(4);

    test_basic();
    test_refused();
    test_fallback();
    test_ignored();
    test_error();
    test_release_first();
    test_walker_busy();
    test_late_head();
    test_race();
    test_late_head_race();
    test_random(200);

    wait_cycles(20);
    check(credits == items, $sformatf("%0d credits for %0d items", credits, items));
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        expect_cells(p, c, 0, "at the end");
      end
    end
    check(u_dut.used_entries == 0, "every queue entry is back");

    if (errors == 0 && checks > 100) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

  // Watchdog, in cycles
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 100000;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
