// Testbench of the stream gates, checked against a model of the specification
module tb_psfp_gate;
  import gg_pkg::*;
  import gg_psfp_pkg::*;

  localparam longint INCR = 204800;  // 3.125 ns of local and gPTP time
  localparam int INIT_CYCLES = NUM_SGATES * 2 * SGATE_LIST;
  localparam int WATCHDOG = 200000;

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

  // Reference model. It keeps the admin tables, both list banks and the
  // schedule in force per gate, and gives the state every gate must show in
  // every cycle from the gPTP time two cycles earlier, by a modulo over the
  // cycle time rather than by stepping through entries.
  localparam longint unsigned LEAD_NS = 512;
  localparam int FRAME_DELAY_MIN = 10;
  localparam int FRAME_DELAY_MAX = 270;

  logic [63:0] ptp_history[WATCHDOG+8];
  gg_time_t now_history[WATCHDOG+8];
  logic [4:0] expected_state[NUM_SGATES][WATCHDOG+8];
  bit expected_event[NUM_SGATES][WATCHDOG+8];

  logic [127:0] model_admin[NUM_SGATES];
  logic [36:0] model_list[NUM_SGATES][2][SGATE_LIST];
  int model_bank[NUM_SGATES];
  bit model_running[NUM_SGATES];
  bit model_pending[NUM_SGATES];
  logic [4:0] model_stopped[NUM_SGATES];
  bit model_stop_next[NUM_SGATES];
  longint unsigned model_start[NUM_SGATES];
  longint unsigned model_cycle[NUM_SGATES];
  int model_length[NUM_SGATES];
  logic [36:0] model_oper[NUM_SGATES][SGATE_LIST];
  longint unsigned model_boundary[NUM_SGATES];
  longint unsigned model_pend_cycle[NUM_SGATES];
  int model_pend_length[NUM_SGATES];
  int model_epoch[NUM_SGATES];
  longint model_entry_id[NUM_SGATES];

  bit random_view = 1'b0;
  bit read_waiting = 1'b0;
  logic [CMD_DATA_W-1:0] read_expected;
  gg_table_e read_table;
  int read_gate;
  int view_checks = 0;
  int frame_checks = 0;
  int read_checks = 0;
  int pending_reads = 0;
  int changes_seen[NUM_SGATES];
  int longest_fetch = 0;

  function automatic void model_reset();
    for (int g = 0; g < NUM_SGATES; g++) begin
      model_admin[g] = '0;
      for (int b = 0; b < 2; b++) for (int e = 0; e < SGATE_LIST; e++) model_list[g][b][e] = '0;
      model_bank[g] = 0;
      model_running[g] = 1'b0;
      model_pending[g] = 1'b0;
      model_stopped[g] = '0;
      model_stop_next[g] = 1'b0;
      model_epoch[g] = 0;
      model_entry_id[g] = -1;
      changes_seen[g] = 0;
    end
  endfunction

  // State of the running list at gPTP time x, and an id of the entry
  function automatic logic [4:0] schedule_state(int g, longint unsigned x, output longint id);
    longint unsigned offset = (x - model_start[g]) % model_cycle[g];
    longint unsigned turn = (x - model_start[g]) / model_cycle[g];
    longint unsigned entry_start = 0, entry_end;
    for (int e = 0; e < model_length[g]; e++) begin
      entry_end = entry_start + longint'(model_oper[g][e][31:0]);
      if (e == model_length[g] - 1 || entry_end > model_cycle[g]) entry_end = model_cycle[g];
      if (offset < entry_end) begin
        id = (longint'(model_epoch[g]) << 48) + longint'(turn << 5) + e;
        return model_oper[g][e][36:32];
      end
      entry_start = entry_end;
    end
    id = -2;
    return 'x;
  endfunction

  // First boundary of the new schedule later than the change time plus the lead
  function automatic longint unsigned model_placement(longint unsigned start, longint unsigned base,
                                                      longint unsigned cycle_ns);
    if (base > start) return base;
    return start - (start - base) % cycle_ns + cycle_ns;
  endfunction

  // Cycle n: the state every gate shows, from what happened before n
  function automatic void model_cycle_step(int n);
    longint id;
    for (int g = 0; g < NUM_SGATES; g++) begin
      bit event_now = 1'b0;
      if (model_stop_next[g]) begin
        model_stop_next[g] = 1'b0;
        event_now = 1'b1;
      end
      if (model_pending[g] && n >= 2 && ptp_history[n-2] >= model_boundary[g]) begin
        model_bank[g] = 1 - model_bank[g];
        for (int e = 0; e < SGATE_LIST; e++) model_oper[g][e] = model_list[g][model_bank[g]][e];
        model_start[g] = model_boundary[g];
        model_cycle[g] = model_pend_cycle[g];
        model_length[g] = model_pend_length[g];
        model_running[g] = 1'b1;
        model_pending[g] = 1'b0;
        model_epoch[g]++;
        event_now = 1'b1;
      end
      if (model_running[g]) begin
        expected_state[g][n] = schedule_state(g, ptp_history[n-2], id);
        if (id != model_entry_id[g]) event_now = 1'b1;
        model_entry_id[g] = id;
      end else begin
        expected_state[g][n] = model_stopped[g];
        model_entry_id[g] = -1;
      end
      expected_event[g][n] = event_now;
      if (event_now) changes_seen[g]++;
    end
  endfunction

  // Item of cycle n, in force from n + 1
  function automatic void model_item(int n, gg_item_t item);
    int g, e;
    logic [CMD_DATA_W-1:0] data = item.cmd.data;
    if (item.kind != ITEM_CMD) return;
    if (item.cmd.table_id == TBL_SGATE && item.cmd.index < NUM_SGATES) begin
      g = int'(item.cmd.index);
      if (item.cmd.op == CMD_READ) begin
        read_expected = '0;
        read_expected[127:1] = model_admin[g][127:1];
      end else begin
        model_admin[g] = data[127:0];
        if (data[0]) begin
          if (!data[1] || data[63:32] == 0 || data[11:7] == 0 || data[11:7] > SGATE_LIST) begin
            model_running[g] = 1'b0;
            model_pending[g] = 1'b0;
            model_stopped[g] = data[6:2];
            model_stop_next[g] = 1'b1;
          end else begin
            model_pending[g] = 1'b1;
            model_boundary[g] = model_placement(ptp_history[n-1] + LEAD_NS, data[127:64], data[63:32]);
            model_pend_cycle[g] = data[63:32];
            model_pend_length[g] = int'(data[11:7]);
          end
        end
      end
    end else if (item.cmd.table_id == TBL_SGATE_GCL && item.cmd.index < NUM_SGATES * SGATE_LIST) begin
      g = int'(item.cmd.index) / SGATE_LIST;
      e = int'(item.cmd.index) % SGATE_LIST;
      if (item.cmd.op == CMD_READ) begin
        read_expected = '0;
        read_expected[36:0] = model_list[g][1-model_bank[g]][e];
      end else begin
        model_list[g][1-model_bank[g]][e] = data[36:0];
      end
    end else if (item.cmd.op == CMD_READ) begin
      read_expected = '0;
    end
    if (item.cmd.op == CMD_READ) begin
      read_waiting = 1'b1;
      read_table = item.cmd.table_id;
      read_gate = (item.cmd.table_id == TBL_SGATE) ? int'(item.cmd.index) : -1;
    end
  endfunction

  // Frames are judged the way the filter stage does, from the view alone
  function automatic psfp_sg_state_t judged_state(psfp_sg_view_t gate_view, gg_time_t t_eof);
    return (gate_view.settled || !gg_time_after(gate_view.change_time, t_eof)) ? gate_view.state :
        gate_view.prev_state;
  endfunction

  int start_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_cycle  = -1;
      read_waiting = 1'b0;
    end else begin
      automatic int n = int'(cycle);
      automatic int g = int'(view_gate);
      if (start_cycle < 0) start_cycle = n;
      ptp_history[n] = tb_ptp_now[PTP_TIME_W-1-:64];
      now_history[n] = tb_now;
      if (n >= start_cycle + 2) begin
        model_cycle_step(n);

        // the view of this cycle
        view_checks++;
        check(view.state == psfp_sg_state_t'(expected_state[g][n]),
              $sformatf("gate %0d shows %h, expected %h", g, view.state, expected_state[g][n]));

        // a frame that ended earlier, with no more than one change since
        if (!init_busy && n - FRAME_DELAY_MAX > start_cycle + 2) begin
          automatic int m = n - $urandom_range(FRAME_DELAY_MIN, FRAME_DELAY_MAX);
          automatic int events = 0;
          for (int k = m + 1; k <= n; k++) events += int'(expected_event[g][k]);
          if (events <= 1) begin
            frame_checks++;
            check(judged_state(view, now_history[m]) == psfp_sg_state_t'(expected_state[g][m]),
                  $sformatf("frame of gate %0d ending in cycle %0d judged %h, expected %h", g, m,
                            judged_state(view, now_history[m]), expected_state[g][m]));
          end
        end

        // read-back of the cycle before
        if (read_waiting) begin
          read_waiting = 1'b0;
          if (read_table == TBL_SGATE && read_gate < NUM_SGATES) begin
            read_expected[128] = model_pending[read_gate];
            read_expected[129] = model_running[read_gate];
            read_expected[134:130] = expected_state[read_gate][n];
            if (model_pending[read_gate]) pending_reads++;
          end
          read_checks++;
          check(gate_rsp_s2 == read_expected,
                $sformatf("read of table %0d answered %h, expected %h", read_table, gate_rsp_s2[134:0],
                          read_expected[134:0]));
        end
      end
      model_item(n, item_s1);
      for (int gate = 0; gate < NUM_SGATES; gate++)
        if (int'(u_dut.u_gate_chk.wait_q[gate]) > longest_fetch) longest_fetch = int'(u_dut.u_gate_chk.wait_q[gate]);
      if (random_view) view_gate <= SGATE_W'($urandom_range(0, NUM_SGATES - 1));
    end
  end

  // Stimulus helpers
  task automatic write_list(int g, logic [36:0] entries[$]);
    foreach (entries[e]) table_write(TBL_SGATE_GCL, g * SGATE_LIST + e, CMD_DATA_W'(entries[e]));
  endtask

  function automatic logic [36:0] list_entry(int state, longint interval_ns);
    return {5'(state), 32'(interval_ns)};
  endfunction

  function automatic longint unsigned ptp_ns();
    return longint'(tb_ptp_now[PTP_TIME_W-1-:64]);
  endfunction

  // Idle, with reads of a random gate table at least eight cycles apart
  // and a sweep op now and then
  task automatic run_for(longint duration_ns, bit reads = 1'b1);
    longint unsigned stop_ns = ptp_ns() + duration_ns;
    logic [CMD_DATA_W-1:0] data;
    while (ptp_ns() < stop_ns) begin
      int pick = $urandom_range(0, 15);
      if (reads && pick == 0) begin
        table_read(TBL_SGATE, $urandom_range(0, NUM_SGATES - 1), data);
        idle(7);
      end else if (reads && pick == 1) begin
        table_read(TBL_SGATE_GCL, $urandom_range(0, NUM_SGATES * SGATE_LIST - 1), data);
        idle(7);
      end else if (pick == 2) begin
        gg_item_t item = '0;
        item.kind = ITEM_SWEEP;
        item.now = tb_now;
        item.sweep_index = CMD_INDEX_W'($urandom_range(0, 63));
        item_s1 <= item;
        @(posedge clk);
      end else begin
        idle();
      end
    end
  endtask

  // A list for gate g. Gates 0 to 15 step every 2 us, so they change
  // together, and the others take intervals of 2 to 6 us, with some lists
  // cut by their cycle end and some stretched to it.
  function automatic void make_list(int g, int salt, output logic [36:0] entries[$],
                                    output longint cycle_ns);
    int length;
    longint total = 0;
    entries = {};
    if (g < 16) begin
      length = 2 + (g + salt) % 8;
      cycle_ns = 16000;
      for (int e = 0; e < length; e++) entries.push_back(list_entry($urandom_range(0, 31) | (e % 2), 2000));
    end else begin
      length = 1 + (g + salt) % 6;
      for (int e = 0; e < length; e++) begin
        longint interval = 2000 + 500 * $urandom_range(0, 8);
        entries.push_back(list_entry($urandom_range(0, 31) ^ (e % 2), interval));
        total += interval;
      end
      case ((g + salt) % 3)
        0: cycle_ns = 16000;
        1: cycle_ns = total + 3000;
        default: cycle_ns = (total > 6000) ? total - 1500 : total;
      endcase
      if (cycle_ns < 4000) cycle_ns = 4000;
      // a cut entry keeps the minimum interval
      total = 0;
      foreach (entries[e]) begin
        if (total < cycle_ns && total + longint'(entries[e][31:0]) > cycle_ns && cycle_ns - total < 2000)
          cycle_ns = total + 2000;
        total += longint'(entries[e][31:0]);
      end
    end
  endfunction

  // Every gate runs its own list from one base time, so all 32 take over in
  // one cycle, gates 0 to 15 change together every 2 us, and gates on a
  // 16 us cycle wrap together.
  task automatic start_all(int salt, longint unsigned base_ns);
    logic [36:0] entries[$];
    longint cycle_ns;
    for (int g = 0; g < NUM_SGATES; g++) begin
      make_list(g, salt, entries, cycle_ns);
      write_list(g, entries);
      table_write(TBL_SGATE, g, sgate_entry(1, 1, g % 32, entries.size(), cycle_ns, base_ns));
    end
  endtask

  task automatic finish_model_checks(int gates_changing);
    int changing = 0;
    for (int g = 0; g < NUM_SGATES; g++) if (changes_seen[g] > 3) changing++;
    check(changing >= gates_changing, $sformatf("%0d gates changed entry more than three times", changing));
    check(frame_checks > 1000 && view_checks > 1000,
          $sformatf("only %0d frame and %0d view checks", frame_checks, view_checks));
    $display("model checks: %0d views, %0d frames, %0d reads (%0d while pending), longest fetch %0d cycles",
             view_checks, frame_checks, read_checks, pending_reads, longest_fetch);
  endtask

  // All 32 gates on different lists with intervals at the minimum, then
  // half of them stopped
  task automatic test_lists();
    random_view = 1'b1;
    start_all(0, ptp_ns() + 60000);
    run_for(120000);
    for (int g = 0; g < NUM_SGATES; g += 2) table_write(TBL_SGATE, g, sgate_entry(1, 0, 31 - g, 4, 16000, 0));
    run_for(20000);
    finish_model_checks(NUM_SGATES);
  endtask

  // New lists on running gates, on boundaries found from a base in the past,
  // from one within a few ns of the 512 ns lead, and from one far in the
  // future. Changes are 100 cycles apart.
  task automatic test_replace();
    logic [36:0] entries[$];
    longint cycle_ns;
    logic [CMD_DATA_W-1:0] data;
    random_view = 1'b1;
    start_all(0, ptp_ns() + 60000);
    run_for(80000);
    for (int g = 0; g < NUM_SGATES; g++) begin
      make_list(g, 3, entries, cycle_ns);
      write_list(g, entries);
    end
    for (int g = 0; g < NUM_SGATES; g++) begin
      longint unsigned base_ns = (g % 5 == 4) ? ptp_ns() + 30000 + 1000 * g :
          (g % 5 == 3) ? ptp_ns() + 505 + g % 16 : 1000 * g;
      make_list(g, 3, entries, cycle_ns);
      table_write(TBL_SGATE, g, sgate_entry(1, 1, 0, entries.size(), cycle_ns, base_ns));
      idle(40);
      table_read(TBL_SGATE, g, data);
      check(data[128], $sformatf("gate %0d not pending after its config change", g));
      idle(58);
    end
    run_for(100000);
    finish_model_checks(NUM_SGATES);
  endtask

  // While a change waits for its boundary the gate goes on as before: gate 5
  // has never run and stays closed, gate 6 is stopped open and stays open,
  // and gate 7 runs its old list. TBL_SGATE reads pending and TBL_SGATE_GCL
  // reads the new list. After the boundary TBL_SGATE_GCL reads the old list.
  task automatic test_pending();
    int gates[3] = '{5, 6, 7};
    logic [36:0] list_a[$], list_b[$];
    logic [CMD_DATA_W-1:0] data;
    int waiting_reads = 0;
    random_view = 1'b1;
    list_a = '{list_entry(5'h01, 3000), list_entry(5'h00, 2000), list_entry(5'h0b, 4000)};
    list_b = '{list_entry(5'h00, 2500), list_entry(5'h17, 2500)};

    table_write(TBL_SGATE, 6, sgate_entry(1, 0, 5'h01, 0, 0, 0));
    write_list(7, list_a);
    table_write(TBL_SGATE, 7, sgate_entry(1, 1, 0, 3, 9000, ptp_ns() + 2000));
    run_for(30000, 1'b0);

    foreach (gates[i]) write_list(gates[i], list_b);
    table_write(TBL_SGATE, 5, sgate_entry(1, 1, 5'h1f, 2, 5000, ptp_ns() + 20000));
    idle(100);
    table_write(TBL_SGATE, 6, sgate_entry(1, 1, 5'h1f, 2, 5000, ptp_ns() + 20000));
    idle(100);
    table_write(TBL_SGATE, 7, sgate_entry(1, 1, 5'h1f, 2, 5000, 0));

    while (u_dut.pending_q[5] || u_dut.pending_q[6] || u_dut.pending_q[7]) begin
      foreach (gates[i]) begin
        int g = gates[i];
        table_read(TBL_SGATE, g, data);
        idle(7);
        if (data[128]) begin
          waiting_reads++;
          check(data[129] == (g == 7), $sformatf("gate %0d reads running %0d while pending", g, data[129]));
          if (g == 5) check(data[134:130] == 5'h00, $sformatf("gate 5 shows %h while pending", data[134:130]));
          if (g == 6) check(data[134:130] == 5'h01, $sformatf("gate 6 shows %h while pending", data[134:130]));
          table_read(TBL_SGATE_GCL, g * SGATE_LIST + 1, data);
          idle(7);
          check(data[36:0] == list_b[1], $sformatf("gate %0d admin entry 1 reads %h while pending", g,
                                                   data[36:0]));
        end
      end
    end
    check(waiting_reads >= 30, $sformatf("only %0d reads while pending", waiting_reads));

    run_for(12000, 1'b0);
    foreach (gates[i]) begin
      int g = gates[i];
      table_read(TBL_SGATE, g, data);
      idle(7);
      check(!data[128] && data[129], $sformatf("gate %0d after its boundary reads pending %0d running %0d", g,
                                               data[128], data[129]));
      for (int e = 0; e < 3; e++) begin
        table_read(TBL_SGATE_GCL, g * SGATE_LIST + e, data);
        idle(7);
        check(data[36:0] == ((g == 7) ? list_a[e] : 37'd0),
              $sformatf("gate %0d admin entry %0d after the boundary reads %h", g, e, data[36:0]));
      end
    end
    run_for(10000);
    finish_model_checks(3);
  endtask

  // Clearing after reset, one list word per cycle
  task automatic clear_after_reset();
    init_busy <= 1'b1;
    for (int i = 0; i < INIT_CYCLES; i++) begin
      init_index <= SG_LIST_ADDR_W'(i);
      @(posedge clk);
    end
    init_busy <= 1'b0;
  endtask

  // A reset with every gate running and four changes pending. The tables
  // are read in the first cycle after clearing, and the lists started again.
  task automatic test_reset();
    logic [CMD_DATA_W-1:0] data;
    random_view = 1'b1;
    start_all(0, ptp_ns() + 30000);
    run_for(50000);
    for (int g = 0; g < 4; g++) table_write(TBL_SGATE, g, sgate_entry(1, 1, 0, 2, 8000, ptp_ns() + 40000));
    run_for(3000);
    item_s1 <= '0;
    #0.5 rst_n = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    clear_after_reset();
    table_read(TBL_SGATE, 0, data);
    check(data == '0, $sformatf("gate 0 reads %h after reset", data[134:0]));
    idle(7);
    table_read(TBL_SGATE_GCL, 1, data);
    check(data == '0, $sformatf("gate 0 entry 1 reads %h after reset", data[36:0]));
    idle(7);
    start_all(1, ptp_ns() + 30000);
    run_for(100000);
    finish_model_checks(NUM_SGATES);
  endtask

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
        idle(6);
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
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "readback";
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    clear_after_reset();
    idle(4);

    case (test_name)
      "readback": test_readback();
      "change": test_change();
      "lists": test_lists();
      "replace": test_replace();
      "pending": test_pending();
      "reset": test_reset();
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
