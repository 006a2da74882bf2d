// Read grant bound of gg_bm_sched under random requests
module tb_read_bound;
  import gg_pkg::*;

  parameter int NUM_SRC = 5;
  parameter int NUM_PORTS = NUM_SRC;
  parameter bit EN_CUT = 1'b1;
  localparam int CYCLES = 40000;
  localparam int PHASE_CYCLES = 400;

  logic clk = 1'b0;
  logic init_done;
  logic [NUM_SRC-1:0] wr_req;
  gg_wr_req_t [NUM_SRC-1:0] wr;
  logic [NUM_SRC-1:0] rd_req;
  gg_rd_req_t [NUM_SRC-1:0] rd;
  logic walker_req;

  always #5 clk = ~clk;

  formal_sched #(
      .NUM_SRC  (NUM_SRC),
      .NUM_PORTS(NUM_PORTS),
      .EN_CUT   (EN_CUT)
  ) u_harness (
      .clk       (clk),
      .init_done (init_done),
      .wr_req    (wr_req),
      .wr        (wr),
      .rd_req    (rd_req),
      .rd        (rd),
      .walker_req(walker_req)
  );

  // Phases. In a storm every source asks for urgent reads of one word and
  // urgent writes, so the round robin and the walker share set the wait, and
  // the walker asks again as soon as it may.
  logic storm;
  int unsigned load;

  function automatic gg_rd_req_t new_read();
    gg_rd_req_t r;
    r = gg_rd_req_t'($bits(gg_rd_req_t)'({$urandom, $urandom}));
    r.words = WORD_CNT_W'(storm ? 1 : $urandom_range(4, 1));
    r.first = storm ? 1'b0 : $urandom_range(3) == 0;
    r.urgent = storm ? 1'b1 : $urandom_range(1) == 0;
    return r;
  endfunction

  function automatic gg_wr_req_t new_write();
    gg_wr_req_t w;
    w = gg_wr_req_t'($bits(gg_wr_req_t)'({$urandom, $urandom}));
    w.words = WORD_CNT_W'(storm ? 1 : $urandom_range(4, 1));
    w.urgent = storm || $urandom_range(1) == 0;
    return w;
  endfunction

  // Grants as the scheduler took them at the last clock edge
  logic [NUM_SRC-1:0] rd_taken;
  logic [NUM_SRC-1:0] wr_taken;
  logic walker_taken;

  always @(posedge clk) begin
    rd_taken <= u_harness.rd_gnt;
    wr_taken <= u_harness.wr_gnt;
    walker_taken <= u_harness.sel_disc;
  end

  // A request is held until its grant, except that now and then it is
  // dropped or its record changes, which ends its wait
  task automatic drive();
    int unsigned pick;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (rd_req[s] && rd_taken[s]) begin
        rd_req[s] = $urandom_range(99) < load;
        rd[s] = new_read();
      end else if (rd_req[s]) begin
        pick = $urandom_range(63);
        if (pick == 0) begin
          rd_req[s] = 1'b0;
        end else if (pick == 1) begin
          rd[s] = new_read();
        end
      end else if ($urandom_range(99) < load) begin
        rd_req[s] = 1'b1;
        rd[s] = new_read();
      end

      if (wr_req[s] && wr_taken[s]) begin
        wr_req[s] = $urandom_range(99) < load;
        wr[s] = new_write();
      end else if (wr_req[s]) begin
        pick = $urandom_range(63);
        if (pick == 0) begin
          wr_req[s] = 1'b0;
        end else if (pick == 1) begin
          wr[s] = new_write();
        end
      end else if ($urandom_range(99) < load) begin
        wr_req[s] = 1'b1;
        wr[s] = new_write();
      end
    end

    if (walker_taken) begin
      walker_req = 1'b0;
    end else if (!walker_req) begin
      walker_req = storm || $urandom_range(99) < load;
    end
  endtask

  initial begin
    init_done = 1'b0;
    wr_req = '0;
    wr = '0;
    rd_req = '0;
    rd = '0;
    walker_req = 1'b0;
    storm = 1'b0;
    load = 50;
  end

  always @(negedge clk) begin
    if (u_harness.rst_n && init_done) begin
      drive();
    end
  end

  initial begin
    repeat (8) @(negedge clk);
    init_done = 1'b1;

    for (int phase = 0; phase < CYCLES / PHASE_CYCLES; phase++) begin
      storm = phase % 3 == 2;
      load  = storm ? 100 : $urandom_range(90, 10);
      repeat (PHASE_CYCLES) @(negedge clk);
    end

    repeat (8) @(negedge clk);
    if (u_harness.report_covers() != 0) begin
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
