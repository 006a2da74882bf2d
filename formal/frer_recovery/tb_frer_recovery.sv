// Recovery properties under random legal items
module tb_frer_recovery;
  import gg_pkg::*;

  localparam int NUM_INST = 8;
  localparam int NUM_FUNCS = NUM_INST / 2;
  localparam int HISTORY_MAX = 32;
  localparam int CYCLES = 60000;

  logic clk = 1'b0;
  gg_item_e kind;
  gg_item_t item_free;
  gg_drop_e stage_drop;
  logic [MS_W-1:0] ms_count;
  gg_time_t ms_time;

  int tracked;
  int tracked_seq;
  int base;

  always #5 clk = ~clk;

  formal_frer #(
      .NUM_INST   (NUM_INST),
      .HISTORY_MAX(HISTORY_MAX)
  ) u_harness (
      .clk       (clk),
      .kind      (kind),
      .item_free (item_free),
      .stage_drop(stage_drop),
      .ms_count  (ms_count),
      .ms_time   (ms_time),
      .func      (2'(tracked)),
      .seq       (16'(tracked_seq))
  );

  task automatic drive();
    int roll;
    kind = ITEM_NOP;
    for (int w = 0; w < $bits(gg_item_t); w += 32) begin
      item_free[w+:32] = $urandom;
    end
    stage_drop = $urandom_range(9) == 0 ? DROP_GATE : DROP_NONE;
    if ($urandom_range(31) == 0) begin
      ms_count = ms_count + 1'b1;
      ms_time  = ms_time + MS_TIME;
    end
    item_free.now = ms_time + TIME_W'($urandom_range(1 << 20));
    item_free.eof.t_eof = ms_time + TIME_W'($urandom_range(1 << 20)) - TIME_W'(1 << 19);
    // Header items and cut EOF records pass without a look at the tables, so
    // they come rarely, as in the pipeline
    item_free.eof.header = $urandom_range(15) == 0;
    item_free.eof.announced = 1'b0;
    item_free.fwd.cut = !item_free.eof.header && $urandom_range(15) == 0;
    roll = $urandom_range(99);
    if (roll < 60) begin
      kind = ITEM_FRAME;
      item_free.fwd.stream_hit = $urandom_range(9) != 0;
      item_free.fwd.stream = INST_W'($urandom_range(NUM_INST - 1));
      item_free.eof.hdr.rtag = $urandom_range(19) != 0;
      item_free.eof.hdr.rtag_seq = 16'(base + $urandom_range(12) - 4);
      if ($urandom_range(3) == 0) begin
        base++;
      end
      if ($urandom_range(199) == 0) begin
        base = tracked_seq - 10;
      end
    end else if (roll < 70) begin
      kind = ITEM_CMD;
      item_free.cmd.op = $urandom_range(3) == 0 ? CMD_READ : CMD_WRITE;
      case ($urandom_range(
          5
      ))
        0: begin
          item_free.cmd.table_id = TBL_FRER_STREAM;
          item_free.cmd.index = CMD_INDEX_W'($urandom_range(NUM_INST - 1));
          item_free.cmd.data[9:0] = 10'($urandom_range(NUM_FUNCS - 1));
          item_free.cmd.data[25:16] = 10'($urandom_range(NUM_FUNCS - 1));
          item_free.cmd.data[15] = $urandom_range(7) != 0;
        end
        1: begin
          item_free.cmd.table_id = TBL_FRER_GEN;
          item_free.cmd.index = CMD_INDEX_W'($urandom_range(NUM_FUNCS + 1));
        end
        default: begin
          item_free.cmd.table_id = TBL_FRER_RECOV;
          item_free.cmd.index =
              CMD_INDEX_W'($urandom_range(3) == 0 ? tracked : $urandom_range(NUM_FUNCS + 1));
          item_free.cmd.data[13:8] = 6'($urandom_range(HISTORY_MAX, 2));
          item_free.cmd.data[0] = $urandom_range(4) == 0;
          item_free.cmd.data[31:16] = 16'($urandom_range(4));
        end
      endcase
      if ($urandom_range(
              99
          ) != 0 && item_free.cmd.index != CMD_INDEX_W'(tracked) &&
              item_free.cmd.table_id == TBL_FRER_RECOV) begin
        item_free.cmd.op = CMD_READ;
      end
    end else if (roll < 85) begin
      kind = ITEM_SWEEP;
      item_free.sweep_index = CMD_INDEX_W'($urandom_range(NUM_INST - 1));
    end
  endtask

  initial begin
    tracked = $urandom_range(NUM_FUNCS - 1);
    tracked_seq = $urandom_range(65535);
    base = tracked_seq - 20;
    kind = ITEM_NOP;
    item_free = '0;
    stage_drop = DROP_NONE;
    ms_count = '0;
    ms_time = '0;
    wait (u_harness.frer_init_done);
    repeat (CYCLES) begin
      @(negedge clk);
      drive();
    end
    repeat (8) begin
      @(negedge clk);
      kind = ITEM_NOP;
    end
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
