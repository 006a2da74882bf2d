// Shaper conformance properties under random legal items
module tb_ats_conformance;
  import gg_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int NUM_INST = 64;
  localparam int CYCLES = 40000;
  localparam int MIN_PASSED = 500;

  logic clk = 1'b0;
  gg_item_e kind;
  gg_item_t item_free;
  logic [3:0] now_step;
  logic [7:0] arrival_lag;
  logic window_start;

  int tracked;
  int tracked_group;

  always #5 clk = ~clk;

  formal_ats #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (NUM_INST)
  ) u_harness (
      .clk         (clk),
      .kind        (kind),
      .item_free   (item_free),
      .now_step    (now_step),
      .arrival_lag (arrival_lag),
      .window_start(window_start),
      .inst        (6'(tracked)),
      .group       (5'(tracked_group))
  );


  function automatic int other_group();
    int g;
    do begin
      g = $urandom_range(NUM_INST / 2 - 1);
    end while (g == tracked_group);
    return g;
  endfunction

  int sweep_next;
  int sweep_gap;

  task automatic drive();
    int roll;
    int cbs;
    kind = ITEM_NOP;
    item_free = '0;
    now_step = 4'($urandom_range(15));
    arrival_lag = 8'($urandom_range(255));
    window_start = $urandom_range(3) == 0;
    item_free.eof.port = PORT_W'($urandom_range(NUM_PORTS - 1));
    item_free.fwd.rx_prio = 3'($urandom_range(7));
    roll = $urandom_range(99);
    if (roll < 45) begin
      kind = ITEM_FRAME;
      item_free.eof.drop = $urandom_range(9) == 0 ? DROP_RX_ERROR : DROP_NONE;
      item_free.fwd.ats_en = $urandom_range(4) != 0;
      item_free.eof.len = LEN_W'($urandom_range(255));
      if (u_harness.configured_q && $urandom_range(1) == 0) begin
        cbs = int'(u_harness.own_cbs_q);
        item_free.fwd.ats_inst = INST_W'(tracked);
        item_free.eof.len = LEN_W'($urandom_range(cbs < 255 ? cbs : 255));
      end else begin
        item_free.fwd.ats_inst = INST_W'($urandom_range(NUM_INST - 1));
        if (item_free.fwd.ats_inst == INST_W'(tracked)) begin
          item_free.fwd.ats_en = 1'b0;
        end
      end
    end else if (roll < 60) begin
      kind = ITEM_CMD;
      item_free.cmd.op = $urandom_range(3) == 0 ? CMD_READ : CMD_WRITE;
      case ($urandom_range(3))
        0: begin
          item_free.cmd.table_id = TBL_ATS_INST;
          item_free.cmd.index = CMD_INDEX_W'(tracked);
          item_free.cmd.data[27:0] = 28'($urandom_range(1023));
          item_free.cmd.data[55:32] = 24'($urandom_range(255));
          item_free.cmd.data[73:64] = 10'(tracked_group);
          item_free.cmd.data[80] = $urandom_range(1);
        end
        1: begin
          item_free.cmd.table_id = TBL_ATS_INST;
          item_free.cmd.index = CMD_INDEX_W'($urandom_range(NUM_INST - 1));
          item_free.cmd.data[27:0] = 28'($urandom);
          item_free.cmd.data[55:32] = 24'($urandom);
          item_free.cmd.data[73:64] = 10'(other_group());
          item_free.cmd.data[80] = $urandom_range(1);
          if (item_free.cmd.index == CMD_INDEX_W'(tracked)) begin
            item_free.cmd.op = CMD_READ;
          end
        end
        2: begin
          item_free.cmd.table_id = TBL_ATS_GROUP;
          item_free.cmd.index = $urandom_range(1) ? CMD_INDEX_W'(tracked_group) :
              CMD_INDEX_W'($urandom_range(NUM_INST / 2 - 1));
          item_free.cmd.data[39:0] = 40'($urandom_range(20'hf_ffff));
          item_free.cmd.data[64] = $urandom_range(1);
        end
        default: begin
          item_free.cmd.table_id = TBL_ATS_PORT_GROUP;
          item_free.cmd.index = CMD_INDEX_W'($urandom_range(NUM_PORTS * 8 - 1));
          item_free.cmd.data[9:0] = 10'(other_group());
          item_free.cmd.data[16] = $urandom_range(1);
        end
      endcase
    end
    sweep_gap++;
    if (roll >= 60 && roll < 70 || sweep_gap == 8) begin
      kind = ITEM_SWEEP;
      item_free = '0;
      item_free.sweep_index = CMD_INDEX_W'(sweep_next);
      sweep_next = (sweep_next + 1) % NUM_INST;
    end
    if (kind == ITEM_SWEEP) begin
      sweep_gap = 0;
    end
  endtask

  int passed;
  int discarded;

  always @(posedge clk) begin
    if (u_harness.u_shadow.expect_out.frame) begin
      if (u_harness.item_out.eof.drop == DROP_NONE) begin
        passed++;
      end else begin
        discarded++;
      end
    end
  end

  initial begin
    tracked = $urandom_range(NUM_INST - 1);
    tracked_group = $urandom_range(NUM_INST / 2 - 1, 1);
    kind = ITEM_NOP;
    item_free = '0;
    now_step = '0;
    arrival_lag = '0;
    window_start = 1'b0;
    wait (u_harness.ats_init_done);
    repeat (CYCLES) begin
      @(negedge clk);
      drive();
    end
    repeat (8) begin
      @(negedge clk);
      kind = ITEM_SWEEP;
      item_free = '0;
      item_free.sweep_index = CMD_INDEX_W'(sweep_next);
      sweep_next = (sweep_next + 1) % NUM_INST;
    end
    if (passed < MIN_PASSED) begin
      $error("only %0d tracked frames passed", passed);
    end
    $display("tracked instance %0d: %0d passed, %0d discarded", tracked, passed, discarded);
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
