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
    longint cycle;
    gg_disc_t disc;
  } disc_seen_t;

  copy_seen_t copies_seen[$];
  end_seen_t ends_seen[$];
  disc_seen_t discs_seen[$];
  gg_in_evt_t events_seen[$];
  logic [NUM_PORTS-1:0] drops_seen[$];
  gg_len_t drop_lens_seen[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (qm_psfp_credit) credits++;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (copy_valid[s]) copies_seen.push_back('{cycle, s, copy[s]});
      end
      if (cut_end_valid) ends_seen.push_back('{cycle, cut_end});
      if (qm_bm_disc_valid && bm_qm_disc_ready) discs_seen.push_back('{cycle, qm_bm_disc});
      if (in_evt_valid) events_seen.push_back(in_evt);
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

  function automatic gg_item_t header_item(int port, int first_cell, logic [NUM_PORTS-1:0] dst, int prio,
                                           bit cut);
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
    entry = '{entry_shift: 4'd1, entry_reserve: 16'd32, cell_shift: 4'(cell_shift),
              cell_reserve: 16'(cell_reserve)};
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
    release_rec[port] = '{tclass: gg_class_t'(tclass), cell_cnt: CELL_CNT_W'(cells)};
    @(negedge clk);
    release_valid[port] = 1'b0;
  endtask

  task automatic expect_cells(int port, int tclass, int cells, string what);
    check(int'(u_dut.u_admit.cells_q[port][tclass]) == cells,
          $sformatf("%s: port %0d class %0d counts %0d cells, not %0d", what, port, tclass,
                    u_dut.u_admit.cells_q[port][tclass], cells));
  endtask

  task automatic expect_pending_head(int port, int tclass, string what);
    check(head[port][tclass].valid && head[port][tclass].pending &&
          int'(head[port][tclass].len) == BOUND_LEN,
          $sformatf("%s: head of port %0d class %0d valid %0d pending %0d len %0d", what, port,
                    tclass, head[port][tclass].valid, head[port][tclass].pending,
                    head[port][tclass].len));
  endtask

  task automatic expect_end(int first_cell, int cells, int len, bit error, string what);
    end_seen_t seen;
    check(ends_seen.size() == 1, $sformatf("%s: %0d end broadcasts", what, ends_seen.size()));
    if (ends_seen.size() == 0) return;
    seen = ends_seen[0];
    check(int'(seen.info.head_cell) == first_cell && int'(seen.info.cell_cnt) == cells &&
          int'(seen.info.len) == len && int'(seen.info.tail_cell) == first_cell + cells - 1 &&
          seen.info.error == error, $sformatf("%s: end broadcast fields", what));
  endtask

  // The one-first_cell discard of the extra reference, taken no earlier than the broadcast
  task automatic expect_extra_discard(int port, int first_cell, int frame_copies, string what);
    check(discs_seen.size() == 1, $sformatf("%s: %0d discards", what, discs_seen.size()));
    if (discs_seen.size() == 0) return;
    check(int'(discs_seen[0].disc.head_cell) == first_cell && discs_seen[0].disc.cell_cnt == 1 &&
          int'(discs_seen[0].disc.copies) == frame_copies + 1 &&
          int'(discs_seen[0].disc.in_port) == port, $sformatf("%s: discard fields", what));
    if (ends_seen.size() > 0) begin
      check(discs_seen[0].cycle >= ends_seen[0].cycle,
            $sformatf("%s: discard before the end broadcast", what));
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
    check(first.copy.head_cell == 10 && first.copy.desc.cut && first.copy.desc.pending &&
          first.copy.desc.copies == 2 && first.copy.desc.len == 0 &&
          first.copy.desc.cell_cnt == 0, "basic: copy before the end is pending");

    send(eof_item(0, 10, 6, 700, 4'b0110, 2, 1'b1, DROP_NONE));
    wait_cycles(12);
    expect_end(10, 6, 700, 1'b0, "basic");
    expect_extra_discard(0, 10, 2, "basic");
    check(events_seen.size() == 1 && events_seen[0].len == 700 && events_seen[0].drop == DROP_NONE
          && events_seen[0].in_port == 0, "basic: one receive event at the EOF record");
    check(drops_seen.size() == 0, "basic: nothing refused");
    check(head[2][2].valid && !head[2][2].pending && head[2][2].len == 700,
          "basic: queued head shows the real length");
    expect_cells(1, 2, 6, "basic end");
    expect_cells(2, 2, 6, "basic end");

    dequeue(2, 2, second);
    check(second.copy.desc.cut && !second.copy.desc.pending && !second.copy.desc.error &&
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
    check(!seen.copy.desc.cut && !seen.copy.desc.pending && seen.copy.desc.len == 350 &&
          seen.copy.desc.copies == 1, "fallback: store-and-forward descriptor");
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

  // Dequeues around the end of the frame: a copy handed on before the
  // broadcast is pending, and from the broadcast's cycle on it is complete
  task automatic test_race();
    int pending_copies;
    int complete_copies;
    pending_copies = 0;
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
          check(!seen.copy.desc.pending && seen.copy.desc.len == 260 &&
                seen.copy.desc.cell_cnt == 3 && seen.copy.desc.tail_cell == gg_cell_t'(first_cell + 2),
                $sformatf("race %0d: copy at cycle %0d, end at %0d, is not complete", offset,
                          seen.cycle, ends_seen[0].cycle));
        end
      end
      release_copy(1, 1, 3);
    end
    check(pending_copies > 0 && complete_copies > 0, "race: both sides of the end were hit");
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
    test_late_head();
    test_race();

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

endmodule
