// Cell conservation properties under random legal traffic
module tb_cell_conservation;
  import gg_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int NUM_CELLS = 16;
  localparam int CYCLES = 30000;
  localparam int MIN_FREES = 1000;

  logic clk = 1'b0;
  logic cmd_valid;
  gg_cmd_t cmd;
  logic [NUM_PORTS-1:0] alloc_req;
  logic [NUM_PORTS-1:0] wr_req;
  gg_wr_req_t [NUM_PORTS-1:0] wr;
  logic [NUM_PORTS-1:0] rd_req;
  gg_rd_req_t [NUM_PORTS-1:0] rd;
  logic disc_valid;
  gg_disc_t disc;
  logic [NUM_PORTS-1:0][2:0] new_copies;

  always #5 clk = ~clk;

  formal_bm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_harness (
      .clk       (clk),
      .cmd_valid (cmd_valid),
      .cmd       (cmd),
      .alloc_req (alloc_req),
      .wr_req    (wr_req),
      .wr        (wr),
      .rd_req    (rd_req),
      .rd        (rd),
      .disc_valid(disc_valid),
      .disc      (disc),
      .new_copies(new_copies)
  );

  // Random pick among the cells that pass a filter, -1 when none does
  function automatic int pick(logic [NUM_CELLS-1:0] candidates);
    int count;
    int choice;
    count = $countones(candidates);
    if (count == 0) begin
      return -1;
    end
    choice = $urandom_range(count - 1);
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (candidates[c]) begin
        if (choice == 0) begin
          return c;
        end
        choice--;
      end
    end
    return -1;
  endfunction

  // Legal requests from the shadow state, new every cycle
  task automatic drive();
    logic [NUM_CELLS-1:0] writable;
    logic [NUM_CELLS-1:0] readable;
    int c;
    int link_to;
    int next;
    cmd_valid = $urandom_range(99) < 2;
    cmd = '0;
    cmd.op = CMD_WRITE;
    cmd.table_id = TBL_BM_ADMIT;
    cmd.index = CMD_INDEX_W'($urandom_range(NUM_PORTS));
    cmd.data[CELL_W-1:0] = CELL_W'($urandom_range(6));
    cmd.data[16+:4] = 4'($urandom_range(3));
    // Discards of one cell, or of two linked cells with the same copy count
    disc = '0;
    for (int k = 0; k < NUM_CELLS; k++) begin
      readable[k] = u_harness.u_shadow.held_q[k] && u_harness.u_shadow.written_q[k] &&
          u_harness.u_shadow.claimed_q[k] < u_harness.u_shadow.copies_q[k];
    end
    c = pick(readable);
    disc_valid = c >= 0 && $urandom_range(3) == 0;
    if (c >= 0) begin
      disc.head_cell = CELL_W'(c);
      disc.cell_cnt = 8'd1;
      disc.copies = COPY_W'(u_harness.u_shadow.copies_q[c]);
      disc.in_port = PORT_W'(u_harness.u_shadow.owner_q[c]);
      next = int'(u_harness.u_shadow.link_q[c]);
      if (u_harness.u_shadow.link_valid_q[c] && next != c && readable[next] &&
          u_harness.u_shadow.copies_q[next] == u_harness.u_shadow.copies_q[c] &&
          u_harness.u_shadow.owner_q[next] == u_harness.u_shadow.owner_q[c]) begin
        disc.cell_cnt = 8'd2;
      end
    end
    if ($urandom_range(19) == 0) begin
      disc_valid = 1'b1;
      disc = '0;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      alloc_req[p] = $urandom_range(2) == 0;
      new_copies[p] = 3'($urandom_range(NUM_PORTS, 1));
      for (int k = 0; k < NUM_CELLS; k++) begin
        writable[k] = u_harness.u_shadow.held_q[k] && u_harness.u_shadow.owner_q[k] == 2'(p) &&
            u_harness.u_shadow.claimed_q[k] == '0 &&
            !(disc_valid && disc.cell_cnt != '0 && disc.head_cell == CELL_W'(k)) &&
            !(disc_valid && disc.cell_cnt == 8'd2 &&
            u_harness.u_shadow.link_q[disc.head_cell[3:0]] == 4'(k));
        readable[k] = u_harness.u_shadow.held_q[k] && u_harness.u_shadow.written_q[k] &&
            u_harness.u_shadow.claimed_q[k] < u_harness.u_shadow.copies_q[k] &&
            !(disc_valid && disc.cell_cnt != '0 && disc.head_cell == CELL_W'(k)) &&
            !(disc_valid && disc.cell_cnt == 8'd2 &&
            u_harness.u_shadow.link_q[disc.head_cell[3:0]] == 4'(k));
      end
      wr[p] = '0;
      c = pick(writable);
      wr_req[p] = c >= 0 && $urandom_range(1) == 0;
      if (c >= 0) begin
        wr[p].cell_index = CELL_W'(c);
        wr[p].words = 3'($urandom_range(4, 1));
        writable[c] = 1'b0;
        link_to = pick(writable);
        if (link_to >= 0 && $urandom_range(1) == 0) begin
          wr[p].link_en = 1'b1;
          wr[p].next_cell = CELL_W'(link_to);
        end
      end
      rd[p] = '0;
      c = pick(readable);
      rd_req[p] = c >= 0 && $urandom_range(2) == 0;
      if (c >= 0) begin
        rd[p].cell_index = CELL_W'(c);
        rd[p].first = 1'($urandom_range(1));
        rd[p].words = 3'($urandom_range(4, 1));
        rd[p].copies = COPY_W'(u_harness.u_shadow.copies_q[c]);
        if (rd[p].copies == COPY_W'(1) && $urandom_range(1) == 0) begin
          rd[p].copies = '0;
        end
        rd[p].in_port = PORT_W'(u_harness.u_shadow.owner_q[c]);
      end
    end

  endtask

  int allocs;
  int frees;

  always @(posedge clk) begin
    if ((u_harness.alloc_gnt & u_harness.alloc_ok) != '0) begin
      allocs++;
    end
    if (u_harness.dut.u_free_list.wr_en) begin
      frees++;
    end
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    cmd_valid = 1'b0;
    cmd = '0;
    alloc_req = '0;
    wr_req = '0;
    wr = '0;
    rd_req = '0;
    rd = '0;
    disc_valid = 1'b0;
    disc = '0;
    new_copies = {NUM_PORTS{3'd1}};
    wait (u_harness.bm_init_done);
    repeat (CYCLES) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    if (frees < MIN_FREES) begin
      $error("only %0d cells freed in %0d cycles", frees, CYCLES);
    end
    $display("allocations %0d, frees %0d", allocs, frees);
    if (u_harness.u_shadow.report_covers() != 0) begin
      $error("a cover point was never hit");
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
