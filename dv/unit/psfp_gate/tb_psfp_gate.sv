// Testbench of the stream gates: table read-back and the state shown around a change
module tb_psfp_gate;
  import gg_pkg::*;
  import gg_psfp_pkg::*;

  localparam longint INCR = 204800;  // 3.125 ns of local and gPTP time
  localparam int INIT_CYCLES = NUM_SGATES * 2 * SGATE_LIST;
  localparam int WATCHDOG = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string test_name;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  // Time, both clocks at zero when reset ends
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

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic init_busy;
  logic [SG_LIST_ADDR_W-1:0] init_index;
  gg_item_t item_s1;
  logic [SGATE_W-1:0] view_gate;
  psfp_sg_view_t view;
  logic [CMD_DATA_W-1:0] gate_rsp_s2;

  gg_psfp_gate u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .tb_now     (tb_now),
      .tb_ptp_now (tb_ptp_now),
      .init_busy  (init_busy),
      .init_index (init_index),
      .item_s1    (item_s1),
      .view_gate  (view_gate),
      .view       (view),
      .gate_rsp_s2(gate_rsp_s2)
  );

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // Items, one per cycle
  task automatic idle(int cycles = 1);
    repeat (cycles) begin
      item_s1 <= '0;
      @(posedge clk);
    end
  endtask

  task automatic command(gg_cmd_op_e op, gg_table_e table_id, int index, logic [CMD_DATA_W-1:0] data);
    gg_item_t item = '0;
    item.kind = ITEM_CMD;
    item.now = tb_now;
    item.cmd.op = op;
    item.cmd.table_id = table_id;
    item.cmd.index = CMD_INDEX_W'(index);
    item.cmd.data = data;
    item_s1 <= item;
    @(posedge clk);
  endtask

  task automatic table_write(gg_table_e table_id, int index, logic [CMD_DATA_W-1:0] data);
    command(CMD_WRITE, table_id, index, data);
    idle();
  endtask

  // The answer is on gate_rsp_s2 in the cycle after the command
  task automatic table_read(gg_table_e table_id, int index, output logic [CMD_DATA_W-1:0] data);
    command(CMD_READ, table_id, index, '0);
    item_s1 <= '0;
    #0.5 data = gate_rsp_s2;
    @(posedge clk);
  endtask

  function automatic logic [CMD_DATA_W-1:0] gcl_entry(int state, int interval_ns);
    logic [CMD_DATA_W-1:0] data = '0;
    data[31:0] = 32'(interval_ns);
    data[36:32] = 5'(state);
    return data;
  endfunction

  function automatic logic [CMD_DATA_W-1:0] sgate_entry(bit change, bit enable, int init_state, int length,
                                                        longint cycle_ns, longint base_ns);
    logic [CMD_DATA_W-1:0] data = '0;
    data[0] = change;
    data[1] = enable;
    data[6:2] = 5'(init_state);
    data[11:7] = 5'(length);
    data[63:32] = 32'(cycle_ns);
    data[127:64] = 64'(base_ns);
    return data;
  endfunction

  // Every list entry of a few gates holds its own value, and the admin
  // parameters read back as written
  task automatic test_readback();
    int gates[5] = '{0, 1, 3, 16, 31};
    int entries[3] = '{0, 1, 15};
    logic [CMD_DATA_W-1:0] data, expected;

    foreach (gates[i])
      foreach (entries[j]) table_write(TBL_SGATE_GCL, gates[i] * 16 + entries[j],
                                       gcl_entry(gates[i] + entries[j], 5000 + 100 * gates[i] + entries[j]));
    foreach (gates[i]) table_write(TBL_SGATE, gates[i], sgate_entry(0, 1, i + 1, 3, 9000 + i, 77000 + i));

    foreach (gates[i])
      foreach (entries[j]) begin
        expected = gcl_entry(gates[i] + entries[j], 5000 + 100 * gates[i] + entries[j]);
        table_read(TBL_SGATE_GCL, gates[i] * 16 + entries[j], data);
        check(data == expected, $sformatf("gate %0d list entry %0d reads %h, expected %h", gates[i], entries[j],
                                          data[36:0], expected[36:0]));
      end
    foreach (gates[i]) begin
      expected = sgate_entry(0, 1, i + 1, 3, 9000 + i, 77000 + i);
      table_read(TBL_SGATE, gates[i], data);
      check(data[127:1] == expected[127:1], $sformatf("gate %0d parameters read %h, expected %h", gates[i],
                                                      data[127:1], expected[127:1]));
    end

    // tables of the filters and meters are not answered here
    for (int index = 0; index < 4; index++) begin
      table_read(TBL_FILTER, index, data);
      check(data == '0, $sformatf("filter entry %0d read answered by the gates with %h", index, data[134:0]));
    end
  endtask

  // A gate list open 2 us and closed 2 us. Every change must be shown two
  // cycles after gPTP time reaches it, and from the next cycle on the gate
  // must offer the old state and the change time, not settled. Reads of
  // another table every cycle must not hold the list back.
  task automatic test_change();
    localparam int GATE = 2;
    localparam longint BASE_NS = 20000;
    localparam longint HALF_NS = 2000;
    logic [CMD_DATA_W-1:0] data;
    psfp_sg_state_t shown, old_state;
    longint change_cycle, change_time;
    int changes = 0;

    view_gate = SGATE_W'(GATE);
    table_write(TBL_SGATE_GCL, GATE * 16, gcl_entry(1, int'(HALF_NS)));
    table_write(TBL_SGATE_GCL, GATE * 16 + 1, gcl_entry(0, int'(HALF_NS)));
    table_write(TBL_SGATE, GATE, sgate_entry(1, 1, 0, 2, 2 * HALF_NS, BASE_NS));

    // changes 2 to 4 come under a flood of filter reads, with no gap
    wait (tb_ptp_now[PTP_TIME_W-1-:64] >= 64'(BASE_NS - 100));
    shown = view.state;
    for (int step = 0; step < 6; step++) begin
      longint edge_ns = BASE_NS + step * HALF_NS;
      bit flood = step >= 2 && step <= 4;
      longint reached_cycle = -1;
      change_cycle = -1;
      while (reached_cycle < 0 || cycle < reached_cycle + 12) begin
        if (flood) command(CMD_READ, TBL_FILTER, 7, '0);
        else idle();
        if (reached_cycle < 0 && longint'(tb_ptp_now[PTP_TIME_W-1-:64]) >= edge_ns) reached_cycle = cycle;
        if (view.state != shown && change_cycle < 0) begin
          old_state = shown;
          shown = view.state;
          change_cycle = cycle;
          change_time = longint'(tb_now);
        end
      end
      check(change_cycle == reached_cycle + 2,
            $sformatf("change %0d at %0d ns shown in cycle %0d, gPTP time reached it in cycle %0d", step, edge_ns,
                      change_cycle, reached_cycle));
      check(shown.open == (step % 2 == 0), $sformatf("change %0d shows open %0d", step, shown.open));
      if (change_cycle >= 0) begin
        changes++;
        check(!view.settled && view.prev_state == old_state && longint'(view.change_time) == change_time,
              $sformatf("after change %0d: settled %0d, old state %h (expected %h), change time %h (expected %h)",
                        step, view.settled, view.prev_state, old_state, view.change_time, change_time));
      end
      if (!flood) begin
        idle();
        table_read(TBL_SGATE, GATE, data);
        check(data[129] && data[134:130] == 5'(shown),
              $sformatf("after change %0d the gate reads running %0d state %h", step, data[129], data[134:130]));
      end
    end
    check(changes == 6, $sformatf("%0d of 6 changes seen", changes));
  endtask

  // Reset, clearing and dispatch
  initial begin
    item_s1 = '0;
    view_gate = '0;
    init_busy = 1'b1;
    init_index = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "readback";
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int i = 0; i < INIT_CYCLES; i++) begin
      init_index <= SG_LIST_ADDR_W'(i);
      @(posedge clk);
    end
    init_busy <= 1'b0;
    idle(4);

    case (test_name)
      "readback": test_readback();
      "change": test_change();
      default: check(0, $sformatf("unknown test %s", test_name));
    endcase

    idle(4);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("cycle watchdog");
      $finish;
    end
  end

endmodule
