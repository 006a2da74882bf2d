// Frame preemption tests of tb_top

localparam int OP_SET_GATES_ENTRY = 0;
localparam int OP_HOLD_ENTRY = 1;
localparam int OP_RELEASE_ENTRY = 2;

// Largest legal pMAC reception time limit with no instance configured
localparam longint PMAC_LIMIT_CAP_NS = 64'd3_670_016;

function automatic bit [255:0] preempt_entry(int preemptable, int add_frag_size, longint limit_ns);
  bit [255:0] data = '0;
  data[7:0] = preemptable[7:0];
  data[9:8] = add_frag_size[1:0];
  data[37:16] = limit_ns[21:0];
  return data;
endfunction

function automatic bit [255:0] tas_gcl_op_entry(int gates, longint interval_ns, int op);
  bit [255:0] data = tas_gcl_entry(gates, interval_ns);
  data[41:40] = op[1:0];
  return data;
endfunction

function automatic int pmac_port(int index);
  return gg_pmac_port(EN_PREEMPT ? PMAC_PORTS : '0, index);
endfunction

function automatic int pmac_count();
  return EN_PREEMPT ? gg_pmac_count(PMAC_PORTS) : 0;
endfunction

// Status, addFragSize and reception limit of one port, mirrored in the merge
task automatic set_preempt(int port, int preemptable, int add_frag_size = 0, longint limit_ns = 64'd1_000_000);
  /*verilator no_inline_task*/
  regs.table_write(TBL_PREEMPT, port, preempt_entry(preemptable, add_frag_size, limit_ns));
  merge[port].add_frag_size = add_frag_size;
endtask

// The merge model takes over the transmit interfaces of the port
task automatic merge_on(int port, bit active = 1'b1, int add_frag_size = 0);
  /*verilator no_inline_task*/
  tx_mon[port].merged = 1'b1;
  merge[port].mbps = port_gbps(port) * 1000;
  merge[port].add_frag_size = add_frag_size;
  merge[port].enabled = 1'b1;
  merge[port].set_active(active, cycle);
endtask

// Gate list with operations on a port, mirrored in the wire checker
task automatic preempt_program(int port, longint base_ns, longint cycle_ns, int gates[], longint intervals_ns[],
                               int ops[]);
  /*verilator no_inline_task*/
  gg_merge_list list = new();
  for (int n = 0; n < gates.size(); n++) begin
    regs.table_write(TBL_TAS_GCL, port * 64 + n, tas_gcl_op_entry(gates[n], intervals_ns[n], ops[n]));
    list.gates[n] = 8'(gates[n]);
    list.interval_ns[n] = intervals_ns[n];
    list.op[n] = ops[n];
  end
  list.base_ns = base_ns;
  list.cycle_ns = cycle_ns;
  list.length = gates.size();
  list.running = 1'b1;
  regs.table_write(TBL_TAS, port, tas_entry(base_ns, cycle_ns, gates.size(), 8'hff, 1'b1));
  merge[port].list = list;
endtask

// A tagged frame of one class to a port. Every egress port strips the tag.
function automatic gg_frame class_frame(int from, int to, int tclass, int len);
  int tag;
  return tagged_frame(from, mac_of(to), len, 1, tclass, tag);
endfunction

function automatic int other_port(int port, int step);
  int result = port;
  for (int n = 0; n < step; n++) begin
    result = (result + 1) % (NUM_PORTS - 1);
    if (result == port) result = (result + 1) % (NUM_PORTS - 1);
  end
  return result;
endfunction

task automatic preempt_report();
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PORTS; p++) if (merge[p].enabled) merge[p].report();
endtask

// Preemption counters against the model and the merge
task automatic check_preempt_counters();
  /*verilator no_inline_task*/
  longint frames, octets;
  int rises_before[NUM_PORTS];

  // a list that keeps running can raise the hold while the snapshot is taken
  rises_before = hold_rises;
  regs.snapshot();
  for (int index = 0; index < pmac_count(); index++) begin
    int port = pmac_port(index);
    regs.preempt_counter(port, CNT_PMAC_RX, frames, octets);
    check(frames == gg_model_preempt_count(port, CNT_PMAC_RX, 0) &&
          octets == gg_model_preempt_count(port, CNT_PMAC_RX, 1),
          $sformatf("port %0d: PMAC_RX reads %0d frames, %0d octets, model %0d, %0d", port, frames, octets,
                    gg_model_preempt_count(port, CNT_PMAC_RX, 0), gg_model_preempt_count(port, CNT_PMAC_RX, 1)));
    regs.preempt_counter(port, CNT_PMAC_TX, frames, octets);
    check(frames == merge[port].frames_sent[1] && octets == merge[port].octets_sent[1],
          $sformatf("port %0d: PMAC_TX reads %0d frames, %0d octets, the pMAC interface sent %0d, %0d", port, frames,
                    octets, merge[port].frames_sent[1], merge[port].octets_sent[1]));
    regs.preempt_counter(port, CNT_PMAC_LIMIT, frames, octets);
    check(frames == gg_model_preempt_count(port, CNT_PMAC_LIMIT, 0) &&
          octets == gg_model_preempt_count(port, CNT_PMAC_LIMIT, 1),
          $sformatf("port %0d: PMAC_LIMIT reads %0d frames, %0d octets, model %0d, %0d", port, frames, octets,
                    gg_model_preempt_count(port, CNT_PMAC_LIMIT, 0), gg_model_preempt_count(port, CNT_PMAC_LIMIT, 1)));
    regs.preempt_counter(port, CNT_HOLD, frames, octets);
    check(frames >= rises_before[port] && frames <= hold_rises[port] && octets == 0,
          $sformatf("port %0d: HOLD reads %0d, %0d octets, the hold request rose %0d to %0d times", port, frames,
                    octets, rises_before[port], hold_rises[port]));
  end
endtask

task automatic finish_preempt_test(int limit = 150000);
  /*verilator no_inline_task*/
  drain(limit);
  preempt_report();
  check_preempt_counters();
endtask

// Express and preemptable frames through the merge, both directions
task automatic test_preempt_basic();
  /*verilator no_inline_task*/
  bring_up();
  learn_stations(1);
  for (int index = 0; index < pmac_count(); index++) begin
    int port = pmac_port(index);
    set_preempt(port, 8'h0f);
    merge_on(port);
    pmac_rx_drv[port].fragment_gap_max = 40;
  end
  for (int n = 0; n < 40; n++)
    for (int index = 0; index < pmac_count(); index++) begin
      int port = pmac_port(index), from = other_port(port, 1 + n % 3);
      send(from, class_frame(from, port, n % 8, 64 + 37 * n));
      if (n % 2 == 0) pmac_rx_drv[port].pending.push_back(class_frame(port, from, n % 4, 200 + 29 * n));
      else send(port, class_frame(port, from, 4 + n % 4, 100 + 13 * n));
    end
  finish_preempt_test();
endtask

// Express latency with a maximum-length preemptable frame on the wire. The
// express frames sweep the cycles around the preemptable channel's dequeue
// of the next long frame, one cycle apart, so that one of them reaches
// gg_qm just after that dequeue. Express ATS frames wait for an E that falls
// while a long frame is on the wire.
task automatic test_preempt_latency();
  /*verilator no_inline_task*/
  int port = pmac_port(0), long_from = other_port(port, 1), short_from = other_port(port, 2);
  int ats_from = other_port(port, 3), samples = 64;
  longint worst = 0, worst_ats = 0;
  int measured = 0;
  void'($value$plusargs("samples=%d", samples));
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  capture_on = 1'b1;
  set_preempt(port, 8'h0f);
  merge_on(port);
  shaped_stream(6, mac_of(port), 1, 30, 8 * NS, 64, 9, 64'd1_000_000 * NS);
  scoreboard.elig_delay_watch = 1'b1;
  scoreboard.max_elig_delay = 0;
  scoreboard.elig_delay_count = 0;

  for (int n = 0; n < samples; n++) begin
    int count = merge[port].frames_sent[1];
    gg_frame express;
    send(long_from, class_frame(long_from, port, 0, 1518));
    send(long_from, class_frame(long_from, port, 1, 1518));

    // the first long frame goes on the wire, the second is dequeued about
    // the lead before its estimated end, some 370 cycles after the first beat
    for (int waited = 0; merge[port].queue[1].size() == 0 && merge[port].frames_sent[1] == count; waited++) begin
      if (waited == 5000) begin
        fail("no class 0 frame on the pMAC interface within 5,000 cycles");
        finish_test();
      end
      @(posedge clk);
    end
    repeat (330 + n % 48) @(posedge clk);
    express = class_frame(short_from, port, 7, 64);
    send(short_from, express);
    // two ATS frames of 64 bytes in a 64-byte bucket, so the second waits
    // 512 ns for its E, which falls while the next long frame is sent
    if (n % 4 == 0) begin
      send(ats_from, shaped_frame(ats_from, mac_of(port), 64));
      send(ats_from, shaped_frame(ats_from, mac_of(port), 64));
    end
    drain(20000);
  end
  drain();
  foreach (rx_seen[short_from][k]) begin
    int tag = rx_seen[short_from][k].tag;
    if (!merge[port].offer_of_tag.exists(tag)) continue;
    measured++;
    if (merge[port].offer_of_tag[tag] - rx_seen[short_from][k].last_cycle > worst)
      worst = merge[port].offer_of_tag[tag] - rx_seen[short_from][k].last_cycle;
  end
  $display("express first beat offered %0d cycles at most after the last byte in, over %0d frames (limit 48)", worst,
           measured);
  $display("express ATS head offered %0d cycles at most after E, over %0d frames (limit 16)",
           scoreboard.max_elig_delay, scoreboard.elig_delay_count);
  check(measured >= samples, $sformatf("only %0d of %0d express latency samples", measured, samples));
  check(worst <= 48, $sformatf("express first beat %0d cycles after the last byte in", worst));
  check(scoreboard.elig_delay_count > 0, "no express ATS frame waited for its E");
  check(scoreboard.max_elig_delay <= 16, $sformatf("express ATS head %0d cycles after E", scoreboard.max_elig_delay));
  finish_preempt_test();
endtask

// Line rate with 64-byte frames on both interfaces of every preemption port,
// in both directions, and every other port loaded as in the line rate test.
// Each egress port gets one ingress port of its own speed, and a preemption
// port's two halves come from two ports at half rate each.
task automatic test_preempt_line_rate();
  /*verilator no_inline_task*/
  int frames = 200, add_frag_size = 0;
  longint first_ns[16], last_ns[16];
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("add_frag_size=%d", add_frag_size));
  bring_up();
  learn_stations(1);
  for (int index = 0; index < pmac_count(); index++) begin
    int port = pmac_port(index);
    set_preempt(port, 8'h0f, add_frag_size);
    merge_on(port, 1'b1, add_frag_size);
    rx_drv[port].byte_mcycles *= 2;
    pmac_rx_drv[port].byte_mcycles *= 2;
  end
  rate_start();

  for (int n = 0; n < frames; n++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      int to = line_rate_to(p);
      if (port_gbps(p) == 1 && n >= frames / 10) continue;
      if (is_pmac_port(p)) begin
        send(p, class_frame(p, to, 7, 64));
        pmac_rx_drv[p].pending.push_back(class_frame(p, to, n % 4, 64));
      end else begin
        send(p, class_frame(p, to, is_pmac_port(to) ? (n % 2 ? 7 : n % 4) : 0, 64));
      end
    end
  drain();
  check_rate_backlogs();

  // every port's wire, 84 bytes of line time per frame
  for (int p = 0; p < NUM_PORTS; p++) begin
    int count = merge[p].enabled ? merge[p].frames_sent[0] + merge[p].frames_sent[1] : tx_mon[p].frame_starts.size();
    real starts_ns[$];
    real gbps;
    if (merge[p].enabled) starts_ns = merge[p].wire_starts_ns;
    else wire_starts(p, 84, starts_ns);
    gbps = steady_gbps(p, starts_ns, 84);
    $display("port %0d: %0d frames of 64 bytes out at %.4f Gb/s (line rate %0d Gb/s)", p, count, gbps, port_gbps(p));
    check(count > 10, $sformatf("port %0d: %0d frames out", p, count));
    check_line_share(p, gbps);
    check(rx_drv[p].stalls == 0 && pmac_rx_drv[p].stalls == 0,
          $sformatf("port %0d: receive held by tready for %0d and %0d cycles", p, rx_drv[p].stalls,
                    pmac_rx_drv[p].stalls));
  end
  finish_preempt_test();
endtask

// A gated preemptable class beside express traffic, three quarters of line
// rate in all, long enough for any drift of the wire estimate to push a
// frame past a close. Class 0 gets a quarter of the line and is open for
// 7 us of every 10 us, beside express frames at half the line.
task automatic test_preempt_gated_drift();
  /*verilator no_inline_task*/
  int port = pmac_port(0), from_express = other_port(port, 1), from_preempt = other_port(port, 2);
  int frames = 3000, add_frag_size = 0;
  longint base;
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("add_frag_size=%d", add_frag_size));
  bring_up();
  learn_stations(1);
  set_preempt(port, 8'h0f, add_frag_size);
  merge_on(port, 1'b1, add_frag_size);
  rx_drv[from_express].byte_mcycles *= 2;
  rx_drv[from_preempt].byte_mcycles *= 4;

  // class 0 open 7 us of every 10 us, the express class always
  base = longint'(ptp_ns(cycle)) / 1000 * 1000 + 20000;
  preempt_program(port, base, 10000, '{8'hff, 8'hfe}, '{7000, 3000}, '{0, 0});
  for (int n = 0; n < frames; n++) begin
    send(from_express, class_frame(from_express, port, 7, 64));
    send(from_preempt, class_frame(from_preempt, port, 0, 64));
  end
  watchdog_cycles = 400000 + frames * 60;
  finish_preempt_test(watchdog_cycles);
  check(merge[port].gate_checked >= frames, $sformatf("only %0d segments checked against the gate list",
                                                      merge[port].gate_checked));
endtask

// Hold and release. Class 7 is express and owns the hold entry, which the
// release entry directly follows. Long preemptable frames of classes 0 to 2
// run all the time. Class 0 stays open from the release to the next hold, so
// a class 0 frame that does not fit before the hold is committed anyway, cut
// at the hold and finished after the release, and frames committed during
// the hold are judged from the release. Class 1 is closed in the release
// entry and class 2 is open there for only 1 us, too short for its frames,
// so neither may run across a hold. Each list cycle is 40 us:
//
//   entry 0  SetGateStates        20 us  classes 0 to 6
//   entry 1  Set-And-Hold-MAC      5 us  class 7
//   entry 2  Set-And-Release-MAC   1 us  classes 0 and 2 to 6
//   entry 3  SetGateStates        14 us  classes 0, 1 and 3 to 6
task automatic hold_release(bit active);
  /*verilator no_inline_task*/
  int port = pmac_port(0), from_long = other_port(port, 1), from_short = other_port(port, 2);
  int cycles = 12, across[3], during_hold = 0;
  longint base, cycle_ns = 40000, hold_at = 20000, release_at = 25000;
  void'($value$plusargs("cycles=%d", cycles));
  bring_up();
  learn_stations(1);
  set_preempt(port, 8'h0f);
  merge_on(port, active);
  merge[port].hold_advance_ns = 300.0;
  merge[port].keep_frames = 1'b1;
  rx_drv[from_long].byte_mcycles *= 2;
  base = longint'(ptp_ns(cycle)) / 1000 * 1000 + 20000;
  preempt_program(port, base, cycle_ns, '{8'h7f, 8'h80, 8'h7d, 8'h7b}, '{20000, 5000, 1000, 14000},
                  '{OP_SET_GATES_ENTRY, OP_HOLD_ENTRY, OP_RELEASE_ENTRY, OP_SET_GATES_ENTRY});
  for (int n = 0; n < cycles * 24; n++) begin
    send(from_long, class_frame(from_long, port, n % 3, 1200 + 13 * (n % 24)));
    if (n % 3 == 0) send(from_short, class_frame(from_short, port, 7, 64 + n % 200));
  end
  watchdog_cycles = 200000 + cycles * 13000;
  drain(watchdog_cycles);
  $display("hold request rose %0d times on port %0d", hold_rises[port], port);
  if (active) check(hold_rises[port] >= cycles - 2, $sformatf("hold request rose only %0d times", hold_rises[port]));
  else check(hold_rises[port] == 0, $sformatf("hold request rose %0d times on an inactive port", hold_rises[port]));
  check(merge[port].gate_checked > cycles * 20, $sformatf("only %0d segments checked against the gate list",
                                                          merge[port].gate_checked));

  // frames on the wire against the holds
  across = '{0, 0, 0};
  foreach (merge[port].sent_frames[k]) begin
    gg_merge_frame frame = merge[port].sent_frames[k];
    int tclass = merge[port].frame_class[k];
    real first = frame.segment_start[0], last = frame.segment_end[frame.segment_end.size()-1];
    real first_beat = merge[port].ns_of(frame.first_cycle);
    longint index;
    real hold_ns, release_ns;
    if (frame.channel != 1 || first < real'(base)) continue;
    index = longint'($floor((first - real'(base)) / real'(cycle_ns)));
    hold_ns = real'(base + index * cycle_ns + hold_at);
    release_ns = real'(base + index * cycle_ns + release_at);
    if (first < hold_ns && last > release_ns) begin
      across[tclass]++;
      check(tclass == 0, $sformatf("class %0d frame of %0d bytes runs across the hold at %0.1f ns", tclass,
                                   frame.data.size(), hold_ns));
    end

    // a first beat taken while the hold was up goes on the wire from the release
    index = longint'($floor((first_beat - real'(base)) / real'(cycle_ns)));
    hold_ns = real'(base + index * cycle_ns + hold_at);
    release_ns = real'(base + index * cycle_ns + release_at);
    if (active && first_beat > hold_ns + 20.0 && first_beat < release_ns) begin
      during_hold++;
      check(first >= release_ns - 1.0, $sformatf("class %0d frame taken during the hold at %0.1f ns starts at %0.1f ns",
                                                 tclass, first_beat, first));
    end
  end
  $display("preemptable frames across a hold: class 0 %0d, class 1 %0d, class 2 %0d; %0d taken during a hold",
           across[0], across[1], across[2], during_hold);
  if (active) begin
    check(across[0] > 0, "no class 0 frame was cut at a hold and finished after the release");
    check(during_hold > 0, "no preemptable frame was committed while the hold was up");
  end else begin
    check(across[0] == 0, "a frame ran across the hold entry with preemption inactive");
  end
  preempt_report();
  check_preempt_counters();
endtask

// pMAC reception time limit. Frames held by the link partner between
// fragments: past the limit, around it cycle by cycle, and well inside it.
task automatic test_preempt_rx_limit();
  /*verilator no_inline_task*/
  int port = pmac_port(0), to = other_port(port, 1);
  longint limit_ns = 10000;
  int limit_cycles;
  void'($value$plusargs("limit_ns=%d", limit_ns));
  limit_cycles = int'(limit_ns * 1000 / 3125);
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  set_preempt(port, 8'h0f, 0, limit_ns);
  shaped_stream(7, mac_of(to), 1, 31, 8 * NS, 3000, 11, 64'd4_000_000 * NS);

  // a 256-byte frame takes 32 beats; the pause puts t_eof - a around the limit
  for (int offset = -6; offset <= 6; offset++) begin
    gg_frame frame = shaped_frame(port, mac_of(to), 256);
    frame.pause_at = 80;
    frame.pause_cycles = limit_cycles - 66 + offset;
    pmac_rx_drv[port].pending.push_back(frame);
    frame = class_frame(port, to, 3, 300);
    frame.pause_at = 64;
    frame.pause_cycles = limit_cycles - 75 + offset;
    pmac_rx_drv[port].pending.push_back(frame);
    send(port, class_frame(port, to, 5, 90));
  end
  // fragment gaps only once the paused frames are in, so that they keep their span
  while (!pmac_rx_drv[port].idle()) @(posedge clk);
  pmac_rx_drv[port].fragment_gap_max = 30;
  for (int n = 0; n < 10; n++) pmac_rx_drv[port].pending.push_back(class_frame(port, to, n % 8, 200 + n));
  watchdog_cycles = 400000 + 26 * limit_cycles;
  drain(watchdog_cycles);
  $display("port %0d: %0d pMAC frames dropped by the reception time limit, %0d passed", port,
           gg_model_preempt_count(port, CNT_PMAC_LIMIT, 0), gg_model_preempt_count(port, CNT_PMAC_RX, 0));
  check(gg_model_preempt_count(port, CNT_PMAC_LIMIT, 0) > 0 && gg_model_preempt_count(port, CNT_PMAC_RX, 0) > 10,
        "the frames did not fall on both sides of the limit");
  check_preempt_counters();
endtask

// A frame held for several ms at the largest limit, and one past it
task automatic test_preempt_rx_limit_long();
  /*verilator no_inline_task*/
  int port = pmac_port(0), to = other_port(port, 1);
  longint limit_ns = PMAC_LIMIT_CAP_NS;
  gg_frame frame;
  bring_up();
  learn_stations(1);
  set_preempt(port, 8'h0f, 0, limit_ns);
  frame = class_frame(port, to, 2, 400);
  frame.pause_at = 64;
  frame.pause_cycles = int'((limit_ns - 2000) * 1000 / 3125);
  pmac_rx_drv[port].pending.push_back(frame);
  frame = class_frame(port, to, 2, 400);
  frame.pause_at = 64;
  frame.pause_cycles = int'((limit_ns + 2000) * 1000 / 3125);
  pmac_rx_drv[port].pending.push_back(frame);
  for (int n = 0; n < 20; n++) send(port, class_frame(port, to, 6, 100 + n));
  watchdog_cycles = 200000 + 2 * limit_ns * 1000 / 3125;
  drain(watchdog_cycles);
  check(gg_model_preempt_count(port, CNT_PMAC_LIMIT, 0) == 1 && gg_model_preempt_count(port, CNT_PMAC_RX, 0) == 1,
        "the model does not see one frame on each side of the limit");
  check_preempt_counters();
endtask

// The active input toggled under traffic in both directions on every port
task automatic test_preempt_toggle();
  /*verilator no_inline_task*/
  int frames = 400;
  void'($value$plusargs("frames=%d", frames));
  bring_up();
  learn_stations(1);
  for (int index = 0; index < pmac_count(); index++) begin
    set_preempt(pmac_port(index), 8'h3c);
    merge_on(pmac_port(index), 1'b0);
    pmac_rx_drv[pmac_port(index)].fragment_gap_max = 20;
  end
  fork
    for (int n = 0; n < frames; n++) begin
      int index = n % pmac_count(), port = pmac_port(index), from = other_port(port, 1 + n % 4);
      send(from, class_frame(from, port, $urandom_range(7), $urandom_range(1518, 60)));
      if (n % 3 == 0) pmac_rx_drv[port].pending.push_back(class_frame(port, from, 2, $urandom_range(1518, 60)));
      if (n % 5 == 0) send(port, class_frame(port, from, 7, $urandom_range(300, 60)));
    end
    for (int n = 0; n < 40; n++) begin
      repeat ($urandom_range(1500, 200)) @(posedge clk);
      merge[pmac_port(n % pmac_count())].set_active(!merge[pmac_port(n % pmac_count())].active, cycle);
    end
  join

  // frames from the 1 Gb/s ports take some 200,000 cycles to come in
  watchdog_cycles = cycle + 600000;
  finish_preempt_test(watchdog_cycles);
endtask

// Status change with frames committed and in progress. Stream S of class 2
// goes preemptable, then express, then preemptable again, while long frames
// of it are queued, and its order is checked on the wire.
task automatic test_preempt_status_change();
  /*verilator no_inline_task*/
  int port = pmac_port(0), from = other_port(port, 1), other = other_port(port, 2);
  bring_up();
  learn_stations(1);
  set_preempt(port, 8'h04);
  merge_on(port);
  for (int round = 0; round < 6; round++) begin
    for (int n = 0; n < 12; n++) begin
      send(from, class_frame(from, port, 2, 1518 - 40 * n));
      if (n % 2 == 0) send(other, class_frame(other, port, 6, 200));
    end
    repeat (600 + 200 * round) @(posedge clk);
    set_preempt(port, round % 2 ? 8'h04 : 8'h00);
  end
  finish_preempt_test();
  $display("class 2 on port %0d: %0d frames on the eMAC and %0d on the pMAC interface", port,
           merge[port].class_frames[2][0], merge[port].class_frames[2][1]);
  check(merge[port].class_frames[2][0] > 0 && merge[port].class_frames[2][1] > 0,
        "class 2 never changed interface");
endtask

// An errored pMAC frame multicast to every port that ends after its cells
// were allocated, between good frames on both interfaces
task automatic test_preempt_error_multicast();
  /*verilator no_inline_task*/
  int port = pmac_port(0);
  bring_up();
  learn_stations(1);
  for (int index = 0; index < pmac_count(); index++) begin
    set_preempt(pmac_port(index), 8'h0f);
    merge_on(pmac_port(index));
  end
  for (int n = 0; n < 8; n++) begin
    gg_frame frame = class_frame(port, 0, n % 4, 1500);
    frame.data[0] = 8'hff;
    for (int i = 1; i < 6; i++) frame.data[i] = 8'hff;
    frame.tuser = n % 2 == 0;
    frame.pause_at = 700;
    frame.pause_cycles = 50;
    pmac_rx_drv[port].pending.push_back(frame);
    send(port, class_frame(port, other_port(port, 1), 7, 128));
  end
  finish_preempt_test();
endtask

// Multicast to express and preemptable classes on one port, from both sides
task automatic test_preempt_multicast();
  /*verilator no_inline_task*/
  bring_up();
  learn_stations(1);
  for (int index = 0; index < pmac_count(); index++) begin
    set_preempt(pmac_port(index), 8'h55);
    merge_on(pmac_port(index));
  end
  for (int n = 0; n < 48; n++) begin
    int from = other_port(pmac_port(0), 1 + n % 5);
    send(from, tagged_broadcast(from, n % 8, 64 + 31 * n));
  end
  finish_preempt_test();
endtask

function automatic gg_frame tagged_broadcast(int from, int tclass, int len);
  int tag;
  return tagged_frame(from, 48'hff_ff_ff_ff_ff_ff, len, 1, tclass, tag);
endfunction

// Reset in mid-frame on both interfaces of a port, then an access on each
// new interface in the first cycle after reset: a pMAC frame offered, the
// active input raised and the pMAC transmit tready high. No pMAC output may
// rise before init_done, and the pMAC frame must then go through.
task automatic test_preempt_reset();
  /*verilator no_inline_task*/
  int port = pmac_port(0), from = other_port(port, 1);
  bring_up();
  learn_stations(1);
  set_preempt(port, 8'h0f);
  merge_on(port);
  for (int n = 0; n < 6; n++) begin
    send(from, class_frame(from, port, n % 8, 1500));
    pmac_rx_drv[port].pending.push_back(class_frame(port, from, 1, 1500));
    send(port, class_frame(port, from, 7, 1500));
  end
  while (merge[port].frames_sent[1] == 0 || pmac_rx_drv[port].idle()) @(posedge clk);
  repeat (20) @(posedge clk);
  merge[port].set_active(1'b0, cycle);

  reset_ready_cycle = 64'h7fff_ffff_ffff_ffff;
  reset_seen = 1'b0;
  reset_watch_on = 1'b1;
  apply_reset();
  reset_ready_cycle = init_cycle();
  while (cycle < reset_release_cycle + TIME_ZERO_DELAY - 1) @(posedge clk);
  pmac_rx_drv[port].pending.push_back(class_frame(port, from, 1, 200));
  merge[port].set_active(1'b1, cycle);
  wait_init();
  check(reset_watch_cycles > longint'(gg_init_cycles(NUM_CELLS)),
        $sformatf("outputs watched for only %0d cycles of reset and initialization", reset_watch_cycles));
  reset_watch_on = 1'b0;
  while (pmac_rx_first_accept[port] < 0 && cycle < init_cycle() + 2000) @(posedge clk);
  $display("pMAC frame offered in cycle 0 taken in cycle %0d, init_done in cycle %0d",
           pmac_rx_first_accept[port] - reset_release_cycle - TIME_ZERO_DELAY, gg_init_cycles(NUM_CELLS));
  check(pmac_rx_first_accept[port] >= init_cycle(),
        $sformatf("pMAC frame taken in cycle %0d, before init_done",
                  pmac_rx_first_accept[port] - reset_release_cycle - TIME_ZERO_DELAY));
  check(pmac_rx_first_accept[port] >= 0, "the pMAC frame offered in cycle 0 was never taken");
  default_config();
  learn_stations(1);
  set_preempt(port, 8'h0f);
  merge_on(port);
  for (int n = 0; n < 6; n++) begin
    send(from, class_frame(from, port, n % 8, 300));
    pmac_rx_drv[port].pending.push_back(class_frame(port, from, n % 4, 300));
  end
  finish_preempt_test();
  check(merge[port].frames_sent[1] > 0, "no pMAC frame sent after the reset");
endtask

// The random suite with preemption traffic on every preemption port
task automatic test_preempt_random();
  /*verilator no_inline_task*/
  int frames = 150;
  void'($value$plusargs("frames=%d", frames));
  bring_up();
  for (int p = 0; p < NUM_PORTS; p++) begin
    tx_mon[p].backpressure = 30;
    set_tolerant(p, 1);
  end
  tolerate_nobuf = 1'b1;
  learn_stations();
  for (int index = 0; index < pmac_count(); index++) begin
    set_preempt(pmac_port(index), $urandom_range(255), $urandom_range(3));
    merge_on(pmac_port(index), $urandom_range(1), merge[pmac_port(index)].add_frag_size);
    pmac_rx_drv[pmac_port(index)].fragment_gap_max = 50;
  end
  random_traffic(frames, 1518, -2, 40);
  for (int n = 0; n < frames / 3 && pmac_count() > 0; n++) begin
    int port = pmac_port(n % pmac_count()), to = $urandom_range(NUM_PORTS - 2);
    if (to >= port) to++;
    pmac_rx_drv[port].pending.push_back(frame_to(port, mac_of(to), $urandom_range(1518, 60), 1, $urandom_range(7)));
  end
  finish_preempt_test();
endtask

// Credit-based shaper on a preemptable class that express frames cut and
// the hold stops. Class 2 runs at 2.5 Gb/s on a 10 Gb/s port and is closed
// while the hold is up. The credit is rebuilt from the pMAC first beats by
// the preemption section's reading: sending from the cycle after the first
// beat for the uncut frame time, waiting otherwise, since the class always
// has a head. Every frame must start with credit above the lead's worth of
// idle slope, and the class must keep its idle slope, which it can only do
// if it earns credit while it is cut and held.
task automatic test_preempt_cbs();
  /*verilator no_inline_task*/
  int port = pmac_port(0), from_class = other_port(port, 1), from_express = other_port(port, 2);
  int frames = 100, hi_credit = 16000, lo_credit = -20000;
  real idle_per_cycle = 2.5 * 3.125, send_per_cycle = (2.5 - 10.0) * 3.125;
  real credit, worst, tolerance, gbps, bits, span;
  longint base, starts[$], ends[$], gate_drops, drop_octets;
  int lengths[$], cut = 0, after_hold = 0, express_frames = 0;
  void'($value$plusargs("frames=%d", frames));
  bring_up();
  learn_stations(1);
  set_preempt(port, 8'h04);
  merge_on(port);
  merge[port].keep_frames = 1'b1;
  merge[port].hold_advance_ns = 300.0;

  // A class 2 frame whose first beat the merge holds behind express frames
  // past its latest start is dropped at the gate, which the model does not
  // predict. The model then takes a missing copy as a gate drop, and the
  // port's TX_GATE_DROP counter is compared with it.
  set_tolerant(port, 1'b1, TOLERATE_GATE);
  regs.table_write(TBL_CBS, port * 8 + 2, cbs_entry(512_000, -1_536_000, hi_credit, lo_credit));

  // hold 2.5 us of every 10 us, class 2 closed meanwhile
  base = longint'(ptp_ns(cycle)) / 1000 * 1000 + 20000;
  preempt_program(port, base, 10000, '{8'hff, 8'h80, 8'hff}, '{7000, 2500, 500},
                  '{OP_SET_GATES_ENTRY, OP_HOLD_ENTRY, OP_RELEASE_ENTRY});
  while (ptp_ns(cycle) < real'(base)) @(posedge clk);
  for (int n = 0; n < frames; n++) begin
    send(from_class, class_frame(from_class, port, 2, 600 + (n * 397) % 900));
    if (n % 2 == 0) begin
      send(from_express, class_frame(from_express, port, 7, 64 + (n * 71) % 300));
      express_frames++;
    end
  end
  watchdog_cycles = cycle + 200000 + frames * 3000;
  drain(50000 + frames * 2000);
  regs.snapshot();
  regs.port_counter(port, CNT_TX_GATE_DROP, gate_drops, drop_octets);
  $display("port %0d: %0d frames dropped at the gate", port, gate_drops);

  foreach (merge[port].sent_frames[k]) begin
    gg_merge_frame frame = merge[port].sent_frames[k];
    if (frame.channel != 1) continue;
    check(merge[port].frame_class[k] == 2, $sformatf("class %0d frame on the pMAC interface",
                                                      merge[port].frame_class[k]));
    starts.push_back(frame.first_cycle);
    lengths.push_back(frame.data.size());
    if (frame.fragments > 0) cut++;
  end
  // Every late drop needs an express frame that starts after the dropped
  // copy's commit, so the express count is the hard ceiling. We allow one
  // drop for every ten express frames to catch drift well below it.
  check(starts.size() + gate_drops == frames && gate_drops <= express_frames / 10,
        $sformatf("%0d of %0d class 2 frames sent, %0d dropped at the gate behind %0d express frames", starts.size(),
                  frames, gate_drops, express_frames));
  if (starts.size() < 2) begin
    finish_preempt_test();
    return;
  end
  starts.sort();

  // Credit per cycle from the first start. The first frame may start with
  // the credit of its wait after the dequeue. The tolerance is the lead,
  // the credit held while gg_qm hides the head, and one cycle of rounding.
  credit = 60 * idle_per_cycle;
  worst = credit;
  tolerance = -(24.0 + 23.0) * idle_per_cycle + send_per_cycle;
  foreach (starts[n]) ends.push_back(starts[n] + longint'($ceil(wire_cycles(port, lengths[n]))));
  for (int n = 1; n < starts.size(); n++) begin
    for (longint at = starts[n-1] + 1; at <= starts[n]; at++) begin
      bit sending = 1'b0;
      for (int k = n - 1; k >= 0 && k >= n - 3; k--) if (at > starts[k] && at <= ends[k]) sending = 1'b1;
      credit += sending ? send_per_cycle : idle_per_cycle;
      if (credit < lo_credit) credit = lo_credit;
      if (credit > hi_credit) credit = hi_credit;
    end
    if (credit < worst) worst = credit;
    check(credit >= tolerance, $sformatf("class 2 frame %0d of %0d bytes starts in cycle %0d with credit %0.1f bits",
                                         n, lengths[n], starts[n], credit));
    if ((longint'(ptp_ns(starts[n])) - base) % 10000 < 300) after_hold++;
  end

  // rate from the first to the last start
  bits = 0;
  for (int n = 0; n < starts.size() - 1; n++) bits += ((lengths[n] < 60 ? 60 : lengths[n]) + 24) * 8.0;
  span = (starts[starts.size()-1] - starts[0]) * 3.125;
  gbps = bits / span;
  $display("class 2: %0d frames at %0.4f Gb/s against an idle slope of 2.5 Gb/s, lowest credit at a start %0.1f bits (limit %0.1f), %0d frames cut, %0d starts within 300 ns of a release",
           starts.size(), gbps, worst, tolerance, cut, after_hold);
  check(gbps >= 0.97 * 2.5 && gbps <= 1.02 * 2.5, $sformatf("class 2 rate %0.4f Gb/s", gbps));
  check(cut > 0, "no class 2 frame was cut by an express frame");
  check(after_hold > 0 && hold_rises[port] > 3, "no class 2 frame started right after a release");
  finish_preempt_test();
endtask

// FRER with preemption. The two copies of a compound stream come in on the
// eMAC interface of one preemption port and the pMAC interface of another,
// ending in one cycle, in consecutive cycles or a little apart. The stream
// is recovered and leaves on the pMAC interfaces of two preemption ports,
// with its tags on one of them.
task automatic test_preempt_frer();
  /*verilator no_inline_task*/
  int numbers_a[$], numbers_b[$];
  int frames = 200;
  longint da = mac_of(300);
  bit ends_b[longint];
  int same = 0, next = 0, ports[4];
  int steps, skew = 0, aimed = 0, on_aim = 0;
  int planned = 0, aim = 0, end_a = -1, end_b = -1;
  void'($value$plusargs("frames=%d", frames));
  frer_bring_up();
  ports = '{frer_path_a, frer_path_b, frer_out_a, frer_out_b};
  foreach (ports[k]) begin
    int port = ports[k];
    check(is_pmac_port(port), $sformatf("port %0d of the compound stream is not a preemption port", port));
    set_preempt(port, 8'h04);
    merge_on(port);
  end
  frer_recov(5, frer_recov_entry(1'b0, 8));
  frer_stream(9, da, 1, 2, (1 << frer_out_a) | (1 << frer_out_b), 5, -1, 1 << frer_out_a);
  path_numbers(16'hffff - frames / 2, frames, 8, 4, 10, 2, numbers_a);
  path_numbers(16'hffff - frames / 2, frames, 8, 4, 10, 2, numbers_b);

  // Path B goes on the pMAC interface. In half of the steps the two last
  // beats are aimed at one cycle or one cycle apart. The copies differ in
  // length, so the shorter one is held back by the difference of the drivers'
  // pacing. The skew seen on the last aimed pair corrects the next one.
  steps = numbers_a.size() > numbers_b.size() ? numbers_a.size() : numbers_b.size();
  for (int n = 0; n < steps; n++) begin
    int spread = $urandom_range(5);
    gg_frame frame_a = null, frame_b = null;
    while (!rx_drv[frer_path_a].idle() || !pmac_rx_drv[frer_path_b].idle()) @(posedge clk);

    // the drivers restart their pacing only after the interframe gap
    repeat (8) @(posedge clk);

    // skew of the last aimed pair
    if (end_a >= 0) begin
      int seen;
      while (rx_end_cycles[frer_path_a].size() <= end_a || pmac_rx_end_cycles[frer_path_b].size() <= end_b)
        @(posedge clk);
      seen = int'(rx_end_cycles[frer_path_a][end_a] - pmac_rx_end_cycles[frer_path_b][end_b]);
      skew = seen - planned;
      if (seen == aim) on_aim++;
      end_a = -1;
    end

    if (n < numbers_a.size()) frame_a = numbered_frame(da, 1, 2, numbers_a[n], 600, 1);
    if (n < numbers_b.size()) frame_b = numbered_frame(da, 1, 2, numbers_b[n], 600, 1);
    if (frame_a != null && frame_b != null && spread < 3) begin
      int hold;
      aim = spread - 1;
      planned = aim - skew;
      hold = planned - rx_drv[frer_path_a].last_beat_cycles(frame_a.len()) +
             pmac_rx_drv[frer_path_b].last_beat_cycles(frame_b.len());
      if (hold > 0) frame_a.gap = hold;
      else frame_b.gap = -hold;
      end_a = rx_end_cycles[frer_path_a].size();
      end_b = pmac_rx_end_cycles[frer_path_b].size();
      aimed++;
    end else if (frame_b != null) begin
      frame_b.gap = $urandom_range(40);
    end

    // Both go in between clock edges, so that the two drivers take them at
    // the same edge whatever order the simulator runs its processes in.
    @(negedge clk);
    if (frame_a != null) send(frer_path_a, frame_a);
    if (frame_b != null) pmac_rx_drv[frer_path_b].pending.push_back(frame_b);
  end
  drain();
  if (end_a >= 0 && rx_end_cycles[frer_path_a][end_a] - pmac_rx_end_cycles[frer_path_b][end_b] == aim) on_aim++;

  foreach (pmac_rx_end_cycles[frer_path_b][i]) ends_b[pmac_rx_end_cycles[frer_path_b][i]] = 1'b1;
  foreach (rx_end_cycles[frer_path_a][i]) begin
    longint at = rx_end_cycles[frer_path_a][i];
    if (ends_b.exists(at)) same++;
    if (ends_b.exists(at + 1) || ends_b.exists(at - 1)) next++;
  end
  $display("%0d of %0d aimed pairs ended as aimed, last skew %0d cycles", on_aim, aimed, skew);
  $display("%0d eMAC copies end in the cycle of a pMAC copy, %0d a cycle apart", same, next);
  check(same > 0 && next > 0, "the eMAC and pMAC copies never ended in one cycle and in consecutive cycles");
  check_frer_counters();
  $display("%0d duplicates and %0d rogue frames eliminated", model_drops_all(DROP_FRER_DUP),
           model_drops_all(DROP_FRER_ROGUE));
  check(model_drops_all(DROP_FRER_DUP) > frames / 4, "too few duplicates for the test");
  check(merge[frer_out_a].frames_sent[1] > frames / 2 && merge[frer_out_b].frames_sent[1] > frames / 2,
        "the recovered stream did not leave on the pMAC interfaces");
  preempt_report();
  check_preempt_counters();
endtask

// A preemptable frame judged while an express frame is on the wire. Class 0
// is preemptable and closes 6 us into every 10 us cycle. In each cycle a
// 1,500-byte express frame goes on the wire a little earlier before the close,
// and an 800-byte class 0 frame arrives while it is sent. The class 0 frame
// is judged from the port's wire end, so it goes before the close only when
// it fits behind the express frame, and waits for the next window otherwise.
// The fit counts the stored length with 4 bytes for a tag at the time per
// byte rounded up to 8 fraction bits (205/256 ns at 10 Gb/s).
task automatic test_preempt_express_on_wire();
  /*verilator no_inline_task*/
  int port = pmac_port(0), from_express = other_port(port, 1), from_class = other_port(port, 2);
  int rounds = 31, same_window = 0, next_window = 0;
  longint base, cycle_ns = 10000, close_ns = 6000;
  gg_merge_frame express[$], preemptable[$];
  void'($value$plusargs("rounds=%d", rounds));
  bring_up();
  learn_stations(1);
  set_preempt(port, 8'h01);
  merge_on(port);
  merge[port].keep_frames = 1'b1;
  base = longint'(ptp_ns(cycle)) / 1000 * 1000 + 20000;
  preempt_program(port, base, cycle_ns, '{8'hff, 8'hfe}, '{close_ns, cycle_ns - close_ns}, '{0, 0});

  // the express frame takes about 1.34 us from its send to the wire
  for (int round = 0; round < rounds; round++) begin
    longint lead_ns = 1400 + 40 * round, send_at = base + (round + 1) * cycle_ns + close_ns - lead_ns - 1340;
    while (ptp_ns(cycle) < real'(send_at)) @(posedge clk);
    send(from_express, class_frame(from_express, port, 7, 1504));
    repeat (256) @(posedge clk);
    send(from_class, class_frame(from_class, port, 0, 804));
  end
  watchdog_cycles = cycle + 100000;
  drain(watchdog_cycles);

  foreach (merge[port].sent_frames[k])
    if (merge[port].frame_class[k] == 7) express.push_back(merge[port].sent_frames[k]);
    else if (merge[port].frame_class[k] == 0) preemptable.push_back(merge[port].sent_frames[k]);
  check(express.size() == rounds && preemptable.size() == rounds,
        $sformatf("%0d express and %0d class 0 frames sent in %0d rounds", express.size(), preemptable.size(), rounds));
  for (int round = 0; round < rounds && round < express.size() && round < preemptable.size(); round++) begin
    real close_at = real'(base + (round + 1) * cycle_ns + close_ns);
    real express_end = merge[port].ns_of(express[round].first_cycle) + (1500 + 24) * 0.8;
    real needed = (804 + 4 + 24) * 205.0 / 256.0;
    real margin = close_at - express_end - needed;
    real start = preemptable[round].segment_start[0];
    bit went_first = start < close_at;
    if (went_first) same_window++;
    else next_window++;
    $display("round %2d: express frame ends %0.1f ns before the close, class 0 frame %0s the close (margin %0.1f ns)",
             round, close_at - express_end, went_first ? "before" : "after", margin);
    if (margin > 20.0)
      check(went_first, $sformatf("round %0d: the class 0 frame fits behind the express frame but waited", round));
    if (margin < -5.0)
      check(!went_first, $sformatf("round %0d: the class 0 frame started before the close without fitting", round));
  end
  $display("class 0 went before the close in %0d rounds and waited in %0d", same_window, next_window);
  check(same_window > 0 && next_window > 0, "the class 0 frames did not fall on both sides of the fit");
  finish_preempt_test();
endtask

// Express frames that start as a pMAC frame's estimated end passes, under a
// gate list with hold and release. Classes 0 to 3 are preemptable and the
// express classes never close. Each list cycle is 11 us:
//
//   entry 0  SetGateStates        6 us  all classes
//   entry 1  Set-And-Hold-MAC     2 us  classes 4 to 7
//   entry 2  Set-And-Release-MAC  1 us  all classes
//   entry 3  SetGateStates        2 us  all classes
//
// First come pairs from one 10 Gb/s port, each a 600-byte preemptable frame
// and then an express frame one byte longer than in the pair before. The
// express first beat walks through the pMAC frame's estimated end in quarter
// cycles, so some express frames start just as the port's wire end steps
// back from that end to the express end. Random frames of all classes from
// every other network port follow. The merge's FIFOs hold both MACs to the
// line. Express frames that keep a committed pMAC frame past its latest start
// may have it dropped at the gate, so the port tolerates gate drops and every
// missing copy must be counted in TX_GATE_DROP.
task automatic test_preempt_wire_gap();
  /*verilator no_inline_task*/
  int port = pmac_port(1), pair_from = other_port(port, 1), sources = NUM_PORTS - 2;
  int pairs = 40, pair_len = 600, frames = 70;
  int express_sent = 0, preemptable_sent = 0, express = 0, preemptable = 0, cut = 0, cut_by_express = 0;
  int near_end = 0, hold_falls = 0;
  longint base, cycle_ns = 11000, octets;
  longint tx_before, drops_before, tx_frames, pmac_frames, gate_drops, hold_count;
  real express_starts[$];
  bit watching = 1'b1;
  void'($value$plusargs("pairs=%d", pairs));
  void'($value$plusargs("frames=%d", frames));
  bring_up();
  learn_stations(1);
  check(port_gbps(port) == 10 && port_gbps(pair_from) == 10,
        $sformatf("ports %0d and %0d must both run at 10 Gb/s", port, pair_from));
  set_preempt(port, 8'h0f);
  merge_on(port);
  merge[port].keep_frames = 1'b1;
  merge[port].hold_advance_ns = 300.0;
  set_tolerant(port, 1'b1, TOLERATE_GATE);
  base = longint'(ptp_ns(cycle)) / 1000 * 1000 + 20000;
  preempt_program(port, base, cycle_ns, '{8'hff, 8'hf0, 8'hff, 8'hff}, '{6000, 2000, 1000, 2000},
                  '{OP_SET_GATES_ENTRY, OP_HOLD_ENTRY, OP_RELEASE_ENTRY, OP_SET_GATES_ENTRY});

  // falls of the hold request
  fork
    begin
      bit held = 1'b0;
      while (watching) begin
        @(posedge clk);
        if (held && mm_hold_req[port] !== 1'b1) hold_falls++;
        held = mm_hold_req[port] === 1'b1;
      end
    end
  join_none

  while (ptp_ns(cycle) < real'(base)) @(posedge clk);
  regs.snapshot();
  regs.port_counter(port, CNT_TX, tx_before, octets);
  regs.port_counter(port, CNT_TX_GATE_DROP, drops_before, octets);

  // two pairs in the open part of each list cycle, clear of the hold
  for (int pair = 0; pair < pairs; pair++) begin
    longint send_at = base + (pair / 2) * cycle_ns + (pair % 2 ? 3000 : 500);
    while (ptp_ns(cycle) < real'(send_at)) @(posedge clk);
    send(pair_from, class_frame(pair_from, port, pair % 4, pair_len));
    send(pair_from, class_frame(pair_from, port, 4 + pair % 4, pair_len - pairs / 2 + pair));
    preemptable_sent++;
    express_sent++;
  end
  while (ptp_ns(cycle) < real'(base + (pairs + 1) / 2 * cycle_ns)) @(posedge clk);

  for (int n = 0; n < frames; n++) begin
    int from = other_port(port, 1 + $urandom_range(sources - 1)), tclass = $urandom_range(7);
    send(from, class_frame(from, port, tclass, $urandom_range(1259, 60)));
    if (tclass >= 4) express_sent++;
    else preemptable_sent++;
  end
  watchdog_cycles = cycle + 300000;
  finish_preempt_test(watchdog_cycles);
  watching = 1'b0;

  // frames on each interface
  foreach (merge[port].sent_frames[k]) begin
    gg_merge_frame frame = merge[port].sent_frames[k];
    if (frame.channel == 0) begin
      express++;
      express_starts.push_back(merge[port].ns_of(frame.first_cycle));
    end else begin
      preemptable++;
      if (frame.fragments > 0) cut++;
    end
  end

  // a pMAC frame with an express frame on the wire in one of its gaps was
  // preempted, and an express first beat within three cycles of the
  // estimated end of the pMAC frame before it met that end
  foreach (merge[port].sent_frames[k]) begin
    gg_merge_frame frame = merge[port].sent_frames[k];
    real first_ns = merge[port].ns_of(frame.first_cycle);
    real end_ns = first_ns + real'((frame.data.size() < 60 ? 60 : frame.data.size()) + 24) * merge[port].byte_ns();
    bit found = 1'b0;
    if (frame.channel != 1) continue;
    for (int piece = 0; piece + 1 < frame.segment_start.size(); piece++)
      foreach (merge[port].sent_frames[e])
        if (merge[port].sent_frames[e].channel == 0 &&
            merge[port].sent_frames[e].segment_start[0] >= frame.segment_end[piece] &&
            merge[port].sent_frames[e].segment_start[0] < frame.segment_start[piece+1])
          found = 1'b1;
    if (found) cut_by_express++;
    foreach (express_starts[e])
      if (express_starts[e] > first_ns && express_starts[e] >= end_ns - 9.375 && express_starts[e] <= end_ns + 9.375)
        near_end++;
  end

  regs.snapshot();
  regs.port_counter(port, CNT_TX, tx_frames, octets);
  regs.port_counter(port, CNT_TX_GATE_DROP, gate_drops, octets);
  regs.preempt_counter(port, CNT_PMAC_TX, pmac_frames, octets);
  regs.preempt_counter(port, CNT_HOLD, hold_count, octets);
  tx_frames -= tx_before;
  gate_drops -= drops_before;
  $display("port %0d: %0d express and %0d preemptable frames sent, TX %0d, PMAC_TX %0d, TX_GATE_DROP %0d", port,
           express_sent, preemptable_sent, tx_frames, pmac_frames, gate_drops);
  $display("port %0d: %0d pMAC frames cut, %0d by an express frame, %0d express first beats at a pMAC frame's end",
           port, cut, cut_by_express, near_end);
  $display("port %0d: hold rose %0d times and fell %0d times", port, hold_count, hold_falls);

  // Express classes never close, so only preemptable copies may be dropped.
  // We allow one drop for every ten express frames, as in the shaper test.
  check(express == express_sent && tx_frames - pmac_frames == express_sent,
        $sformatf("port %0d: %0d of %0d express frames on the wire, %0d counted", port, express, express_sent,
                  tx_frames - pmac_frames));
  check(preemptable == pmac_frames && pmac_frames + gate_drops == preemptable_sent && gate_drops <= express / 10,
        $sformatf("port %0d: %0d pMAC frames on the wire, %0d counted and %0d dropped at the gate of %0d", port,
                  preemptable, pmac_frames, gate_drops, preemptable_sent));
  check(express >= (pairs + frames) / 4 && preemptable >= (pairs + frames) / 4,
        $sformatf("port %0d: %0d express and %0d pMAC frames", port, express, preemptable));
  check(cut_by_express >= 2, $sformatf("port %0d: only %0d pMAC frames preempted by an express frame", port,
                                       cut_by_express));
  check(near_end >= 4, $sformatf("port %0d: only %0d express first beats at the end of a pMAC frame", port,
                                 near_end));
  check(hold_count >= 2 && hold_falls >= 2, $sformatf("port %0d: the hold rose %0d times and fell %0d times", port,
                                                       hold_count, hold_falls));
  check(merge[port].gate_checked >= pairs + frames, $sformatf("only %0d segments checked against the gate list",
                                                              merge[port].gate_checked));
endtask

function automatic bit is_preempt_test(string name);
  return name.substr(0, 7) == "preempt_";
endfunction

task automatic run_preempt_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "preempt_basic": test_preempt_basic();
    "preempt_latency": test_preempt_latency();
    "preempt_line_rate": test_preempt_line_rate();
    "preempt_gated_drift": test_preempt_gated_drift();
    "preempt_hold_release": hold_release(1'b1);
    "preempt_hold_inactive": hold_release(1'b0);
    "preempt_rx_limit": test_preempt_rx_limit();
    "preempt_rx_limit_long": test_preempt_rx_limit_long();
    "preempt_toggle": test_preempt_toggle();
    "preempt_status_change": test_preempt_status_change();
    "preempt_error_multicast": test_preempt_error_multicast();
    "preempt_multicast": test_preempt_multicast();
    "preempt_reset": test_preempt_reset();
    "preempt_cbs": test_preempt_cbs();
    "preempt_frer": test_preempt_frer();
    "preempt_express_on_wire": test_preempt_express_on_wire();
    "preempt_random": test_preempt_random();
    "preempt_wire_gap": test_preempt_wire_gap();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
