// Table entries, traffic helpers and the test sequences of tb_top

// Table entries
function automatic bit [255:0] fdb_entry(longint mac, int vid, int mask, bit is_static, int port = 0);
  bit [255:0] data = '0;
  data[47:0] = mac[47:0];
  data[59:48] = vid[11:0];
  data[60] = 1'b1;
  data[61] = is_static;
  data[62] = 1'b1;
  data[79:64] = mask[15:0];
  data[83:80] = port[3:0];
  return data;
endfunction

function automatic bit [255:0] vlan_entry(int member, int untag);
  bit [255:0] data = '0;
  data[15:0] = member[15:0];
  data[31:16] = untag[15:0];
  return data;
endfunction

function automatic bit [255:0] port_in_entry(int pvid, int default_prio, bit ingress_filter, bit learn);
  bit [255:0] data = '0;
  data[11:0] = pvid[11:0];
  data[14:12] = default_prio[2:0];
  data[15] = ingress_filter;
  data[16] = learn;
  return data;
endfunction

// Exact match on every key bit
function automatic bit [255:0] stream_entry(longint da, int vid, int pcp, int handle);
  bit [255:0] data = '0;
  data[47:0] = da[47:0];
  data[59:48] = vid[11:0];
  data[62:60] = pcp[2:0];
  data[63] = 1'b1;
  data[74:64] = handle[10:0];
  data[175:128] = '1;
  data[187:176] = '1;
  data[190:188] = '1;
  return data;
endfunction

// A negative instance leaves the stream unshaped
function automatic bit [255:0] filter_entry(int ats_inst, int max_sdu = 0, bit block = 0, int meter = -1);
  bit [255:0] data = '0;
  data[13:0] = max_sdu[13:0];
  data[14] = max_sdu != 0;
  data[15] = block;
  data[22] = meter >= 0;
  data[33:23] = meter[10:0];
  data[34] = ats_inst >= 0;
  data[45:35] = ats_inst[10:0];
  return data;
endfunction

// Rates in bytes per ns with 28 fraction bits
function automatic bit [255:0] meter_entry(longint cir, int cbs, longint eir, int ebs, bit coupling,
                                           bit color_aware, bit drop_yellow = 0, bit mark_red = 0);
  bit [255:0] data = '0;
  data[29:0] = cir[29:0];
  data[55:32] = cbs[23:0];
  data[93:64] = eir[29:0];
  data[119:96] = ebs[23:0];
  data[128] = coupling;
  data[129] = color_aware;
  data[130] = drop_yellow;
  data[131] = mark_red;
  return data;
endfunction

function automatic bit [255:0] ats_inst_entry(int tpb, int cbs, int group, bit fill = 1);
  bit [255:0] data = '0;
  data[27:0] = tpb[27:0];
  data[55:32] = cbs[23:0];
  data[73:64] = group[9:0];
  data[80] = fill;
  return data;
endfunction

function automatic bit [255:0] ats_group_entry(longint max_residence, bit restart = 1);
  bit [255:0] data = '0;
  data[39:0] = max_residence[39:0];
  data[64] = restart;
  return data;
endfunction

function automatic bit [255:0] ats_port_group_entry(int group, bit enable);
  bit [255:0] data = '0;
  data[9:0] = group[9:0];
  data[16] = enable;
  return data;
endfunction

function automatic bit [255:0] port_out_entry(int rate_mbps, int class_of[8], int pcp_of[8]);
  gg_port_out_t entry = '0;
  entry.rate_mbps = 16'(rate_mbps);
  for (int prio = 0; prio < 8; prio++) begin
    entry.prio_to_class[3*prio+:3] = 3'(class_of[prio]);
    entry.pcp_remap[3*prio+:3] = 3'(pcp_of[prio]);
  end
  entry.tx_enable = 1'b1;
  return 256'(entry);
endfunction

function automatic bit [255:0] sq_map_entry(int queue);
  bit [255:0] data = '0;
  data[3:0] = queue[3:0];
  return data;
endfunction

// Configuration
int all_ports_mask;
int class_identity[8] = '{0, 1, 2, 3, 4, 5, 6, 7};

task automatic config_port_out(int port, int class_of[8] = class_identity, int pcp_of[8] = class_identity,
                               int rate_mbps = 0);
  /*verilator no_inline_task*/
  if (rate_mbps == 0) rate_mbps = port_gbps(port) * 1000;
  regs.table_write(TBL_PORT_OUT, port, port_out_entry(rate_mbps, class_of, pcp_of));
endtask

function automatic bit [255:0] qm_admit_entry(int cell_reserve, int cell_shift, int entry_reserve, int entry_shift);
  bit [255:0] data = '0;
  data[15:0] = cell_reserve[15:0];
  data[19:16] = cell_shift[3:0];
  data[35:20] = entry_reserve[15:0];
  data[39:36] = entry_shift[3:0];
  return data;
endfunction

task automatic default_config();
  /*verilator no_inline_task*/
  all_ports_mask = (1 << NUM_PORTS) - 1;
  regs.table_write(TBL_VLAN, 1, vlan_entry(all_ports_mask, all_ports_mask));
  for (int p = 0; p < NUM_PORTS; p++) begin
    regs.table_write(TBL_PORT_IN, p, port_in_entry(1, 0, 1'b1, 1'b1));
    config_port_out(p);
  end
endtask

task automatic bring_up();
  /*verilator no_inline_task*/
  apply_reset();
  wait_init();
  default_config();
endtask

// Traffic
int next_tag = 1;

task automatic send(int port, gg_frame frame);
  /*verilator no_inline_task*/
  rx_drv[port].pending.push_back(frame);
endtask

function automatic gg_frame frame_to(int from, longint da, int len, int vid = -1, int pcp = 0);
  gg_frame frame = make_frame(da, mac_of(from), vid, pcp, len, next_tag);
  next_tag++;
  return frame;
endfunction

// BUILD as the register map gives it for this build's parameters
function automatic logic [31:0] build_value();
  int num_pmac = 0;
  for (int p = 0; p < NUM_PORTS; p++) if (is_pmac_port(p)) num_pmac++;
  return 32'(NUM_PORTS) | (32'(num_pmac) << 8) | (32'(EN_PREEMPT) << 15) | (32'(EN_CUT) << 14) | (32'(NUM_INST) << 16);
endfunction

function automatic bit drivers_idle();
  for (int p = 0; p < NUM_PORTS; p++) if (!rx_drv[p].idle() || !pmac_rx_drv[p].idle()) return 0;
  return 1;
endfunction

function automatic bit only_tolerant_left();
  for (int p = 0; p < NUM_PORTS; p++) if (tolerant[p] == 0 && gg_model_outstanding(p) > 0) return 0;
  return 1;
endfunction

int drain_quiet = 4000;

// Waits until every frame in is accounted for, then a little longer so that
// a stray extra frame is seen. Copies refused by admission never come, so
// the wait also ends once the ports have been quiet for a while.
task automatic drain(int limit = 150000);
  /*verilator no_inline_task*/
  int waited = 0;
  while (!drivers_idle() && waited < limit) begin
    @(posedge clk);
    waited++;
  end

  // the receive monitor hands the last frame to the model at the same edge
  repeat (2) @(posedge clk);
  while ((scoreboard.outstanding() > 0 || gg_model_pending_decisions() > 0) && waited < limit &&
         !(gg_model_pending_decisions() == 0 && only_tolerant_left() && cycle - last_tx_cycle > drain_quiet)) begin
    @(posedge clk);
    waited++;
  end
  $display("drain ended in cycle %0d: %0d copies and %0d decisions left, last transmit in cycle %0d", cycle,
           scoreboard.outstanding(), gg_model_pending_decisions(), last_tx_cycle);
  repeat (500) @(posedge clk);
  check(drivers_idle(), "receive drivers still busy at the end of the drain");
endtask

// Every station learns its port: one broadcast from each
task automatic learn_stations(int vid = -1);
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PORTS; p++) send(p, frame_to(p, 48'hff_ff_ff_ff_ff_ff, 64, vid));
  drain();
endtask

// Counters against the model
task automatic check_counters();
  /*verilator no_inline_task*/
  longint frames, octets;
  regs.snapshot();
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint refused = gg_model_refused(p, 1);
    for (int kind = 0; kind < DROP_CODES; kind++) begin
      regs.port_counter(p, kind, frames, octets);
      check(frames == gg_model_drops(p, kind) && octets == gg_model_drop_octets(p, kind),
            $sformatf("port %0d: counter kind %0d reads %0d frames, %0d octets, model %0d, %0d", p, kind, frames,
                      octets, gg_model_drops(p, kind), gg_model_drop_octets(p, kind)));
    end
    regs.port_counter(p, CNT_TX, frames, octets);
    check(frames == scoreboard.received[p] && octets == scoreboard.received_octets[p],
          $sformatf("port %0d: TX counter %0d frames, %0d octets, seen %0d, %0d", p, frames, octets,
                    scoreboard.received[p], scoreboard.received_octets[p]));
    if (refused > 0) $display("port %0d: %0d copies refused by egress admission", p, refused);
    regs.port_counter(p, CNT_REFUSED, frames, octets);
    check(frames == refused && octets == gg_model_refused_octets(p),
          $sformatf("port %0d: REFUSED counter %0d frames, %0d octets, missing %0d, %0d", p, frames, octets, refused,
                    gg_model_refused_octets(p)));

    // only where the test lets the gate drop copies, which the model then counts
    if (tolerant[p][TOLERATE_GATE]) begin
      regs.port_counter(p, CNT_TX_GATE_DROP, frames, octets);
      check(frames == gg_model_gate_drops(p) && octets == gg_model_gate_drop_octets(p),
            $sformatf("port %0d: TX_GATE_DROP counter %0d frames, %0d octets, missing %0d, %0d", p, frames, octets,
                      gg_model_gate_drops(p), gg_model_gate_drop_octets(p)));
    end
  end
endtask

bit skip_counters;
bit stream_counters_on;

task automatic finish_test();
  /*verilator no_inline_task*/
  drain();
  scoreboard.final_check();
  if (!skip_counters) check_counters();
  if (!skip_counters && stream_counters_on) check_model_stream_counters();
  if (!skip_counters && cut_used) check_cut_counters();
  $display("frames in %0d, copies expected %0d, checks %0d, errors %0d", gg_model_frames_in(),
           gg_model_copies_out(), checks, errors);
  for (int code = 1; code < DROP_CODES; code++) begin
    longint total = 0;
    for (int p = 0; p < NUM_PORTS; p++) total += gg_model_drops(p, code);
    if (total > 0) $display("dropped with reason %0d: %0d frames", code, total);
  end
  $display("selection: %0d frame starts checked, %0d with another head competing, %0d of them in an ATS class",
           gg_model_starts(START_ALL), gg_model_starts(START_CONTESTED), gg_model_starts(START_ATS_CONTESTED));
  $display("selection: %0d frames held by a closed gate, %0d cycles of a class waiting for shaper credit",
           gg_model_starts(START_GATE_HELD), gg_model_credit_wait_cycles());
  $display("shaper monitor: %0d frames, %0d shaped, %0d residence discards", u_dut.u_ats_mon.frames,
           u_dut.u_ats_mon.shaped, u_dut.u_ats_mon.residence_drops);
  for (int p = 0; p < NUM_PORTS; p++)
    if (rx_drv[p].stalls > 0) $display("port %0d: receive beats held by tready for %0d cycles", p, rx_drv[p].stalls);
  if (scoreboard.latency_count > 0)
    $display("latency last byte in to first byte out: min %0d, max %0d cycles over %0d copies",
             scoreboard.min_latency, scoreboard.max_latency, scoreboard.latency_count);
  if (errors == 0 && checks > 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
endtask

// Random unicast among learned stations. A VID of -2 mixes untagged frames
// and frames tagged in VLAN 1.
task automatic random_traffic(int frames, int max_len, int vid = -2, int gap_max = 0);
  /*verilator no_inline_task*/
  for (int n = 0; n < frames; n++) begin
    int from = $urandom_range(NUM_PORTS - 1);
    int to = $urandom_range(NUM_PORTS - 2);
    int len = $urandom_range(max_len, 60);
    gg_frame frame;
    int frame_vid = vid;
    if (to >= from) to++;

    // half the frames tagged with a random priority, so that every class is used
    if (vid == -2) frame_vid = $urandom_range(1) ? 1 : -1;
    frame = frame_to(from, mac_of(to), len, frame_vid, $urandom_range(7));
    frame.gap = $urandom_range(gap_max);
    send(from, frame);
  end
endtask

// Tests
task automatic test_smoke();
  /*verilator no_inline_task*/
  bring_up();
  learn_stations();
  for (int n = 0; n < 4; n++)
    for (int p = 0; p < NUM_PORTS; p++) send(p, frame_to(p, mac_of((p + 1) % NUM_PORTS), 64 + 100 * n));
endtask

task automatic test_flood_learn();
  /*verilator no_inline_task*/
  bring_up();

  // unknown destinations flood, and every source is learned
  for (int p = 0; p < NUM_PORTS; p++) send(p, frame_to(p, mac_of(100 + p), 80));
  drain();
  for (int p = 0; p < NUM_PORTS; p++)
    for (int q = 0; q < NUM_PORTS; q++) if (q != p) send(p, frame_to(p, mac_of(q), 64 + q));
  drain();

  // a static multicast entry
  begin
    longint group_mac = 48'h01_00_5e_00_00_01;
    int set = gg_model_fdb_set(group_mac, 1);
    regs.table_write(TBL_FDB, set * 4 + 2, fdb_entry(group_mac, 1, 16'h002a, 1'b1));
    for (int p = 0; p < NUM_PORTS; p++) send(p, frame_to(p, group_mac, 90));
    drain();
  end

  // a station moves
  send(0, make_frame(mac_of(200), mac_of(1), -1, 0, 64, next_tag++));
  drain();
  send(2, frame_to(2, mac_of(1), 70));
  send(0, make_frame(48'hff_ff_ff_ff_ff_ff, mac_of(0), -1, 0, 64, next_tag++));
endtask

function automatic bit [255:0] sgate_entry(int init_state);
  bit [255:0] data = '0;
  data[0] = 1'b1;
  data[6:2] = init_state[4:0];
  return data;
endfunction

// Maximum SDU with blocking, meters with both colors in and out, and stream
// gates held in one state
task automatic test_policing();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, to = NUM_PORTS - 4;
  longint rate_100m = 3355443;
  gg_frame frame;
  stream_counters_on = 1'b1;
  bring_up();
  learn_stations(1);

  // maximum SDU, then blocked until the filter is written again
  regs.table_write(TBL_FILTER, 1, filter_entry(-1, 200, 1'b1));
  regs.table_write(TBL_STREAM_TCAM, 0, stream_entry(mac_of(to), 1, 1, 1));
  for (int n = 0; n < 6; n++) send(from, frame_to(from, mac_of(to), n == 2 ? 300 : 150, 1, 1));
  drain();
  regs.table_write(TBL_FILTER, 1, filter_entry(-1, 200, 1'b1));
  for (int n = 0; n < 3; n++) send(from, frame_to(from, mac_of(to), 150, 1, 1));
  drain();

  // color-aware coupled meter at 100 Mb/s, some frames entering yellow
  regs.table_write(TBL_METER, 2, meter_entry(rate_100m, 3000, rate_100m, 2000, 1'b1, 1'b1));
  regs.table_write(TBL_FILTER, 2, filter_entry(-1, 0, 1'b0, 2));
  regs.table_write(TBL_STREAM_TCAM, 1, stream_entry(mac_of(to), 1, 2, 2));
  for (int n = 0; n < 30; n++) begin
    frame = make_frame(mac_of(to), mac_of(from), 1, 2, 500, next_tag++, 16'h88b5, n % 3 == 0);
    frame.gap = (n % 10 == 9) ? 2000 : 0;
    send(from, frame);
  end
  drain();

  // color-blind meter that drops yellow and marks all red after the first red
  regs.table_write(TBL_METER, 3, meter_entry(rate_100m, 1500, rate_100m, 1500, 1'b0, 1'b0, 1'b1, 1'b1));
  regs.table_write(TBL_FILTER, 3, filter_entry(-1, 0, 1'b0, 3));
  regs.table_write(TBL_STREAM_TCAM, 2, stream_entry(mac_of(to), 1, 3, 3));
  for (int n = 0; n < 12; n++) send(from, frame_to(from, mac_of(to), 400, 1, 3));
  drain();

  // stream gates: one closed, one open with an internal priority
  regs.table_write(TBL_SGATE, 5, sgate_entry(0));
  regs.table_write(TBL_SGATE, 6, sgate_entry(5'b011_11));
  regs.table_write(TBL_FILTER, 4, filter_entry(-1) | (256'(1) << 16) | (256'(5) << 17));
  regs.table_write(TBL_FILTER, 5, filter_entry(-1) | (256'(1) << 16) | (256'(6) << 17));
  regs.table_write(TBL_STREAM_TCAM, 3, stream_entry(mac_of(to), 1, 4, 4));
  regs.table_write(TBL_STREAM_TCAM, 4, stream_entry(mac_of(to), 1, 5, 5));
  for (int n = 0; n < 4; n++) begin
    send(from, frame_to(from, mac_of(to), 100, 1, 4));
    send(from, frame_to(from, mac_of(to), 100, 1, 5));
  end
endtask

// Register map, responses, the local time read-out and table read-back
task automatic expect_read(logic [15:0] addr, logic [31:0] value, logic [1:0] resp = 2'b00);
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [1:0] got;
  axil.read(addr, data, got);
  check(got == resp && data == value,
        $sformatf("read of %04h: %08h response %0d, expected %08h response %0d", addr, data, got, value, resp));
endtask

task automatic test_registers();
  /*verilator no_inline_task*/
  logic [31:0] low, high;
  logic [1:0] resp;
  bit [255:0] entry;
  longint expected;
  bring_up();

  // identification and reset values
  expect_read(REG_ID, ID_VALUE);
  expect_read(REG_BUILD, build_value());
  expect_read(REG_BUILD_CELLS, 32'(NUM_CELLS));
  expect_read(REG_STATUS, 32'h1);
  expect_read(REG_MAX_FRAME_LEN, 32'd1518);
  expect_read(REG_TIME_INCR, TIME_INCR_RESET);
  expect_read(REG_IRQ_ENABLE, 32'h0);

  // read-write, read-only and unlisted addresses
  regs.write(REG_IRQ_ENABLE, 32'h0000_007f);
  expect_read(REG_IRQ_ENABLE, 32'h0000_007f);
  regs.write(REG_IRQ_ENABLE, 32'h0);
  axil.write(REG_ID, 32'h1234_5678, resp);
  check(resp == 2'b00, $sformatf("write to ID got response %0d", resp));
  expect_read(REG_ID, ID_VALUE);
  axil.write(16'h0200, 32'h1, resp);
  check(resp == 2'b10, $sformatf("write to an unlisted address got response %0d", resp));
  expect_read(16'h0200, 32'h0, 2'b10);

  // local time of the cycle after the AR handshake
  for (int n = 0; n < 4; n++) begin
    regs.read(REG_NOW0, low);
    expected = gg_model_time_at(axil.last_read_cycle + 1);
    regs.read(REG_NOW1, high);
    check({high[7:0], low} == expected[39:0] && high[15:8] == expected[47:40],
          $sformatf("NOW reads %02h_%02h_%08h, expected %012h", high[15:8], high[7:0], low, expected[47:0]));
    repeat ($urandom_range(300)) @(posedge clk);
  end

  // table read-back, and a learned entry as the lookup reports it
  regs.table_write(TBL_VLAN, 77, vlan_entry(32'h0123, 32'h0101));
  regs.table_read(TBL_VLAN, 77, entry);
  check(entry == vlan_entry(32'h0123, 32'h0101), $sformatf("VLAN 77 reads back %064h", entry));
  learn_stations();
  begin
    int set = gg_model_fdb_set(mac_of(5), 1);
    regs.table_read(TBL_FDB, set * 4, entry);
    check(entry == fdb_entry(mac_of(5), 1, 1 << 5, 1'b0, 5), $sformatf("learned entry reads %064h", entry));
  end

  // an unknown table fails at once
  axil.write(REG_CMD, 32'h000f_0000, resp);
  regs.read(REG_STATUS, low);
  check(low[3], "command to table 15 does not set cmd_error");
endtask

// Host frames sent straight to one port, and link-local frames to the host
task automatic test_host_direct();
  /*verilator no_inline_task*/
  gg_frame frame;
  bring_up();
  learn_stations();
  for (int n = 0; n < 3; n++)
    for (int to = 0; to < 16; to++) begin
      frame = frame_to(HOST, mac_of(200 + to), 64 + 16 * n + to);
      frame.tdest = 16 | to;
      send(HOST, frame);
      frame = frame_to(HOST, mac_of(to % NUM_PORTS), 70);
      frame.tdest = to;
      send(HOST, frame);
    end
  for (int p = 0; p < NUM_PORTS; p++) begin
    send(p, frame_to(p, 48'h01_80_c2_00_00_00 | (p % 16), 64));
    send(p, frame_to(p, 48'h01_80_c2_00_00_10, 64));
  end
endtask

task automatic test_vlan_edit();
  /*verilator no_inline_task*/
  int pcp_shift[8] = '{1, 2, 3, 4, 5, 6, 7, 0};
  bring_up();
  regs.table_write(TBL_VLAN, 10, vlan_entry(32'h00ff, 32'h0005));
  regs.table_write(TBL_VLAN, 20, vlan_entry(32'h0f0f, 32'h0000));
  regs.table_write(TBL_PORT_IN, 3, port_in_entry(10, 5, 1'b1, 1'b1));
  config_port_out(4, class_identity, pcp_shift);
  learn_stations(10);
  for (int n = 0; n < 3; n++) begin
    for (int p = 0; p < 8; p++) begin
      send(p, frame_to(p, mac_of((p + 3) % 8), 100, 10, n));
      send(p, frame_to(p, mac_of((p + 5) % 8), 90, 0, 4));
      send(p, frame_to(p, mac_of((p + 1) % 8), 120, -1));
      send(p, frame_to(p, 48'hff_ff_ff_ff_ff_ff, 70, 20, 6));
    end
  end
endtask

task automatic test_random_mixed();
  /*verilator no_inline_task*/
  int frames = 150;
  void'($value$plusargs("frames=%d", frames));
  stream_counters_on = 1'b1;
  bring_up();
  for (int p = 0; p < NUM_PORTS; p++) begin
    tx_mon[p].backpressure = 30;
    set_tolerant(p, 1);
  end
  tolerate_nobuf = 1'b1;
  if (EN_CUT && cut_random) set_cut_through(1'b1);
  learn_stations();

  // tagged priority 6 frames to stations 0 to 3 are shaped at 1 Gb/s
  shaped_queue_map();
  for (int k = 0; k < 4; k++) shaped_stream(10 + k, mac_of(k), 1, 20 + k, 8 * NS, 4000, 10 + k, 64'd1_000_000 * NS);
  random_traffic(frames, 1518, -2, 40);
  for (int n = 0; n < frames / 4; n++) begin
    int from = $urandom_range(NUM_PORTS - 1);
    if (from != n % 4) send(from, shaped_frame(from, mac_of(n % 4), $urandom_range(1518, 60)));
  end
endtask

// Every port carries all eight classes. Both ATS classes are fed from
// several ingress ports into their own shaped queues, two ports shape
// classes 2 and 4 by credit, two run a gate list, and both sides of the
// switch see backpressure. Admission is opened up so that no copy is
// refused, and the ports with a gate list may lose copies only to the gate.
int cbs_ports[2];
int gate_ports[2];

// Slopes in bits per cycle with 16 fraction bits, at a share of the port rate
task automatic shape_class(int port, int tclass, int percent);
  /*verilator no_inline_task*/
  longint rate = longint'(port_gbps(port)) * 1000;
  longint idle = rate * percent / 100;
  regs.table_write(TBL_CBS, port * 8 + tclass,
                   cbs_entry(int'(idle * 2048 / 10), int'((idle - rate) * 2048 / 10), 16000, -12200));
endtask

// Class 7 is closed for 15 us in every 50 us and classes 0 to 5 for 5 us.
// Class 6 is never closed, and every window holds a 1,518-byte frame at 1 Gb/s.
task automatic run_gate_list(int port);
  /*verilator no_inline_task*/
  int gates[4] = '{8'hff, 8'hc0, 8'h7f, 8'hff};
  longint intervals[4] = '{20_000, 5_000, 15_000, 10_000};
  for (int entry = 0; entry < 4; entry++)
    regs.table_write(TBL_TAS_GCL, port * 64 + entry, tas_gcl_entry(gates[entry], intervals[entry]));
  regs.table_write(TBL_TAS, port, tas_entry(0, 50_000, 4, 8'hff, 1'b1));
endtask

task automatic test_random_classes();
  /*verilator no_inline_task*/
  int frames = 2;
  int shaped_to[2];
  void'($value$plusargs("frames=%d", frames));
  bring_up();
  cbs_ports = '{0, 1};
  gate_ports = '{2 % NUM_PORTS, NUM_PORTS - 2};
  shaped_to = '{0, NUM_PORTS - 3};
  for (int p = 0; p < NUM_PORTS; p++) begin
    regs.table_write(TBL_QM_ADMIT, p, qm_admit_entry(16'hffff, 0, 16'hffff, 0));
    tx_mon[p].backpressure = 25;
    rx_drv[p].bubbles = 10;
  end
  tolerate_nobuf = 1'b1;

  // a copy may wait a whole list cycle of 16,000 cycles for its gate
  drain_quiet = 20000;
  learn_stations(1);

  // shaped queue by ingress port, and one instance per destination and ATS class
  shaped_queue_map();
  for (int k = 0; k < 2; k++)
    for (int tclass = 5; tclass <= 6; tclass++) begin
      int handle = 20 + 2 * k + tclass - 5;
      shaped_pcp = tclass;
      shaped_stream(handle, mac_of(shaped_to[k]), 1, handle + 20, (24 + 8 * k) * NS, 3000, handle - 12,
                    64'd1_000_000 * NS);
    end
  for (int k = 0; k < 2; k++) begin
    shape_class(cbs_ports[k], 2, 30);
    shape_class(cbs_ports[k], 4, 20);

    // at four ports both gate ports are port 2, and its admin list must not be
    // written again while the first change is pending
    if (k == 0 || gate_ports[1] != gate_ports[0]) run_gate_list(gate_ports[k]);
    set_tolerant(gate_ports[k], 1'b1, TOLERATE_GATE);
  end

  // every class on every port, from random sources, in bursts
  for (int round = 0; round < frames; round++)
    for (int to = 0; to < NUM_PORTS; to++)
      for (int prio = 0; prio < 8; prio++) begin
        int from = $urandom_range(NUM_PORTS - 2);
        int len = ($urandom_range(3) == 0) ? $urandom_range(1518, 600) : $urandom_range(400, 60);
        gg_frame frame;
        if (from >= to) from++;
        frame = frame_to(from, mac_of(to), len, 1, prio);
        frame.gap = $urandom_range(3) == 0 ? $urandom_range(400) : 0;
        send(from, frame);
      end

  // shaped frames from several ingress ports compete in each ATS class
  for (int n = 0; n < 24 * frames; n++) begin
    int k = n % 2;
    int from = $urandom_range(NUM_PORTS - 2);
    gg_frame frame;
    if (from >= shaped_to[k]) from++;
    frame = frame_to(from, mac_of(shaped_to[k]), $urandom_range(800, 60), 1, 5 + (n / 2) % 2);
    frame.gap = $urandom_range(200);
    send(from, frame);
  end

  // bursts that the shaper and the gates must hold back
  for (int k = 0; k < 2; k++)
    for (int n = 0; n < 8 * frames; n++) begin
      int to = (n % 2) ? gate_ports[k] : cbs_ports[k];
      int from = $urandom_range(NUM_PORTS - 2);
      int prio = (n % 2) ? 7 : 2 + 2 * ((n / 2) % 2);
      if (from >= to) from++;
      send(from, frame_to(from, mac_of(to), $urandom_range(400, 100), 1, prio));
    end

  // back-to-back bursts from a 10 Gb/s port that the shaper must space out,
  // and class 7 frames spread over several cycles of the gate list
  for (int k = 0; k < 2; k++) begin
    int from = NUM_PORTS - 1 - k;
    for (int n = 0; n < 4 * frames; n++)
      send(from, frame_to(from, mac_of(cbs_ports[k]), $urandom_range(500, 300), 1, (n % 2) ? 4 : 2));
    for (int n = 0; n < 4 * frames; n++) begin
      gg_frame frame;
      from = $urandom_range(NUM_PORTS - 2);
      if (from >= gate_ports[k]) from++;
      frame = frame_to(from, mac_of(gate_ports[k]), $urandom_range(400, 100), 1, 7);
      frame.gap = $urandom_range(4000);
      send(from, frame);
    end
  end

  // a few broadcasts in every class
  for (int prio = 0; prio < 8; prio++) send(prio % NUM_PORTS, frame_to(prio % NUM_PORTS, 48'hff_ff_ff_ff_ff_ff, 100, 1, prio));
  shaped_pcp = 6;
  drain();

  // the stimulus must really make heads compete and hold frames back
  check(gg_model_starts(START_ATS_CONTESTED) >= 10,
        $sformatf("only %0d starts with another shaped queue of the class competing",
                  gg_model_starts(START_ATS_CONTESTED)));
  check(gg_model_starts(START_CONTESTED) >= 50,
        $sformatf("only %0d starts with another head competing", gg_model_starts(START_CONTESTED)));
  if (EN_TAS)
    check(gg_model_starts(START_GATE_HELD) > 0, "no frame waited for a closed gate");
  if (EN_CBS)
    check(gg_model_credit_wait_cycles() > 0, "no class waited for shaper credit");
endtask

task automatic test_rx_errors();
  /*verilator no_inline_task*/
  gg_frame frame;
  bring_up();
  learn_stations();
  for (int p = 0; p < NUM_PORTS; p++) begin
    int to = (p + 1) % NUM_PORTS;
    frame = frame_to(p, mac_of(to), 200);
    frame.tuser = 1'b1;
    send(p, frame);
    send(p, frame_to(p, mac_of(to), 1518));
    send(p, frame_to(p, mac_of(to), 1519));
    send(p, frame_to(p, mac_of(to), 1522, 1));
    send(p, frame_to(p, mac_of(to), 10));
    send(p, frame_to(p, mac_of(to), 16, 1));
    frame = frame_to(p, mac_of(to), 64);
    frame.tuser = 1'b1;
    send(p, frame);
    send(p, frame_to(p, mac_of(to), 60));
  end
endtask

task automatic test_reset_traffic();
  /*verilator no_inline_task*/
  bring_up();
  learn_stations();
  random_traffic(150, 1518);
  repeat (3000) @(posedge clk);

  // the model forgets everything the switch held
  apply_reset();
  wait_init();
  default_config();
  learn_stations();
  random_traffic(100, 1518);
endtask

// Line rate runs. Over 200 frames of 64 bytes one cycle of timing error is
// below 0.03% of the span, so the rate limit can sit at 0.999 of the line.
localparam real LINE_SHARE_MIN = 0.999;

// Every egress port gets exactly one ingress port of its own speed
function automatic int line_rate_to(int from);
  if (port_gbps(from) == 1) return (from + 1) % (NUM_PORTS - 5);
  return (from == NUM_PORTS - 1) ? NUM_PORTS - 5 : from + 1;
endfunction

function automatic void check_line_share(int port, real gbps);
  check(gbps >= LINE_SHARE_MIN * port_gbps(port),
        $sformatf("port %0d: %.4f Gb/s, below %.3f of the line rate of %0d Gb/s", port, gbps, LINE_SHARE_MIN,
                  port_gbps(port)));
endfunction

// Rate of one wire from the start times of its frames, each taking
// frame_bytes of line time. The first tenth of the frames is left out. Ends of
// several ports in one cycle can hold one frame of an exactly paced ingress
// back by up to about 20 cycles, and such an egress never wins that back. This
// happens most in the first frames but can fall at any frame, so the figure
// holds for the test's own start phases. The full span is printed beside it.
function automatic real steady_gbps(int port, real starts_ns[$], int frame_bytes);
  int count = starts_ns.size(), skip = starts_ns.size() / 10;
  real full = 0.0, steady = 0.0;
  if (count < 11) return 0.0;
  full = (count - 1) * frame_bytes * 8.0 / (starts_ns[count-1] - starts_ns[0]);
  steady = (count - 1 - skip) * frame_bytes * 8.0 / (starts_ns[count-1] - starts_ns[skip]);
  $display("port %0d: %.4f Gb/s from frame %0d on, %.4f Gb/s over all %0d frames", port, steady, skip, full,
           count);
  return steady;
endfunction

// Wire start times of the frames a port handed to its MAC, on a wire that
// sends each frame in frame_bytes of line time after the one before
function automatic void wire_starts(int port, int frame_bytes, ref real starts_ns[$]);
  real frame_ns = frame_bytes * 8.0 / port_gbps(port), free_ns = 0.0;
  starts_ns.delete();
  foreach (tx_mon[port].frame_starts[i]) begin
    real at = tx_mon[port].frame_starts[i] * 3.125;
    if (i > 0 && at < free_ns) at = free_ns;
    starts_ns.push_back(at);
    free_ns = at + frame_ns;
  end
endfunction

// Start of the measured traffic
int rate_rx_start[NUM_PORTS];
int rate_pmac_rx_start[NUM_PORTS];

function automatic void rate_start();
  for (int p = 0; p < NUM_PORTS; p++) begin
    tx_mon[p].frame_starts.delete();
    if (merge[p] != null) merge[p].wire_starts_ns.delete();
    scoreboard.done_cycles[p].delete();
    rate_rx_start[p] = rx_end_cycles[p].size();
    rate_pmac_rx_start[p] = pmac_rx_end_cycles[p].size();
  end
  scoreboard.keep_done = 1'b1;
endfunction

// Backlog of one egress port: frames whose last byte came in and that have
// not yet been handed over, at the end of every cycle. A queue that grows
// shows a backlog in the last quarter of the offered traffic above that of
// the first quarter, and one frame is allowed for the phase of the two ends.
function automatic void check_backlog(int port, longint offered[$], longint sent[$]);
  longint first, last, quarter;
  int backlog = 0, first_most = 0, last_most = 0, next_in = 0, next_out = 0;
  if (offered.size() < 8) begin
    fail($sformatf("port %0d: only %0d frames offered, too few for the backlog check", port, offered.size()));
    return;
  end
  offered.sort();
  sent.sort();
  check(sent.size() == offered.size(),
        $sformatf("port %0d: %0d frames offered, %0d sent", port, offered.size(), sent.size()));
  first = offered[0];
  last = offered[offered.size()-1];
  quarter = (last - first) / 4;
  for (longint c = first; c <= last; c++) begin
    while (next_in < offered.size() && offered[next_in] <= c) begin
      backlog++;
      next_in++;
    end
    while (next_out < sent.size() && sent[next_out] <= c) begin
      backlog--;
      next_out++;
    end
    if (c < first + quarter && backlog > first_most) first_most = backlog;
    if (c > last - quarter && backlog > last_most) last_most = backlog;
  end
  $display("port %0d: backlog %0d frames at most in the first quarter of %0d offered, %0d in the last", port,
           first_most, offered.size(), last_most);
  check(last_most <= first_most + 1,
        $sformatf("port %0d: backlog grows from %0d to %0d frames over the run", port, first_most, last_most));
endfunction

// Every egress port against the frames of its ingress port since rate_start
function automatic void check_rate_backlogs();
  scoreboard.keep_done = 1'b0;
  for (int to = 0; to < NUM_PORTS; to++) begin
    longint offered[$];
    for (int from = 0; from < NUM_PORTS; from++) begin
      if (line_rate_to(from) != to) continue;
      for (int i = rate_rx_start[from]; i < rx_end_cycles[from].size(); i++) offered.push_back(rx_end_cycles[from][i]);
      for (int i = rate_pmac_rx_start[from]; i < pmac_rx_end_cycles[from].size(); i++)
        offered.push_back(pmac_rx_end_cycles[from][i]);
    end
    check_backlog(to, offered, scoreboard.done_cycles[to]);
  end
endfunction

task automatic test_line_rate();
  /*verilator no_inline_task*/
  int frames = 200;
  void'($value$plusargs("frames=%d", frames));
  bring_up();
  learn_stations();
  rate_start();

  for (int n = 0; n < frames; n++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_gbps(p) == 1 && n >= frames / 10) continue;
      send(p, frame_to(p, mac_of(line_rate_to(p)), 64));
    end
  drain();
  check_rate_backlogs();

  // 64-byte frames take 84 bytes of line time each
  for (int p = 0; p < NUM_PORTS; p++) begin
    int count = tx_mon[p].frame_starts.size();
    real starts_ns[$];
    real gbps;
    wire_starts(p, 84, starts_ns);
    gbps = steady_gbps(p, starts_ns, 84);
    $display("port %0d: %0d frames of 64 bytes out at %.4f Gb/s (line rate %0d Gb/s)", p, count, gbps,
             port_gbps(p));
    check(count > 10, $sformatf("port %0d: %0d frames out", p, count));
    check_line_share(p, gbps);
    check(rx_drv[p].stalls == 0, $sformatf("port %0d: receive held by tready for %0d cycles", p, rx_drv[p].stalls));
  end
endtask

task automatic test_latency();
  /*verilator no_inline_task*/
  bring_up();
  learn_stations();
  scoreboard.min_latency = 64'h7fff_ffff_ffff_ffff;
  scoreboard.max_latency = 0;
  scoreboard.latency_count = 0;
  for (int n = 0; n < 20; n++) begin
    int from = n % NUM_PORTS;
    send(from, frame_to(from, mac_of((from + 3) % NUM_PORTS), 64 + 32 * n));
    drain(4000);
  end
  drain();
  $display("idle store-and-forward latency: %0d cycles at most (limit 48)", scoreboard.max_latency);
  check(scoreboard.latency_count == 20, $sformatf("%0d of 20 latency samples", scoreboard.latency_count));
  check(scoreboard.max_latency <= 48, $sformatf("latency %0d cycles above 48", scoreboard.max_latency));
endtask


// Shaped streams. A stream is matched in the ternary table by DA, VID and
// PCP, and its filter names the ATS instance.
localparam longint NS = 64'd65536;
int shaped_pcp = 6;

task automatic shaped_stream(int handle, longint da, int vid, int inst, longint tpb, int cbs, int group,
                             longint max_residence);
  /*verilator no_inline_task*/
  regs.table_write(TBL_ATS_GROUP, group, ats_group_entry(max_residence));
  regs.table_write(TBL_ATS_INST, inst, ats_inst_entry(int'(tpb), cbs, group));
  regs.table_write(TBL_FILTER, handle, filter_entry(inst));
  regs.table_write(TBL_STREAM_TCAM, handle, stream_entry(da, vid, shaped_pcp, handle));
endtask

function automatic gg_frame shaped_frame(int from, longint da, int len, int vid = 1);
  return frame_to(from, da, len, vid, shaped_pcp);
endfunction

// Shaped queue per ingress port and priority
task automatic shaped_queue_map();
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PORTS; p++)
    for (int prio = 0; prio < 8; prio++) regs.table_write(TBL_SQ_MAP, p * 8 + prio, sq_map_entry(p % 16));
endtask

// One instance fed from two ingress ports whose frames end in the same or
// adjacent cycles
task automatic test_ats_two_ports();
  /*verilator no_inline_task*/
  int from_a = NUM_PORTS - 5, from_b = NUM_PORTS - 4, to = 0;
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  shaped_stream(0, mac_of(to), 1, 7, 8 * NS, 3000, 3, 64'd2_000_000 * NS);
  for (int n = 0; n < 40; n++) begin
    gg_frame first = shaped_frame(from_a, mac_of(to), 64 + 8 * (n % 5));
    gg_frame second = shaped_frame(from_b, mac_of(to), first.len());

    // equal frames on two idle ports of one speed end 0, 1 or 2 cycles apart
    second.gap = n % 3;
    send(from_a, first);
    send(from_b, second);
    while (!rx_drv[from_a].idle() || !rx_drv[from_b].idle()) @(posedge clk);
    repeat (20 + n % 7) @(posedge clk);
  end
  drain();

  // the stimulus must really end frames of both ports in one or adjacent cycles
  begin
    int same = 0, adjacent = 0;
    for (int i = 0; i < rx_end_cycles[from_a].size(); i++)
      for (int j = 0; j < rx_end_cycles[from_b].size(); j++) begin
        if (rx_end_cycles[from_a][i] == rx_end_cycles[from_b][j]) same++;
        if (rx_end_cycles[from_b][j] - rx_end_cycles[from_a][i] == 1) adjacent++;
      end
    $display("frames of one instance ending in one cycle: %0d pairs, in adjacent cycles: %0d pairs", same, adjacent);
    check(same > 0 && adjacent > 0, "no frames of the instance ended in one or adjacent cycles");
  end
endtask

// Unshaped frames in a port default group, between shaped frames of the same group
task automatic test_ats_default_group();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, to = 4;
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  shaped_stream(6, mac_of(to), 1, 19, 16 * NS, 1000, 9, 64'd40_000 * NS);
  regs.table_write(TBL_ATS_PORT_GROUP, from * 8 + shaped_pcp, ats_port_group_entry(9, 1'b1));
  for (int n = 0; n < 40; n++) begin
    if (n % 3 == 0) send(from, frame_to(from, mac_of(to + 1), 200 + 10 * n, 1, shaped_pcp));
    else send(from, shaped_frame(from, mac_of(to), 100 + 20 * n));
  end
endtask

// An instance idle past half the local time wrap, with L/CIR above the burst
// time. Time runs fast so that the idle time fits the run.
task automatic test_ats_idle_wrap();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, to = 1;
  longint fast_incr = 64'h8000_0000;
  bring_up();
  shaped_queue_map();
  learn_stations(1);

  // burst time 160 us, L/CIR 1.2 ms for 1,200 bytes, 400 us residence
  shaped_stream(1, mac_of(to), 1, 9, 1000 * NS, 160, 4, 64'd400_000 * NS);
  regs.set_time_incr(int'(fast_incr));
  send(from, shaped_frame(from, mac_of(to), 1200));
  send(from, shaped_frame(from, mac_of(to), 100));
  drain(100000);

  // idle 10 ms, past half the wrap of 8.39 ms
  repeat (int'(64'd10_000_000 * (64'd1 << 24) / fast_incr)) @(posedge clk);
  send(from, shaped_frame(from, mac_of(to), 1200));
  send(from, shaped_frame(from, mac_of(to), 300));
  drain(100000);
  repeat (int'(64'd9_000_000 * (64'd1 << 24) / fast_incr)) @(posedge clk);
  send(from, shaped_frame(from, mac_of(to), 1200));
  drain(100000);
  regs.set_time_incr(TIME_INCR_RESET);
endtask

// Residence-time discards leave the instance and group untouched
task automatic test_ats_residence();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, to = 2;
  bring_up();
  shaped_queue_map();
  learn_stations(1);

  // 100 Mb/s instance, 5 us residence: a burst of 200-byte frames overruns it
  shaped_stream(2, mac_of(to), 1, 11, 80 * NS, 400, 5, 64'd5_000 * NS);
  for (int n = 0; n < 30; n++) send(from, shaped_frame(from, mac_of(to), 200 + 4 * n));
  drain();
  repeat (4000) @(posedge clk);
  for (int n = 0; n < 10; n++) send(from, shaped_frame(from, mac_of(to), 100));
  drain();
  check(u_dut.u_ats_mon.residence_drops > 0, "no residence discard happened");
endtask

// CIR and CBS rewritten while the instance's frames are in the pipeline
task automatic test_ats_rewrite();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, to = 3;
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  shaped_stream(3, mac_of(to), 1, 13, 16 * NS, 1500, 6, 64'd1_000_000 * NS);
  for (int round = 0; round < 10; round++) begin
    for (int n = 0; n < 12; n++) send(from, shaped_frame(from, mac_of(to), 64 + 40 * n));
    repeat (150 + 37 * round) @(posedge clk);
    regs.table_write(TBL_ATS_INST, 13, ats_inst_entry(int'((8 + 4 * (round % 6)) * NS), 500 + 300 * (round % 6), 6, 0), 0);
    regs.wait_cmd();
    drain();
  end
endtask

// An errored frame multicast to every port, ending after its cells were
// allocated, between good shaped frames
task automatic test_ats_error_multicast();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5;
  gg_frame frame;
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  shaped_stream(4, 48'hff_ff_ff_ff_ff_ff, 1, 15, 8 * NS, 3000, 7, 64'd1_000_000 * NS);
  for (int n = 0; n < 6; n++) begin
    send(from, shaped_frame(from, 48'hff_ff_ff_ff_ff_ff, 300));
    frame = shaped_frame(from, 48'hff_ff_ff_ff_ff_ff, 1500);
    frame.tuser = 1'b1;
    send(from, frame);
    send(from, shaped_frame(from, 48'hff_ff_ff_ff_ff_ff, 1400));
  end
endtask

// Shaped multicast to every idle port: first beat within 16 cycles of E
task automatic test_ats_multicast_start();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5;
  bring_up();
  shaped_queue_map();
  learn_stations(1);

  // 100 Mb/s instance with a one-frame burst, so the second frame of each
  // pair waits about 5 us for E, long after the first has left every port
  shaped_stream(5, 48'hff_ff_ff_ff_ff_ff, 1, 17, 80 * NS, 64, 8, 64'd1_000_000 * NS);
  scoreboard.elig_delay_watch = 1'b1;
  for (int n = 0; n < 8; n++) begin
    gg_frame frame = shaped_frame(from, 48'hff_ff_ff_ff_ff_ff, 64);
    frame.gap = 3000;
    send(from, frame);
    send(from, shaped_frame(from, 48'hff_ff_ff_ff_ff_ff, 64 + n));
  end
  drain();
  $display("E to first beat on idle ports: %0d cycles at most over %0d copies (limit 16)",
           scoreboard.max_elig_delay, scoreboard.elig_delay_count);
  check(scoreboard.elig_delay_count >= 8 * (NUM_PORTS - 1), $sformatf("only %0d copies waited for E on an idle port",
                                                                      scoreboard.elig_delay_count));
  check(scoreboard.max_elig_delay <= 16, $sformatf("E to first beat %0d cycles", scoreboard.max_elig_delay));
endtask

// Learning during long frames and stream-table commits in flight
task automatic test_learn_in_flight();
  /*verilator no_inline_task*/
  int long_port = NUM_PORTS - 5, short_port = NUM_PORTS - 4, other = 0;
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  for (int round = 0; round < 12; round++) begin
    longint station = mac_of(300 + round);
    gg_frame frame = make_frame(48'hff_ff_ff_ff_ff_ff, station, 1, 0, 1500, next_tag++);
    send(long_port, frame);

    // short frames to the new station end around the long frame's end
    for (int n = 0; n < 30; n++) begin
      gg_frame short_frame = frame_to(short_port, station, 64, 1);
      short_frame.gap = (n == 0) ? 80 + 3 * round : 0;
      send(short_port, short_frame);
    end

    // a stream entry for the new station is committed while frames arrive
    fork
      begin
        int set = gg_model_stream_set(station, 1, 0);
        repeat (120 + 5 * round) @(posedge clk);
        regs.table_write(TBL_STREAM_HASH, set * 4 + round % 4, stream_entry(station, 1, 0, 30 + round % 8), 0);
      end
      begin
        repeat (100) @(posedge clk);
        for (int n = 0; n < 20; n++) send(other, frame_to(other, station, 64, 1));
      end
    join
    regs.wait_cmd();
    drain();
  end

  // short frames must end right around the long frame that teaches their DA
  begin
    int ahead = 0, behind = 0;
    for (int i = 0; i < rx_end_cycles[long_port].size(); i++)
      for (int j = 0; j < rx_end_cycles[short_port].size(); j++) begin
        longint delta = rx_end_cycles[short_port][j] - rx_end_cycles[long_port][i];
        if (delta >= -3 && delta <= 0) ahead++;
        if (delta >= 1 && delta <= 3) behind++;
      end
    $display("short frames ending up to 3 cycles before the long frame: %0d, after it: %0d", ahead, behind);
    $display("commits in the cycle of a frame end or the next: %0d", commits_next_to_frames);
    check(ahead > 0 && behind > 0, "no short frame ended right before and right after a long one");
  end
endtask

// Broadcast floods oversubscribed ports while a unicast flow between two
// other ports loses nothing. The flooded ports run at 10 Gb/s so that their
// queues drain within the run, and each gets twice that. With +tight_admit
// their queue entry limits are cut, so the default build refuses copies too.
task automatic test_flood_oversubscribed();
  /*verilator no_inline_task*/
  int flood_a = NUM_PORTS - 5, flood_b = NUM_PORTS - 4, uni_from = NUM_PORTS - 3, uni_to = NUM_PORTS - 2;
  int flood_members = ((1 << (NUM_PORTS - 5)) - 1) | (1 << flood_a) | (1 << flood_b);
  int frames = 600;
  void'($value$plusargs("frames=%d", frames));
  bring_up();
  regs.table_write(TBL_VLAN, 100, vlan_entry(flood_members, flood_members));
  for (int p = 0; p < NUM_PORTS - 5; p++) begin
    config_port_out(p, class_identity, class_identity, 10000);
    if ($test$plusargs("tight_admit")) regs.table_write(TBL_QM_ADMIT, p, qm_admit_entry(16, 1, 16, 6));
  end
  learn_stations();
  for (int p = 0; p < NUM_PORTS - 5; p++) set_tolerant(p, 1);
  for (int p = 0; p < NUM_PORTS; p++) tx_mon[p].frames = 0;
  for (int n = 0; n < frames; n++) begin
    send(flood_a, make_frame(48'hff_ff_ff_ff_ff_ff, mac_of(flood_a), 100, 0, 64, next_tag++));
    send(flood_b, make_frame(48'hff_ff_ff_ff_ff_ff, mac_of(flood_b), 100, 0, 64, next_tag++));
    send(uni_from, frame_to(uni_from, mac_of(uni_to), 64));
  end
  drain();
  check(gg_model_outstanding(uni_to) == 0, "unicast flow lost frames");
  check(tx_mon[uni_to].frames == frames, $sformatf("unicast flow: %0d of %0d frames", tx_mon[uni_to].frames, frames));

  // a MAC cannot wait, so the unicast flow must never see tready low
  check(rx_drv[uni_from].stalls == 0,
        $sformatf("unicast source held by tready for %0d cycles", rx_drv[uni_from].stalls));
  begin
    longint refused = 0;
    for (int p = 0; p < NUM_PORTS - 5; p++) refused += gg_model_refused(p, 0) + gg_model_outstanding(p);
    $display("flood copies refused or missing before the counter check: %0d", refused);
    check(refused > 0, "the flood was never refused, so the ports were not oversubscribed");
  end
endtask

task automatic run_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "smoke": test_smoke();
    "flood_learn": test_flood_learn();
    "vlan_edit": test_vlan_edit();
    "host_direct": test_host_direct();
    "policing": test_policing();
    "registers": test_registers();
    "random_mixed": test_random_mixed();
    "random_classes": test_random_classes();
    "rx_errors": test_rx_errors();
    "reset_traffic": test_reset_traffic();
    "line_rate": test_line_rate();
    "latency": test_latency();
    "ats_two_ports": test_ats_two_ports();
    "ats_idle_wrap": test_ats_idle_wrap();
    "ats_residence": test_ats_residence();
    "ats_default_group": test_ats_default_group();
    "ats_rewrite": test_ats_rewrite();
    "ats_error_multicast": test_ats_error_multicast();
    "ats_multicast_start": test_ats_multicast_start();
    "learn_in_flight": test_learn_in_flight();
    "flood_oversubscribed": test_flood_oversubscribed();
    "meter_idle_wrap": test_meter_idle_wrap();
    "gate_idle_wrap": test_gate_idle_wrap();
    "head_wait_wrap": test_head_wait_wrap();
    "ats_elig_wrap": test_ats_elig_wrap();
    "cbs_back_to_back": test_cbs_back_to_back();
    "tas_late_start": test_tas_late_start();
    "preselect_replace": test_preselect_replace();
    "default_group": test_default_group();
    "counter_full_load": test_counter_full_load();
    "refused_copies_count": test_refused_copies_count();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
