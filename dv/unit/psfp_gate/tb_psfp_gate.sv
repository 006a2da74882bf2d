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

  // Filter stage beside the gates, for the cut-through decision. Its gate
  // view comes from the testbench.
  localparam int CUT_PORTS = 13;
  localparam int CUT_HOST = CUT_PORTS - 1;

  gg_item_t filter_item;
  gg_cut_cfg_t cut_cfg;
  logic frer_en_next;
  logic frer_en_s1;
  psfp_sg_view_t filter_view;
  gg_item_t filter_item_s1;
  logic filter_meter_rd;
  gg_inst_t filter_meter_id;
  logic [SGATE_W-1:0] filter_view_gate;
  psfp_stage_t filter_stage;
  logic [CMD_DATA_W-1:0] filter_rsp;

  gg_psfp_filter #(
      .NUM_PORTS(CUT_PORTS),
      .NUM_INST (512),
      .EN_CUT   (1'b1)
  ) u_filter (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_busy          (init_busy),
      .init_index         (9'(init_index)),
      .lkp_psfp_item      (filter_item),
      .csr_cut_cfg        (cut_cfg),
      .frer_psfp_stream_en(frer_en_s1),
      .item_s1            (filter_item_s1),
      .meter_rd_s1        (filter_meter_rd),
      .meter_id_s1        (filter_meter_id),
      .view_gate          (filter_view_gate),
      .view               (filter_view),
      .stage_s2           (filter_stage),
      .filter_rsp_s2      (filter_rsp)
  );

  always @(posedge clk) frer_en_s1 <= frer_en_next;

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

  // Cut-through decision of the filter stage. Each case is a header item and,
  // two cycles behind it, the EOF record of its frame, whose lookup fields
  // differ from the header item's. The expected decision follows the rule of
  // the specification: no lookup drop, a stream whose filter enables no
  // maximum SDU, gate, meter or ATS instance and no FRER function, no PTP
  // event, and every destination a network port that is enabled, no faster
  // than the ingress port and has the priority in its mask.
  localparam int CUT_SLOW_EGRESS = 3;
  localparam int CUT_FAST_INGRESS = 5;
  localparam int CUT_LOW_MASK = 4;
  localparam int CUT_DISABLED = 11;

  typedef struct {
    int port;
    logic [15:0] dst;
    int prio;
    int stream;
    bit frer;
    bit ptp;
    int msg_type;
    gg_drop_e drop;
  } cut_case_t;

  logic [CMD_DATA_W-1:0] filter_entries[int];

  function automatic logic [CMD_DATA_W-1:0] filter_entry(bit sdu_en, int max_sdu, bit block_en,
                                                         bit gate_en, bit meter_en, bit ats_en);
    logic [CMD_DATA_W-1:0] data = '0;
    data[13:0] = 14'(max_sdu);
    data[14] = sdu_en;
    data[15] = block_en;
    data[16] = gate_en;
    data[21:17] = 5'd2;
    data[22] = meter_en;
    data[33:23] = 11'd9;
    data[34] = ats_en;
    data[45:35] = 11'd17;
    return data;
  endfunction

  function automatic bit cut_expected(cut_case_t c);
    logic [CMD_DATA_W-1:0] entry = '0;
    if (c.stream >= 0 && c.stream < 512 && filter_entries.exists(c.stream)) begin
      entry = filter_entries[c.stream];
    end
    if (c.drop != DROP_NONE || c.dst == '0 || c.frer) return 0;
    if (entry[14] || entry[16] || entry[22] || entry[34]) return 0;
    if (c.ptp && c.msg_type < 8) return 0;
    for (int e = 0; e < 16; e++) begin
      if (c.dst[e]) begin
        if (e >= CUT_HOST || e == CUT_DISABLED) return 0;
        if (e == CUT_SLOW_EGRESS && c.port == CUT_FAST_INGRESS) return 0;
        if (e == CUT_LOW_MASK && c.prio >= 4) return 0;
      end
    end
    return 1;
  endfunction

  function automatic gg_item_t cut_item(cut_case_t c, bit header);
    gg_item_t item = '0;
    item.kind = ITEM_FRAME;
    item.now = tb_now;
    item.eof.port = PORT_W'(c.port);
    item.eof.header = header;
    item.eof.announced = !header;
    item.eof.arrival = tb_now - 40'h100_0000;
    item.eof.t_eof = tb_now;
    item.eof.len = header ? '0 : 14'(600);
    item.eof.head_cell = 14'(c.port * 64 + 5);
    item.eof.hdr.ptp = c.ptp;
    item.eof.hdr.ptp_msg_type = 4'(c.msg_type);
    item.eof.drop = c.drop;
    item.fwd.stream_hit = c.stream >= 0;
    item.fwd.stream = INST_W'(c.stream >= 0 ? c.stream : 0);
    item.fwd.dst_mask = c.dst;
    item.fwd.untag_mask = 16'h0f0f;
    item.fwd.vid = 12'd100;
    item.fwd.rx_prio = 3'(c.prio);
    item.fwd.prio = 3'(c.prio);
    return item;
  endfunction

  task automatic filter_send(gg_item_t item, bit frer_en = 1'b0);
    filter_item  <= item;
    frer_en_next <= frer_en;
    @(posedge clk);
  endtask

  task automatic filter_command(int index, logic [CMD_DATA_W-1:0] data);
    gg_item_t item = '0;
    item.kind = ITEM_CMD;
    item.cmd.op = CMD_WRITE;
    item.cmd.table_id = TBL_FILTER;
    item.cmd.index = CMD_INDEX_W'(index);
    item.cmd.data = data;
    filter_send(item);
    filter_entries[index] = data;
  endtask

  // Sends an item and returns what leaves the stage for it two cycles later
  task automatic filter_pass(gg_item_t item, bit frer_en, output psfp_stage_t result);
    filter_send(item, frer_en);
    filter_send('0);
    #0.5 result = filter_stage;
  endtask

  task automatic check_header(string name, cut_case_t c, bit expected, psfp_stage_t result);
    check(result.item.eof.header && result.item.fwd.cut == expected, $sformatf(
          "%s: header item decided cut %0d, expected %0d", name, result.item.fwd.cut, expected));
    check(result.item.eof.drop == c.drop && !result.metered && !result.item.fwd.ats_en, $sformatf(
          "%s: header item drop %s metered %0d ats_en %0d",
          name,
          result.item.eof.drop.name(),
          result.metered,
          result.item.fwd.ats_en
          ));
    check(result.item.fwd.elig == result.item.eof.arrival, $sformatf(
          "%s: header item elig %h", name, result.item.fwd.elig));
  endtask

  // An EOF record of a cut frame brings the header item's fields and only
  // its own receive drop reason
  task automatic check_cut_record(string name, cut_case_t c, gg_drop_e rx_drop,
                                  psfp_stage_t result);
    gg_item_t kept = cut_item(c, 1'b1);
    check(
        result.item.fwd.cut && result.item.fwd.dst_mask == kept.fwd.dst_mask &&
          result.item.fwd.vid == kept.fwd.vid && result.item.fwd.untag_mask == kept.fwd.untag_mask &&
          result.item.fwd.stream_hit == kept.fwd.stream_hit && result.item.fwd.stream == kept.fwd.stream &&
          result.item.fwd.prio == kept.fwd.rx_prio,
        $sformatf(
        "%s: EOF record fields cut %0d dst %h vid %0d",
        name,
        result.item.fwd.cut,
        result.item.fwd.dst_mask,
        result.item.fwd.vid
        ));
    check(
        result.item.eof.drop == rx_drop && !result.metered && !result.item.fwd.ats_en &&
          result.item.fwd.elig == result.item.eof.arrival,
        $sformatf(
        "%s: EOF record drop %s (expected %s) metered %0d ats_en %0d",
        name,
        result.item.eof.drop.name(),
        rx_drop.name(),
        result.metered,
        result.item.fwd.ats_en
        ));
  endtask

  task automatic check_plain_record(string name, gg_item_t sent, psfp_stage_t result);
    check(!result.item.fwd.cut && result.item.fwd.dst_mask == sent.fwd.dst_mask, $sformatf(
          "%s: EOF record takes cut %0d dst %h, expected the store-and-forward path",
          name,
          result.item.fwd.cut,
          result.item.fwd.dst_mask
          ));
  endtask

  // The EOF record's own lookup gives another mask and, where it is given,
  // a lookup drop that the cut frame must not keep
  function automatic gg_item_t record_of(cut_case_t c, gg_drop_e drop);
    gg_item_t item = cut_item(c, 1'b0);
    item.fwd.dst_mask = 16'h0080;
    item.fwd.vid = 12'd200;
    item.eof.drop = drop;
    return item;
  endfunction

  task automatic cut_pair(string name, cut_case_t c, gg_drop_e record_drop = DROP_NONE);
    psfp_stage_t result;
    gg_item_t record = record_of(c, record_drop);
    bit expected = cut_expected(c);
    filter_pass(cut_item(c, 1'b1), c.frer, result);
    check_header(name, c, expected, result);
    filter_pass(record, 1'b0, result);
    if (expected) begin
      check_cut_record(
          name, c, (record_drop inside {DROP_VLAN_INGRESS, DROP_NO_DEST}) ? DROP_NONE : record_drop,
          result);
    end else begin
      check_plain_record(name, record, result);
    end
  endtask

  task automatic test_cut();
    cut_case_t base = '{
        port: 0,
        dst: 16'h0006,
        prio: 0,
        stream: -1,
        frer: 0,
        ptp: 0,
        msg_type: 0,
        drop: DROP_NONE
    };
    cut_case_t c;
    cut_case_t other;
    psfp_stage_t result;
    gg_item_t record;
    int cases = 0;
    int cut_frames = 0;

    cut_cfg = '0;
    for (int e = 0; e < CUT_HOST; e++) begin
      cut_cfg.enable[e] = e != CUT_DISABLED;
      cut_cfg.prio_mask[e] = e == CUT_LOW_MASK ? 8'h0f : 8'hff;
      for (int i = 0; i < CUT_HOST; i++) begin
        cut_cfg.rate_ok[e][i] = !(e == CUT_SLOW_EGRESS && i == CUT_FAST_INGRESS);
      end
    end

    // Filter entries: plain, meter, maximum SDU, gate, ATS and block alone
    filter_command(10, '0);
    filter_command(11, filter_entry(0, 0, 0, 0, 1, 0));
    filter_command(12, filter_entry(1, 100, 0, 0, 0, 0));
    filter_command(13, filter_entry(0, 0, 0, 1, 0, 0));
    filter_command(14, filter_entry(0, 0, 0, 0, 0, 1));
    filter_command(15, filter_entry(0, 100, 1, 0, 0, 0));
    filter_view = '{state: '0, prev_state: '0, change_time: '0, settled: 1'b1};
    filter_send('0);

    // One rule at a time
    cut_pair("no stream", base, DROP_NO_DEST);
    for (int stream = 10; stream <= 15; stream++) begin
      c = base;
      c.stream = stream;
      cut_pair($sformatf("stream %0d", stream), c);
    end
    c = base;
    c.stream = 600;
    cut_pair("handle past the filters", c);
    c = base;
    c.stream = 10;
    c.frer = 1;
    cut_pair("FRER stream", c);
    c = base;
    c.ptp = 1;
    cut_pair("PTP event", c);
    c.msg_type = 8;
    cut_pair("PTP general message", c);
    c = base;
    c.dst = 16'h1002;
    cut_pair("host destination", c);
    c = base;
    c.dst = 16'h0800;
    cut_pair("disabled destination", c);
    c = base;
    c.dst = 16'(1) << CUT_SLOW_EGRESS;
    c.port = CUT_FAST_INGRESS;
    cut_pair("faster ingress", c);
    c.port = CUT_FAST_INGRESS + 1;
    cut_pair("equal ingress", c, DROP_VLAN_INGRESS);
    c = base;
    c.dst = 16'(1) << CUT_LOW_MASK;
    c.prio = 5;
    cut_pair("priority outside the mask", c);
    c.prio = 2;
    cut_pair("priority in the mask", c);
    c = base;
    c.dst = '0;
    c.drop = DROP_NO_DEST;
    cut_pair("no destination", c);
    c = base;
    c.port = 7;
    cut_pair("receive error", c, DROP_RX_ERROR);
    cut_pair("oversize", c, DROP_RX_OVERSIZE);

    // The gate and the meter take the EOF record of a frame that was not cut,
    // but never its header item
    c = base;
    c.stream = 13;
    filter_pass(cut_item(c, 1'b1), 1'b0, result);
    check_header("closed gate", c, 1'b0, result);
    filter_pass(record_of(c, DROP_NONE), 1'b0, result);
    check(result.item.eof.drop == DROP_GATE, $sformatf(
          "closed gate: EOF record drop %s", result.item.eof.drop.name()));
    c.stream = 11;
    filter_pass(cut_item(c, 1'b1), 1'b0, result);
    check_header("meter", c, 1'b0, result);
    filter_pass(record_of(c, DROP_NONE), 1'b0, result);
    check(result.metered, "meter: EOF record of the frame not cut is not metered");

    // A commit between the two records changes nothing for a cut frame
    c = base;
    c.stream = 10;
    filter_pass(cut_item(c, 1'b1), 1'b0, result);
    check_header("commit between", c, 1'b1, result);
    filter_command(10, filter_entry(1, 100, 1, 1, 1, 1));
    filter_pass(record_of(c, DROP_NONE), 1'b0, result);
    check_cut_record("commit between", c, DROP_NONE, result);
    filter_command(10, '0);

    // Interfaces keep their own decisions. A pMAC record of port 1 and the
    // records of port 2 leave port 1's decision alone, and a later EOF record
    // without a header item takes the store-and-forward path.
    c = base;
    c.port = 1;
    c.dst = 16'h0005;
    other = base;
    other.port = 2;
    other.dst = 16'h1001;
    filter_pass(cut_item(c, 1'b1), 1'b0, result);
    check_header("port 1", c, 1'b1, result);
    filter_pass(cut_item(other, 1'b1), 1'b0, result);
    check_header("port 2", other, 1'b0, result);
    record = record_of(c, DROP_NONE);
    record.eof.pmac = 1'b1;
    record.eof.announced = 1'b0;
    filter_pass(record, 1'b0, result);
    check_plain_record("pMAC record of port 1", record, result);
    record = record_of(other, DROP_NONE);
    filter_pass(record, 1'b0, result);
    check_plain_record("port 2", record, result);
    filter_pass(record_of(c, DROP_NONE), 1'b0, result);
    check_cut_record("port 1", c, DROP_NONE, result);
    record = record_of(c, DROP_NONE);
    record.eof.announced = 1'b0;
    filter_pass(record, 1'b0, result);
    check_plain_record("port 1 next frame", record, result);

    // Header items and EOF records at the closest spacing, two cycles
    c = base;
    c.port = 9;
    filter_send(cut_item(c, 1'b1));
    filter_send('0);
    #0.5 check_header("adjacent", c, 1'b1, filter_stage);
    filter_send(record_of(c, DROP_NO_DEST));
    filter_send('0);
    #0.5 check_cut_record("adjacent", c, DROP_NONE, filter_stage);
    filter_send('0);
  endtask

  // Reset, clearing and dispatch
  initial begin
    item_s1 = '0;
    view_gate = '0;
    filter_item = '0;
    frer_en_next = 1'b0;
    cut_cfg = '0;
    filter_view = '0;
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
      "cut": test_cut();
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
