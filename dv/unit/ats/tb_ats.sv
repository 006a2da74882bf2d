// Shaper unit testbench against its own eligibility model
module tb_ats;
  import gg_pkg::*;
  import ats_model_pkg::*;

  parameter int NUM_PORTS = 13;
  parameter int NUM_INST = 512;

  localparam int LATENCY = 5;
  localparam int NUM_GROUPS = NUM_INST / 2;
  localparam int PORT_ENTRIES = NUM_PORTS * 8;
  localparam longint NS = 64'd65536;

  // Configuration bounds kept by every scenario. Random instances keep the L/CIR
  // of a 1,518-byte frame within 2^35 and the burst time within 2^36, and every
  // group R within 2^36, so R + 2 x lmax + burst stays at 6 x 2^35, below
  // H - S = 7 x 2^35. The sweep gap is one cycle tighter than the rule of
  // eight so that a late sweep is never legal by a hair.
  localparam int SWEEP_GAP = 6;
  localparam longint MARGIN_MAX = 64'd1 << 35;
  localparam longint INCR_MAX = (64'd1 << 35) / (8 * NUM_INST);
  localparam int MAX_LEN = 1518;
  localparam longint RES_MAX = 64'd1 << 36;
  localparam longint BURST_MAX = 64'd1 << 36;
  localparam longint TPB_MAX = (64'd1 << 35) / MAX_LEN;
  localparam longint INCR_NOMINAL = 204800;
  localparam int ITEM_WORDS = ($bits(gg_item_t) + 31) / 32;

  logic clk;
  logic rst_n;
  logic ats_init_done;
  gg_item_t in_item;
  gg_item_t out_item;
  gg_rsp_t rsp;

  gg_ats #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (NUM_INST)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ats_init_done(ats_init_done),
      .psfp_ats_item(in_item),
      .ats_qm_item  (out_item),
      .ats_csr_rsp  (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ats_model model;

  // Stimulus state
  gg_item_t last_expected;
  longint now;
  longint incr;
  int since_sweep;
  int sweep_next;
  bit sweeping;
  longint watchdog;

  // Expected outputs by cycle
  gg_item_t exp_item[longint];
  gg_rsp_t exp_rsp[longint];

  longint cycle;
  longint release_cycle;
  longint last_target;
  int init_edges;
  int errors;
  int checks;
  int frame_checks;
  int last_frame_inst;
  int last_frame_group;
  longint last_frame_cycle;
  int adjacent_inst;
  int adjacent_group;
  int commits_in_flight_seen;
  bit nop_payload;
  int rsp_checks;

  // Cycle monitor
  always @(posedge clk) begin
    if (rst_n && exp_item.exists(cycle)) begin
      check_item(exp_item[cycle], out_item);
      if (rsp !== exp_rsp[cycle]) begin
        errors++;
        $error("cycle %0d: response valid %b data %h, expected valid %b data %h", cycle,
               rsp.valid, rsp.data, exp_rsp[cycle].valid, exp_rsp[cycle].data);
      end
      rsp_checks++;
      exp_item.delete(cycle);
      exp_rsp.delete(cycle);
    end else if (rst_n && cycle > release_cycle && rsp !== '0) begin
      errors++;
      $error("cycle %0d: response %h without a read", cycle, rsp);
    end
    if (cycle > watchdog) $fatal(1, "watchdog: %0d cycles", cycle);
    cycle <= cycle + 1;
  end

  function automatic void check_item(gg_item_t expected, gg_item_t seen);
    gg_item_t masked = seen;
    if (expected.kind != ITEM_FRAME) begin
      masked.fwd.elig = expected.fwd.elig;
      masked.eof.drop = expected.eof.drop;
    end
    if (expected.kind == ITEM_NOP && !nop_payload) masked = expected.kind == seen.kind ? expected : seen;
    checks++;
    if (expected.kind == ITEM_FRAME) frame_checks++;
    if (masked !== expected) begin
      errors++;
      $error("cycle %0d: kind %0d elig %h drop %0d, expected kind %0d elig %h drop %0d", cycle,
             seen.kind, seen.fwd.elig, seen.eof.drop, expected.kind, expected.fwd.elig,
             expected.eof.drop);
      $display("  seen     %h", seen);
      $display("  expected %h", expected);
    end
  endfunction

  // Random filler for the fields the shaper must pass on
  function automatic gg_item_t noise(gg_item_e kind);
    logic [ITEM_WORDS*32-1:0] bits;
    gg_item_t item;
    for (int k = 0; k < ITEM_WORDS; k++) bits[k*32+:32] = $urandom;
    item = gg_item_t'(bits[$bits(gg_item_t)-1:0]);
    item.kind = kind;
    item.fwd.ats_inst = gg_inst_t'($urandom_range(NUM_INST - 1));
    item.eof.port = gg_port_t'($urandom_range(NUM_PORTS - 1));
    return item;
  endfunction

  function automatic gg_item_t make_frame(int port, int prio, bit shaped, int inst, int length);
    gg_item_t item = noise(ITEM_FRAME);
    item.eof.port = gg_port_t'(port);
    item.fwd.rx_prio = 3'(prio);
    item.fwd.ats_en = shaped;
    item.fwd.ats_inst = gg_inst_t'(inst);
    item.eof.len = gg_len_t'(length);
    item.eof.drop = DROP_NONE;
    item.eof.header = 1'b0;
    item.fwd.cut = 1'b0;
    return item;
  endfunction

  function automatic gg_item_t make_cmd(gg_cmd_op_e op, gg_table_e table_id, int index,
                                        logic [CMD_DATA_W-1:0] data);
    gg_item_t item = noise(ITEM_CMD);
    item.cmd.op = op;
    item.cmd.table_id = table_id;
    item.cmd.index = 16'(index);
    item.cmd.data = op == CMD_READ ? {8{$urandom}} : data;
    return item;
  endfunction

  function automatic logic [CMD_DATA_W-1:0] inst_entry(longint tpb, longint cbs, int group,
                                                       bit reset);
    logic [CMD_DATA_W-1:0] data = {8{$urandom}};
    data[27:0] = 28'(tpb);
    data[55:32] = 24'(cbs);
    data[73:64] = 10'(group);
    data[80] = reset;
    return data;
  endfunction

  function automatic logic [CMD_DATA_W-1:0] group_entry(longint residence, bit reset);
    logic [CMD_DATA_W-1:0] data = {8{$urandom}};
    data[39:0] = 40'(residence);
    data[64] = reset;
    return data;
  endfunction

  function automatic logic [CMD_DATA_W-1:0] port_entry(int group, bit enable);
    logic [CMD_DATA_W-1:0] data = {8{$urandom}};
    data[9:0] = 10'(group);
    data[16] = enable;
    return data;
  endfunction

  // Drive one item in the next cycle. A frame arrives delta units before now.
  task automatic drive(gg_item_t item, longint delta = 0);
    gg_item_t expected;
    gg_rsp_t expected_rsp;
    longint target;

    if (sweeping && item.kind != ITEM_SWEEP && since_sweep >= SWEEP_GAP)
      $fatal(1, "testbench: sweep gap exceeded");
    if (item.kind == ITEM_FRAME && (delta < 0 || delta > MARGIN_MAX))
      $fatal(1, "testbench: arrival margin %0d out of bounds", delta);
    if (incr > INCR_MAX) $fatal(1, "testbench: time increment %0d above bound", incr);

    @(posedge clk);
    item.now = gg_time_t'(now);
    if (item.kind == ITEM_FRAME) item.eof.arrival = gg_time_t'(now - delta);
    // The filter stage gives header items and cut EOF records E = a
    if (item.kind == ITEM_FRAME && (item.eof.header || item.fwd.cut)) begin
      item.fwd.elig = item.eof.arrival;
    end
    if (item.kind == ITEM_SWEEP) begin
      item.sweep_index = 16'(sweep_next);
      sweep_next = (sweep_next + 1) % NUM_INST;
      since_sweep = 0;
    end else begin
      since_sweep++;
    end

    // Cover points: state reused by the next item, commits behind a frame
    if (item.kind == ITEM_FRAME && item.eof.drop == DROP_NONE && item.fwd.ats_en) begin
      int group = model.inst_group[item.fwd.ats_inst];
      if (last_frame_inst == int'(item.fwd.ats_inst)) adjacent_inst++;
      else if (last_frame_group == group) adjacent_group++;
      last_frame_inst = int'(item.fwd.ats_inst);
      last_frame_group = group;
      last_frame_cycle = cycle;
    end else begin
      if (item.kind == ITEM_CMD && item.cmd.op == CMD_WRITE && cycle - last_frame_cycle < LATENCY &&
          item.cmd.table_id inside {TBL_ATS_INST, TBL_ATS_GROUP})
        commits_in_flight_seen++;
      last_frame_inst = -1;
      last_frame_group = -1;
    end

    expected = item;
    model.process(expected, now, expected_rsp);
    target = cycle + 1 + LATENCY;
    exp_item[target] = expected;
    exp_rsp[target] = expected_rsp;
    last_target = target;
    last_expected = expected;
    in_item <= item;
    now += incr;
  endtask

  task automatic drive_at(gg_item_t item, longint arrival);
    drive(item, now - arrival);
  endtask

  task automatic nop();
    drive(noise(ITEM_NOP));
  endtask

  task automatic sweep();
    drive(noise(ITEM_SWEEP));
  endtask

  // Make room for n items in adjacent cycles without a sweep among them
  task automatic room(int n);
    if (since_sweep + n > SWEEP_GAP) sweep();
  endtask

  task automatic idle(longint cycles);
    for (longint k = 0; k < cycles; k++) begin
      if (since_sweep >= SWEEP_GAP || $urandom_range(1)) sweep();
      else nop();
    end
  endtask

  task automatic write(gg_table_e table_id, int index, logic [CMD_DATA_W-1:0] data);
    room(1);
    drive(make_cmd(CMD_WRITE, table_id, index, data));
  endtask

  task automatic read(gg_table_e table_id, int index);
    room(1);
    drive(make_cmd(CMD_READ, table_id, index, '0));
  endtask

  task automatic expect_value(string what, longint seen, longint want);
    checks++;
    if (seen != want) begin
      errors++;
      $error("%s: %h, expected %h", what, seen, want);
    end
  endtask

  task automatic reset_dut(int low_cycles);
    rst_n <= 1'b0;
    sweeping = 0;
    repeat (low_cycles) @(posedge clk);
    exp_item.delete();
    exp_rsp.delete();
    model.reset();
    now = 0;
    since_sweep = 0;
    sweep_next = 0;
    in_item <= noise(ITEM_NOP);
    rst_n <= 1'b1;
    release_cycle = cycle + LATENCY + 2;

    // Only filler goes in before init. The done flag is sampled at edge N + 1.
    init_edges = 0;
    while (!ats_init_done) begin
      nop();
      init_edges++;
      if (init_edges > INIT_MIN_CYCLES + 16) $fatal(1, "init did not finish");
    end
    checks++;
    if (init_edges != INIT_MIN_CYCLES + 1) begin
      errors++;
      $error("init done seen at edge %0d after release, expected %0d", init_edges,
             INIT_MIN_CYCLES + 1);
    end
    sweeping = 1;
  endtask

  // Random configuration within the bounds
  function automatic longint random_tpb();
    case ($urandom_range(9))
      0: return 0;
      1: return TPB_MAX;
      default: return longint'($urandom_range(32'(TPB_MAX))) >> $urandom_range(12);
    endcase
  endfunction

  function automatic longint random_cbs(longint tpb);
    longint limit = tpb == 0 ? 64'hff_ffff : BURST_MAX / tpb;
    if (limit > 64'hff_ffff) limit = 64'hff_ffff;
    case ($urandom_range(3))
      0: return limit;
      1: return longint'($urandom_range(32'(limit < 3000 ? limit : 3000)));
      default: return longint'($urandom_range(32'(limit)));
    endcase
  endfunction

  function automatic longint random_residence();
    case ($urandom_range(3))
      0: return longint'($urandom_range(50_000)) * NS;
      1: return longint'($urandom_range(500_000)) * NS;
      2: return ({32'($urandom), 32'($urandom)}) % (RES_MAX + 1);
      default: return longint'($urandom_range(2000)) * NS;
    endcase
  endfunction

  function automatic longint random_delta();
    case ($urandom_range(19))
      0: return ({32'($urandom), 32'($urandom)}) % (MARGIN_MAX + 1);
      1, 2, 3: return ({32'($urandom), 32'($urandom)}) % (64'd1 << 30);
      default: return longint'($urandom_range(100)) * incr;
    endcase
  endfunction

  function automatic int random_len();
    case ($urandom_range(9))
      0: return $urandom_range(1, 63);
      1, 2, 3: return $urandom_range(64, MAX_LEN);
      4: return MAX_LEN;
      default: return $urandom_range(64, 200);
    endcase
  endfunction

  task automatic write_random_inst(int index, bit reset);
    longint tpb = random_tpb();
    write(TBL_ATS_INST, index, inst_entry(tpb, random_cbs(tpb), $urandom_range(NUM_GROUPS - 1),
                                          reset));
  endtask

  //--------------------------------------------------------------------------
  // Directed cases

  // The worked example of the shaping specification, frames in adjacent cycles
  task automatic spec_example();
    longint a0 = 100_000 * NS;
    longint elig[5] = '{100_000, 100_100, 112_000, 124_000, 112_512};
    int length[5] = '{1500, 1500, 1500, 1500, 64};
    bit drop[5] = '{0, 0, 0, 1, 0};

    write(TBL_ATS_INST, 3, inst_entry(524_288, 3000, 1, 1));
    write(TBL_ATS_GROUP, 1, group_entry(20_000 * NS, 1));
    incr = INCR_MAX;
    while (now < a0 + 400 * NS) idle(1);
    incr = INCR_NOMINAL;
    idle(10);

    room(4);
    for (int f = 0; f < 4; f++) begin
      drive_at(make_frame(2, 0, 1, 3, length[f]), a0 + f * 100 * NS);
      expect_value("example E", longint'(last_expected.fwd.elig), elig[f] * NS);
      expect_value("example drop", longint'(last_expected.eof.drop == DROP_RESIDENCE), drop[f]);
    end
    room(5);
    read(TBL_ATS_INST, 3);
    expect_value("example B", longint'(model.bucket[3]), 112_000 * NS);
    read(TBL_ATS_GROUP, 1);
    drive_at(make_frame(5, 0, 1, 3, length[4]), a0 + 400 * NS);
    expect_value("example E", longint'(last_expected.fwd.elig), elig[4] * NS);
    read(TBL_ATS_INST, 3);
    expect_value("example B", longint'(model.bucket[3]), 112_512 * NS);
    read(TBL_ATS_GROUP, 1);
    expect_value("example G", longint'(model.group_time[1]), 112_512 * NS);
  endtask

  // Adjacent frames of one instance and of one group, from two ingress ports
  task automatic adjacent_frames();
    write(TBL_ATS_GROUP, 2, group_entry(300_000 * NS, 1));
    write(TBL_ATS_INST, 5, inst_entry(524_288 * 4, 1000, 2, 1));
    write(TBL_ATS_INST, 6, inst_entry(524_288, 200, 2, 1));
    write(TBL_ATS_INST, 7, inst_entry(52_429, 9000, 2, 1));
    idle(20);
    for (int round = 0; round < 6; round++) begin
      room(6);
      drive(make_frame(0, 1, 1, 5, 300), 3 * incr);
      drive(make_frame(7, 4, 1, 5, 1200), 0);
      drive(make_frame(0, 1, 1, 5, 64), 50 * incr);
      drive(make_frame(9, 2, 1, 6, 900), 2 * incr);
      drive(make_frame(7, 4, 1, 7, 1518), 0);
      drive(make_frame(0, 1, 1, 5, 700), 0);
      room(6);
      drive(make_frame(3, 0, 1, 6, 100), incr);
      drive(make_frame(3, 0, 1, 6, 100), 0);
      drive(make_frame(11, 0, 1, 7, 64), 0);
      drive(make_frame(3, 0, 1, 6, 1518), 0);
      read(TBL_ATS_INST, 6);
      read(TBL_ATS_GROUP, 2);
      idle($urandom_range(3, 40));
    end
    read(TBL_ATS_INST, 5);
    read(TBL_ATS_INST, 7);
  endtask

  // Commits of CIR, CBS, group and R between frames of the same instance
  task automatic commits_in_flight();
    write(TBL_ATS_GROUP, 4, group_entry(200_000 * NS, 1));
    write(TBL_ATS_GROUP, 5, group_entry(5_000 * NS, 1));
    write(TBL_ATS_INST, 9, inst_entry(524_288, 1600, 4, 1));
    idle(10);
    for (int round = 0; round < 4; round++) begin
      room(6);
      drive(make_frame(1, 3, 1, 9, 1000), incr);
      drive(make_cmd(CMD_WRITE, TBL_ATS_INST, 9, inst_entry(524_288 * (round + 2), 1600, 4, 0)));
      drive(make_frame(4, 3, 1, 9, 1000), 0);
      drive(make_cmd(CMD_WRITE, TBL_ATS_INST, 9, inst_entry(524_288, 400 * round, 4, 0)));
      drive(make_frame(1, 3, 1, 9, 1000), 0);
      drive(make_cmd(CMD_READ, TBL_ATS_INST, 9, '0));
      room(6);
      drive(make_frame(1, 3, 1, 9, 200), 0);
      drive(make_cmd(CMD_WRITE, TBL_ATS_INST, 9, inst_entry(524_288, 1600, 5, 0)));
      drive(make_frame(1, 3, 1, 9, 200), 0);
      drive(make_cmd(CMD_WRITE, TBL_ATS_GROUP, 5, group_entry(500 * NS, 0)));
      drive(make_frame(1, 3, 1, 9, 200), 0);
      drive(make_cmd(CMD_WRITE, TBL_ATS_INST, 9, inst_entry(524_288, 1600, 4, round[0])));
      room(3);
      drive(make_frame(1, 3, 1, 9, 1518), 0);
      drive(make_cmd(CMD_WRITE, TBL_ATS_GROUP, 4, group_entry(200_000 * NS, round[1])));
      drive(make_frame(1, 3, 1, 9, 1518), 0);
      read(TBL_ATS_GROUP, 4);
      read(TBL_ATS_GROUP, 5);
      idle($urandom_range(2, 30));
    end
  endtask

  // A residence-time discard leaves B and G as they were
  task automatic discard_untouched();
    longint bucket_before;
    longint group_before;

    write(TBL_ATS_GROUP, 6, group_entry(100_000 * NS, 1));
    write(TBL_ATS_INST, 11, inst_entry(524_288 * 10, 100, 6, 1));
    idle(4);
    room(1);
    drive(make_frame(2, 5, 1, 11, 1000), 0);
    bucket_before = model.bucket[11];
    group_before = model.group_time[6];

    room(6);
    drive(make_frame(2, 5, 1, 11, 1500), 0);
    expect_value("discard", longint'(last_expected.eof.drop), longint'(DROP_RESIDENCE));
    read(TBL_ATS_INST, 11);
    read(TBL_ATS_GROUP, 6);
    drive(make_frame(6, 5, 1, 11, 1500), 0);
    expect_value("discard", longint'(last_expected.eof.drop), longint'(DROP_RESIDENCE));
    expect_value("B untouched", model.bucket[11], bucket_before);
    expect_value("G untouched", model.group_time[6], group_before);
    drive(make_frame(2, 5, 1, 11, 100), 0);
    expect_value("pass after discard", longint'(last_expected.eof.drop), longint'(DROP_NONE));
    read(TBL_ATS_INST, 11);
  endtask

  // Frames dropped upstream keep E and drop and change no state
  task automatic upstream_drops();
    gg_item_t item;
    write(TBL_ATS_GROUP, 7, group_entry(100_000 * NS, 1));
    write(TBL_ATS_INST, 13, inst_entry(524_288, 200, 7, 1));
    idle(3);
    for (int reason = int'(DROP_RX_ERROR); reason <= int'(DROP_RED); reason++) begin
      room(3);
      item = make_frame(reason % NUM_PORTS, 2, reason % 4 != 0, 13, 1518);
      item.eof.drop = gg_drop_e'(reason);
      drive(item, 0);
      drive(make_frame(0, 2, 1, 13, 64), 0);
      item.eof.drop = gg_drop_e'(reason);
      drive(item, 0);
    end
    read(TBL_ATS_INST, 13);
    read(TBL_ATS_GROUP, 7);
  endtask

  // Frames without an instance use the port default group or pass with E = a
  task automatic default_groups();
    write(TBL_ATS_GROUP, 8, group_entry(30_000 * NS, 1));
    write(TBL_ATS_INST, 15, inst_entry(524_288 * 8, 0, 8, 1));
    write(TBL_ATS_PORT_GROUP, 4 * 8 + 6, port_entry(8, 1));
    write(TBL_ATS_PORT_GROUP, 4 * 8 + 5, port_entry(8, 0));
    write(TBL_ATS_PORT_GROUP, (NUM_PORTS - 1) * 8 + 7, port_entry(8, 1));
    read(TBL_ATS_PORT_GROUP, 4 * 8 + 6);
    read(TBL_ATS_PORT_GROUP, (NUM_PORTS - 1) * 8 + 7);
    idle(5);
    for (int round = 0; round < 5; round++) begin
      room(6);
      drive(make_frame(4, 6, 0, 0, 64), 0);
      drive(make_frame(4, 6, 1, 15, 1000), 0);
      drive(make_frame(4, 6, 0, 0, 64), 0);
      drive(make_frame(4, 5, 0, 0, 64), 0);
      drive(make_frame(NUM_PORTS - 1, 7, 0, 0, 1518), 0);
      drive(make_frame(4, 6, 0, 0, 64), 10 * incr);
      read(TBL_ATS_GROUP, 8);
    end
    write(TBL_ATS_PORT_GROUP, 4 * 8 + 6, port_entry(8, 0));
    room(2);
    drive(make_frame(4, 6, 0, 0, 64), 0);
    read(TBL_ATS_PORT_GROUP, 4 * 8 + 6);
  endtask

  // Table edges: reads and writes past each table, other tables' commands
  task automatic table_edges();
    write(TBL_ATS_INST, 0, inst_entry(1234, 55, 1, 0));
    write(TBL_ATS_INST, NUM_INST, inst_entry(99_999, 77, 3, 1));
    write(TBL_ATS_GROUP, NUM_GROUPS, group_entry(1, 1));
    write(TBL_ATS_PORT_GROUP, PORT_ENTRIES, port_entry(1, 1));
    read(TBL_ATS_INST, 0);
    read(TBL_ATS_INST, NUM_INST);
    read(TBL_ATS_INST, 16'hffff);
    read(TBL_ATS_GROUP, 0);
    read(TBL_ATS_GROUP, NUM_GROUPS);
    read(TBL_ATS_PORT_GROUP, 0);
    read(TBL_ATS_PORT_GROUP, PORT_ENTRIES);
    read(TBL_ATS_INST, NUM_INST - 1);
    read(TBL_ATS_GROUP, NUM_GROUPS - 1);
    read(TBL_ATS_PORT_GROUP, PORT_ENTRIES - 1);
    read(TBL_FILTER, 3);
    read(TBL_METER, 9);
    write(TBL_FILTER, 3, {8{$urandom}});
    read(TBL_ATS_INST, 3);
  endtask

  // An instance and its group idle past half the wrap, with L/CIR above the
  // burst time. The instance is outside the random bounds (L/CIR of the
  // longest frame 1.214 ms), so its group gets R = 1 ms to stay within them.
  task automatic idle_past_wrap();
    longint tpb = 800 * NS;
    longint arrival;
    write(TBL_ATS_GROUP, 10, group_entry(1_000_000 * NS, 1));
    write(TBL_ATS_INST, 20, inst_entry(tpb, 200, 10, 1));
    idle(4);
    room(1);
    drive(make_frame(3, 3, 1, 20, 1500), 20 * incr);
    expect_value("first E", longint'(last_expected.fwd.elig), (now - incr - 20 * incr) & TIME_MASK);

    incr = INCR_MAX;
    while (now < model.group_time[10] + 6_000_000 * NS) idle(64);
    read_all();
    while (now < model.group_time[10] + 11_000_000 * NS) idle(64);
    read_all();
    read(TBL_ATS_INST, 20);
    read(TBL_ATS_GROUP, 10);
    room(3);
    arrival = now - 37 * incr;
    drive_at(make_frame(3, 3, 1, 20, 1500), arrival);
    expect_value("E after idle", longint'(last_expected.fwd.elig), arrival & TIME_MASK);
    expect_value("B after idle", model.bucket[20], arrival - 160_000 * NS + 1_200_000 * NS);
    read(TBL_ATS_INST, 20);
    read(TBL_ATS_GROUP, 10);
    room(2);
    drive(make_frame(3, 3, 1, 20, 64), 0);
    read(TBL_ATS_INST, 20);
    incr = INCR_NOMINAL;
  endtask

  // Read back every entry while the sweep runs, so each clamp shows
  task automatic read_all();
    for (int i = 0; i < NUM_INST; i++) read(TBL_ATS_INST, i);
    for (int g = 0; g < NUM_GROUPS; g++) read(TBL_ATS_GROUP, g);
    for (int k = 0; k < PORT_ENTRIES; k++) read(TBL_ATS_PORT_GROUP, k);
  endtask

  //--------------------------------------------------------------------------
  // Random traffic

  int hot[8];

  task automatic configure_all();
    for (int g = 0; g < NUM_GROUPS; g++) write(TBL_ATS_GROUP, g, group_entry(random_residence(), 1));
    for (int i = 0; i < NUM_INST; i++) write_random_inst(i, 1);
    for (int k = 0; k < PORT_ENTRIES; k++)
      write(TBL_ATS_PORT_GROUP, k, port_entry($urandom_range(NUM_GROUPS - 1), $urandom_range(1)));
    foreach (hot[h]) hot[h] = $urandom_range(NUM_INST - 1);
  endtask

  task automatic random_item();
    int pick = $urandom_range(99);
    int inst = $urandom_range(2) != 0 ? hot[$urandom_range(7)] : $urandom_range(NUM_INST - 1);
    gg_item_t item;

    if (since_sweep >= SWEEP_GAP || pick < 12) begin
      sweep();
    end else if (pick < 67) begin
      item = make_frame($urandom_range(NUM_PORTS - 1), $urandom_range(7), $urandom_range(9) != 0,
                        inst, random_len());
      if ($urandom_range(11) == 0) item.eof.drop = gg_drop_e'($urandom_range(1, 10));
      if ($urandom_range(15) == 0) begin
        if ($urandom_range(1) == 0) item.eof.header = 1'b1;
        else item.fwd.cut = 1'b1;
      end
      drive(item, random_delta());
    end else if (pick < 75) begin
      case ($urandom_range(5))
        0, 1: write_random_inst(inst, $urandom_range(3) == 0);
        2: write(TBL_ATS_GROUP, $urandom_range(NUM_GROUPS - 1), group_entry(random_residence(),
                                                                             $urandom_range(3) == 0));
        3: write(TBL_ATS_PORT_GROUP, $urandom_range(PORT_ENTRIES - 1), port_entry(
                 $urandom_range(NUM_GROUPS - 1), $urandom_range(1)));
        4: write(TBL_ATS_INST, $urandom_range(NUM_INST, NUM_INST + 7), {8{$urandom}});
        default: write(gg_table_e'($urandom_range(8)), $urandom_range(100), {8{$urandom}});
      endcase
    end else if (pick < 82) begin
      case ($urandom_range(6))
        0, 1, 2: read(TBL_ATS_INST, $urandom_range(2) != 0 ? inst : $urandom_range(NUM_INST + 3));
        3, 4: read(TBL_ATS_GROUP, $urandom_range(NUM_GROUPS + 3));
        5: read(TBL_ATS_PORT_GROUP, $urandom_range(PORT_ENTRIES + 3));
        default: read(gg_table_e'($urandom_range(8)), $urandom_range(100));
      endcase
    end else begin
      nop();
    end
  endtask

  task automatic random_traffic(int items);
    for (int n = 0; n < items; n++) begin
      if (n % 2000 == 0) begin
        case ($urandom_range(3))
          0: incr = INCR_NOMINAL;
          1: incr = INCR_MAX;
          default: incr = longint'($urandom_range(1, 32'(INCR_MAX)));
        endcase
      end
      random_item();
    end
  endtask

  //--------------------------------------------------------------------------

  initial begin
    int items;
    bit do_directed;
    bit do_random;
    bit do_reset;
    longint final_target;
    longint first_left;

    if (!$value$plusargs("items=%d", items)) items = 20000;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    do_directed = $test$plusargs("directed");
    do_random = $test$plusargs("random");
    do_reset = $test$plusargs("midreset");
    nop_payload = $test$plusargs("nop_payload");

    model = new(NUM_PORTS, NUM_INST);
    last_frame_inst = -1;
    last_frame_group = -1;
    last_frame_cycle = -100;
    cycle = 0;
    errors = 0;
    checks = 0;
    incr = INCR_NOMINAL;
    rst_n = 1'b0;
    in_item = noise(ITEM_NOP);
    reset_dut(5);
    $display("init done at cycle %0d", cycle);

    if (do_directed) begin
      spec_example();
      adjacent_frames();
      commits_in_flight();
      discard_untouched();
      upstream_drops();
      default_groups();
      table_edges();
      idle_past_wrap();
    end

    if (do_random) begin
      configure_all();
      random_traffic(items);
    end

    if (do_reset) begin
      random_traffic(300);
      @(posedge clk);
      reset_dut(3);
      read(TBL_ATS_INST, 3);
      read(TBL_ATS_GROUP, 1);
      read(TBL_ATS_PORT_GROUP, 2);
      configure_all();
      random_traffic(2000);
    end

    // Drain, then every item up to the last real one must have been checked
    begin
      final_target = last_target;
      while (cycle <= final_target + 1) idle(1);
      if (exp_item.first(first_left) && first_left <= final_target) begin
        errors++;
        $error("expected item of cycle %0d never checked", first_left);
      end
    end

    $display("items checked %0d, frames %0d, responses %0d", checks, frame_checks, rsp_checks);
    $display("model: passed %0d, discarded %0d, default group %0d, unshaped %0d, upstream %0d",
             model.passed, model.discarded, model.defaulted, model.unshaped, model.upstream);
    $display("model: reads %0d, writes %0d", model.reads, model.writes);
    $display("adjacent frames of one instance %0d, of one group %0d, commits behind a frame %0d",
             adjacent_inst, adjacent_group, commits_in_flight_seen);
    if (model.passed == 0 || model.discarded == 0 || model.reads == 0 || frame_checks == 0 ||
        adjacent_inst == 0 || adjacent_group == 0 || commits_in_flight_seen == 0) begin
      errors++;
      $error("scenario exercised too little");
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
