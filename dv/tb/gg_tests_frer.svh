// Frame replication and elimination tests of tb_top

localparam int IRQ_FRER_LATENT = 7;
localparam int CNT_RX_FRER_DROP = 15;
localparam logic [31:0] CNT_SEL_FRER = 32'h4000_0000;
localparam int FRER_COUNTERS = 8;
localparam int FRER_RESETS = 6;
localparam int FRER_LATENT_RESETS = 7;
localparam int DROP_FRER_FIRST = 12;
localparam int DROP_FRER_LAST = 14;

// Entries
function automatic bit [255:0] frer_stream_entry(int recov_func, int gen_func, int encode_mask);
  bit [255:0] data = '0;
  if (recov_func >= 0) begin
    data[9:0] = recov_func[9:0];
    data[15] = 1'b1;
  end
  if (gen_func >= 0) begin
    data[25:16] = gen_func[9:0];
    data[31] = 1'b1;
  end
  data[47:32] = encode_mask[15:0];
  return data;
endfunction

function automatic bit [255:0] frer_gen_entry(int seq);
  bit [255:0] data = '0;
  data[15:0] = seq[15:0];
  return data;
endfunction

// Latent error detection runs when paths is above zero, and a negative
// shaped queue leaves the map's choice
function automatic bit [255:0] frer_recov_entry(bit match_alg, int history_len, int reset_timeout = 0,
                                                bit take_no_seq = 0, int sq = -1, int paths = 0,
                                                int threshold = 0, int test_period = 0, int reset_period = 0);
  bit [255:0] data = '0;
  data[0] = match_alg;
  data[1] = take_no_seq;
  data[2] = paths > 0;
  data[3] = sq >= 0;
  data[7:4] = sq[3:0];
  data[13:8] = history_len[5:0];
  data[31:16] = reset_timeout[15:0];
  data[39:32] = paths[7:0];
  data[95:64] = threshold;
  data[111:96] = test_period[15:0];
  data[127:112] = reset_period[15:0];
  return data;
endfunction

function automatic bit [255:0] no_learn_stream_entry(longint da, int vid, int pcp, int handle);
  bit [255:0] data = stream_entry(da, vid, pcp, handle);
  data[75] = 1'b1;
  return data;
endfunction

// A frame with an R-TAG behind the SA or the VLAN tag. A negative number
// leaves the tag out. Both copies of one number are equal byte for byte.
function automatic gg_frame rtag_frame(longint da, longint sa, int vid, int pcp, int len, int seq, int tag,
                                       int reserved = 0);
  gg_frame frame = new();
  for (int i = 5; i >= 0; i--) frame.data.push_back(byte'(da >> (8 * i)));
  for (int i = 5; i >= 0; i--) frame.data.push_back(byte'(sa >> (8 * i)));
  if (vid >= 0) begin
    frame.data.push_back(8'h81);
    frame.data.push_back(8'h00);
    frame.data.push_back(byte'((pcp << 5) | (vid >> 8)));
    frame.data.push_back(byte'(vid));
  end
  if (seq >= 0) begin
    frame.data.push_back(8'hf1);
    frame.data.push_back(8'hc1);
    frame.data.push_back(byte'(reserved >> 8));
    frame.data.push_back(byte'(reserved));
    frame.data.push_back(byte'(seq >> 8));
    frame.data.push_back(byte'(seq));
  end
  frame.data.push_back(8'h88);
  frame.data.push_back(8'hb5);
  for (int i = 3; i >= 0 && frame.data.size() < len; i--) frame.data.push_back(byte'(tag >> (8 * i)));
  while (frame.data.size() < len) frame.data.push_back(byte'(tag + frame.data.size()));
  while (frame.data.size() > len) void'(frame.data.pop_back());
  frame.tdest = 0;
  return frame;
endfunction

// Setup
int frer_path_a;
int frer_path_b;
int frer_out_a;
int frer_out_b;
longint frer_talker;
int frer_funcs[$];

task automatic frer_ports();
  /*verilator no_inline_task*/
  frer_path_a = NUM_PORTS >= 6 ? NUM_PORTS - 5 : 0;
  frer_path_b = NUM_PORTS >= 6 ? NUM_PORTS - 4 : 1;
  frer_out_a = NUM_PORTS >= 6 ? NUM_PORTS - 3 : 2;
  frer_out_b = NUM_PORTS - 2 + (NUM_PORTS >= 6 ? 0 : 1);
  frer_talker = mac_of(200);
  frer_funcs.delete();
endtask

task automatic frer_bring_up();
  /*verilator no_inline_task*/
  bring_up();
  frer_ports();
endtask

task automatic static_fdb(longint mac, int vid, int mask);
  /*verilator no_inline_task*/
  int set = gg_model_fdb_set(mac, vid);
  regs.table_write(TBL_FDB, set * 4 + 3, fdb_entry(mac, vid, mask, 1'b1));
endtask

// A stream to a static destination set, identified in the ternary table
task automatic frer_stream(int handle, longint da, int vid, int pcp, int dst_mask, int recov_func, int gen_func,
                           int encode_mask, bit no_learn = 1);
  /*verilator no_inline_task*/
  static_fdb(da, vid < 0 ? 1 : vid, dst_mask);
  regs.table_write(TBL_FRER_STREAM, handle, frer_stream_entry(recov_func, gen_func, encode_mask));
  regs.table_write(TBL_STREAM_TCAM, handle % 32,
                   no_learn ? no_learn_stream_entry(da, vid < 0 ? 1 : vid, pcp, handle) :
                              stream_entry(da, vid < 0 ? 1 : vid, pcp, handle));
endtask

task automatic frer_recov(int func, bit [255:0] entry);
  /*verilator no_inline_task*/
  regs.table_write(TBL_FRER_RECOV, func, entry);
  frer_funcs.push_back(func);
endtask

// Numbers one path delivers: lost, doubled, swapped with the next one, and
// now and then a number far off
function automatic void path_numbers(int first, int count, int loss, int dup, int reorder, int rogue,
                                     output int numbers[$]);
  numbers.delete();
  for (int n = 0; n < count; n++) begin
    int seq = (first + n) & 16'hffff;
    if ($urandom_range(99) < loss) continue;
    if ($urandom_range(999) < rogue * 10) numbers.push_back((seq + 1000 + $urandom_range(20000)) & 16'hffff);
    numbers.push_back(seq);
    if ($urandom_range(99) < dup) numbers.push_back(seq);
  end
  for (int n = 0; n + 1 < numbers.size(); n++)
    if ($urandom_range(99) < reorder) begin
      int swap = numbers[n];
      numbers[n] = numbers[n+1];
      numbers[n+1] = swap;
      n++;
    end
endfunction

function automatic int frer_len(int seq, int max_len);
  return 64 + (seq * 37) % (max_len - 63);
endfunction

// A frame of a number, the same on every path
function automatic gg_frame numbered_frame(longint da, int vid, int pcp, int seq, int max_len, int run);
  return rtag_frame(da, frer_talker, vid, pcp, frer_len(seq, max_len), seq, (run << 16) | seq);
endfunction

// Copies of the two paths go in together, so their last beats fall in one
// cycle, in consecutive cycles or a little apart
task automatic send_paths(int numbers_a[$], int numbers_b[$], longint da, int vid, int pcp, int max_len,
                          int run);
  /*verilator no_inline_task*/
  int steps = numbers_a.size() > numbers_b.size() ? numbers_a.size() : numbers_b.size();
  for (int n = 0; n < steps; n++) begin
    int spread = $urandom_range(5);
    while (!rx_drv[frer_path_a].idle() || !rx_drv[frer_path_b].idle()) @(posedge clk);
    if (n < numbers_a.size()) begin
      gg_frame frame = numbered_frame(da, vid, pcp, numbers_a[n], max_len, run);
      send(frer_path_a, frame);
    end
    if (n < numbers_b.size()) begin
      gg_frame frame = numbered_frame(da, vid, pcp, numbers_b[n], max_len, run);
      frame.gap = spread < 2 ? spread : $urandom_range(40);
      send(frer_path_b, frame);
    end
  end
endtask

// Cover points: copies of the two paths ending in one cycle and in
// consecutive cycles
task automatic check_adjacent_ends(string what);
  /*verilator no_inline_task*/
  bit ends_b[longint];
  longint ends_a[$] = rx_end_cycles[frer_path_a], path_b[$] = rx_end_cycles[frer_path_b];
  int same = 0, next = 0;
  foreach (path_b[i]) ends_b[path_b[i]] = 1'b1;
  foreach (ends_a[i]) begin
    if (ends_b.exists(ends_a[i])) same++;
    if (ends_b.exists(ends_a[i] + 1) || ends_b.exists(ends_a[i] - 1)) next++;
  end
  $display("%s: %0d copies end in the cycle of the other path's copy, %0d a cycle apart", what, same, next);
  check_tagged(same > 0 && next > 0, "adjacent_ends",
               $sformatf("%s: the two paths never ended in one cycle and in consecutive cycles", what));
endtask

// Checks against the model
task automatic frer_counters(int func, output longint values[FRER_COUNTERS]);
  /*verilator no_inline_task*/
  logic [31:0] low, high;
  regs.write(REG_CNT_SEL, CNT_SEL_FRER | 32'(func));
  for (int counter = 0; counter < FRER_COUNTERS; counter++) begin
    regs.read(REG_CNT_DATA0 + 16'(8 * counter), low);
    regs.read(REG_CNT_DATA0 + 16'(8 * counter + 4), high);
    values[counter] = {high, low};
  end
endtask

// Recovery state and configuration as READ returns them, where the model
// knows them exactly
task automatic check_frer_entry(int table_id, int index);
  /*verilator no_inline_task*/
  bit [255:0] seen, expected, care = '0;
  int exact;
  regs.table_read(table_id, index, seen);
  void'(gg_model_frer_settle(cycle));
  exact = gg_model_frer_read(table_id, index, expected);
  care[127:0] = '1;
  if (table_id == TBL_FRER_RECOV) begin
    if (exact[0]) begin
      care[144:128] = '1;
      care[191:160] = '1;
    end
    if (exact[1]) care[223:192] = '1;
    if (exact[2]) care[255:224] = '1;
    if (exact[3]) care[145] = 1'b1;
  end
  check((seen & care) == (expected & care),
        $sformatf("table %0d entry %0d reads %064h, model %064h (compared bits %064h)", table_id, index, seen,
                  expected, care));
endtask

// The sweep's timer resets are compared only once they have surely run
task automatic frer_settle();
  /*verilator no_inline_task*/
  int waited = 0;
  while (gg_model_frer_settle(cycle) > 0 && waited < 400) begin
    repeat (1000) @(posedge clk);
    waited++;
  end
endtask

task automatic check_frer_counters();
  /*verilator no_inline_task*/
  longint values[FRER_COUNTERS], frames, octets;
  frer_settle();
  foreach (frer_funcs[i]) check_frer_entry(TBL_FRER_RECOV, frer_funcs[i]);
  void'(gg_model_frer_settle(cycle));
  regs.snapshot();
  foreach (frer_funcs[i]) begin
    int func = frer_funcs[i];
    bit repeated = 0;
    for (int j = 0; j < i; j++) if (frer_funcs[j] == func) repeated = 1;
    if (repeated) continue;
    frer_counters(func, values);
    for (int counter = 0; counter < FRER_COUNTERS; counter++) begin
      if (counter == FRER_RESETS && gg_model_frer_resets_unsure(func)) continue;
      if (counter == FRER_LATENT_RESETS && gg_model_frer_latent_pending(func)) continue;
      check(values[counter] == gg_model_frer_counter(func, counter),
            $sformatf("recovery function %0d: counter %0d reads %0d, model %0d", func, counter, values[counter],
                      gg_model_frer_counter(func, counter)));
    end
    $display("recovery function %0d: passed %0d, discarded %0d, out of order %0d, rogue %0d, lost %0d, tagless %0d, resets %0d, latent resets %0d",
             func, values[0], values[1], values[2], values[3], values[4], values[5], values[6], values[7]);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint model_frames = 0, model_octets = 0;
    for (int code = DROP_FRER_FIRST; code <= DROP_FRER_LAST; code++) begin
      model_frames += gg_model_drops(p, code);
      model_octets += gg_model_drop_octets(p, code);
    end
    regs.port_counter(p, CNT_RX_FRER_DROP, frames, octets);
    check(frames == model_frames && octets == model_octets,
          $sformatf("port %0d: RX_FRER_DROP reads %0d frames, %0d octets, model %0d, %0d", p, frames, octets,
                    model_frames, model_octets));
  end
endtask

task automatic frer_finish();
  /*verilator no_inline_task*/
  drain();
  check_frer_counters();
endtask

// Frames the model dropped with one code, over every port
function automatic longint model_drops_all(int code);
  longint total = 0;
  for (int p = 0; p < NUM_PORTS; p++) total += gg_model_drops(p, code);
  return total;
endfunction

// A compound stream over two ports, recovered and sent on with its tags
// on one egress port and without them on the other, across the wrap of the
// sequence number
task automatic test_frer_compound(bit match_alg);
  /*verilator no_inline_task*/
  int numbers_a[$], numbers_b[$];
  int frames = 300, history_len = 8;
  longint da = mac_of(300);
  void'($value$plusargs("frames=%d", frames));
  frer_bring_up();
  frer_recov(5, frer_recov_entry(match_alg, history_len));
  frer_stream(9, da, 1, 2, (1 << frer_out_a) | (1 << frer_out_b), 5, -1, 1 << frer_out_a);
  path_numbers(16'hffff - frames / 2, frames, 8, 4, 10, match_alg ? 0 : 2, numbers_a);
  path_numbers(16'hffff - frames / 2, frames, 8, 4, 10, match_alg ? 0 : 2, numbers_b);
  send_paths(numbers_a, numbers_b, da, 1, 2, 600, 1);

  // a second burst after four numbers lost on both paths
  drain();
  path_numbers((16'hffff - frames / 2 + frames + 4) & 16'hffff, 60, 5, 5, 20, 0, numbers_a);
  path_numbers((16'hffff - frames / 2 + frames + 4) & 16'hffff, 60, 5, 5, 20, 0, numbers_b);
  send_paths(numbers_a, numbers_b, da, 1, 2, 300, 2);
  check_adjacent_ends(match_alg ? "match" : "vector");
  frer_finish();
  $display("%0d duplicates and %0d rogue frames eliminated", model_drops_all(DROP_FRER_DUP),
           model_drops_all(DROP_FRER_ROGUE));
  check(model_drops_all(DROP_FRER_DUP) > frames / 4, "too few duplicates for the test");
endtask

// Generation at the talker, split to two encoding ports and one plain
// port, with VLAN insert, strip and rewrite on the same copies
task automatic test_frer_generation();
  /*verilator no_inline_task*/
  int out_c = 1;
  int pcp_of[8] = '{0, 1, 2, 3, 4, 5, 7, 6};
  int dst_mask, vid = 5;
  longint da = mac_of(301);
  frer_bring_up();
  dst_mask = (1 << frer_out_a) | (1 << frer_out_b) | (1 << out_c);

  // VLAN 5 is sent tagged on out_a and out_c, untagged on out_b, and out_a
  // remaps priority 6 to 7
  regs.table_write(TBL_VLAN, vid, vlan_entry(all_ports_mask, 1 << frer_out_b));
  regs.table_write(TBL_PORT_IN, frer_path_a, port_in_entry(vid, 6, 1'b1, 1'b1));
  config_port_out(frer_out_a, class_identity, pcp_of);
  regs.table_write(TBL_FRER_GEN, 3, frer_gen_entry(16'hfff0));
  frer_stream(12, da, vid, 6, dst_mask, -1, 3, (1 << frer_out_a) | (1 << frer_out_b));

  // untagged, VLAN-tagged, and with a stale R-TAG that generation renumbers
  for (int n = 0; n < 60; n++) begin
    int kind = n % 4;
    int with_vlan = kind == 1 || kind == 3;
    gg_frame frame = rtag_frame(da, frer_talker, with_vlan ? vid : -1, 6, 64 + 23 * n, kind >= 2 ? 1000 + n : -1,
                                next_tag++, kind == 3 ? 16'h1234 : 0);
    frame.gap = $urandom_range(30);
    send(frer_path_a, frame);
  end
  drain();

  // a generation reset in mid-stream
  fork
    for (int n = 0; n < 20; n++) begin
      gg_frame frame = rtag_frame(da, frer_talker, -1, 6, 100, -1, next_tag++);
      frame.gap = 20;
      send(frer_path_a, frame);
    end
    begin
      repeat (200) @(posedge clk);
      regs.table_write(TBL_FRER_GEN, 3, frer_gen_entry(16'h7ffe));
    end
  join
  drain();
  check_frer_entry(TBL_FRER_GEN, 3);
  check_frer_entry(TBL_FRER_STREAM, 12);
  frer_finish();
endtask

// A relay: recovery, then fresh numbers from generation, tags rewritten
task automatic test_frer_relay();
  /*verilator no_inline_task*/
  int numbers_a[$], numbers_b[$];
  longint da = mac_of(302);
  frer_bring_up();
  frer_recov(7, frer_recov_entry(1'b0, 16, 0, 1'b0));
  regs.table_write(TBL_FRER_GEN, 7, frer_gen_entry(16'hfffa));
  frer_stream(3, da, 1, 4, (1 << frer_out_a) | (1 << frer_out_b), 7, 7, (1 << frer_out_a) | (1 << frer_out_b));
  path_numbers(40000, 150, 10, 5, 15, 1, numbers_a);
  path_numbers(40000, 150, 10, 5, 15, 1, numbers_b);
  send_paths(numbers_a, numbers_b, da, 1, 4, 400, 3);
  drain();
  check_frer_entry(TBL_FRER_GEN, 7);
  frer_finish();
endtask

// Local time runs fast in the timer and latent tests, so that milliseconds
// pass in a few thousand cycles. The increment stays within the
// configuration bounds at the build's instance count.
function automatic int fast_time_incr();
  longint incr = ((64'd1 << 35) / (8 * NUM_INST) << 8) * 3 / 4;
  if (incr > 64'hffff_ff00) incr = 64'hffff_ff00;
  return int'(incr);
endfunction

function automatic longint ms_cycles();
  longint incr = regs.time_incr;
  if (incr < 0) incr += 64'h1_0000_0000;
  return (longint'(1_000_000) << 24) / incr + 1;
endfunction

function automatic longint ms_now();
  return gg_model_time_at(cycle) / (longint'(1_000_000) << 16);
endfunction

task automatic wait_ms_offset(longint target_ms, real fraction);
  /*verilator no_inline_task*/
  longint target = (target_ms << 16) * 1_000_000 + longint'(fraction * 1_000_000.0 * 65536.0);
  longint target_cycle = gg_model_cycle_of_time(target);
  if (target_cycle > cycle) repeat (target_cycle - cycle) @(posedge clk);
endtask

function automatic longint ms_cycle(longint ms);
  return gg_model_cycle_of_time((ms << 16) * 1_000_000);
endfunction

// The reset timer fires while a frame of the function is in the
// pipeline, from frames and from the sweep, and a function rewritten while
// its frames are in flight
task automatic test_frer_timer();
  /*verilator no_inline_task*/
  int timeout = 2, seq = 10;
  longint da = mac_of(303), start_ms;
  frer_bring_up();
  regs.set_time_incr(fast_time_incr());
  $display("local time at %0d cycles per millisecond", ms_cycles());
  frer_recov(2, frer_recov_entry(1'b0, 4, timeout));
  frer_stream(6, da, 1, 1, 1 << frer_out_a, 2, -1, 1 << frer_out_a);

  // a pass, then a number far ahead on both paths at once, whose last beats
  // fall a few cycles before or after the tick that the timer runs out at.
  // Before it the frame is rogue; at or after it the function resets and
  // the first copy passes. Around the tick two later the sweep may reset
  // the function while the frames are in flight.
  for (int round = 0; round < 8; round++) begin
    bit [255:0] state;
    longint deadline_cycle;
    send(frer_path_a, numbered_frame(da, 1, 1, seq, 200, 4));
    drain(20000);
    void'(gg_model_frer_read(TBL_FRER_RECOV, 2, state));
    start_ms = longint'(state[223:192]);
    deadline_cycle = ms_cycle(start_ms + timeout + (round >= 4 ? 2 : 0));
    while (cycle < deadline_cycle - 14 + (round % 4) * 6) @(posedge clk);
    send(frer_path_a, numbered_frame(da, 1, 1, seq + 20, 64, 4));
    send(frer_path_b, numbered_frame(da, 1, 1, seq + 20, 64, 4));
    seq += 40;
    drain(20000);
  end

  // the sweep resets an idle function
  send(frer_path_a, numbered_frame(da, 1, 1, seq, 100, 4));
  drain(20000);
  wait_ms_offset(ms_now() + timeout + 4, 0.0);
  check_frer_counters();
  check(gg_model_frer_counter(2, FRER_RESETS) >= 6, "too few timer resets in the model");

  // rewrites of the function with frames of it in flight
  for (int round = 0; round < 8; round++) begin
    fork
      for (int n = 0; n < 12; n++) begin
        gg_frame frame = numbered_frame(da, 1, 1, seq + n / 2, 64 + 8 * (n % 3), 4);
        frame.gap = $urandom_range(3);
        send(n % 2 ? frer_path_b : frer_path_a, frame);
      end
      begin
        repeat (20 + 17 * round) @(posedge clk);
        regs.table_write(TBL_FRER_RECOV, 2, frer_recov_entry(round % 2, 2 + round, timeout));
      end
    join
    seq += 30;
    drain(20000);
  end
  frer_finish();
endtask

// An errored copy ahead of the good one must not eliminate it
task automatic test_frer_errored();
  /*verilator no_inline_task*/
  longint da = mac_of(304);
  frer_bring_up();
  frer_recov(1, frer_recov_entry(1'b0, 32));
  frer_stream(2, da, 1, 3, 1 << frer_out_a, 1, -1, 1 << frer_out_a);
  for (int n = 0; n < 40; n++) begin
    gg_frame bad = numbered_frame(da, 1, 3, 500 + n, 300, 5);
    gg_frame good = numbered_frame(da, 1, 3, 500 + n, 300, 5);
    bad.tuser = 1'b1;
    while (!rx_drv[frer_path_a].idle() || !rx_drv[frer_path_b].idle()) @(posedge clk);

    // the errored copy ends first or in the same cycle on the lower port
    if (n % 2) begin
      good.gap = n % 3;
      send(frer_path_a, bad);
      send(frer_path_b, good);
    end else begin
      good.gap = 1 + n % 3;
      send(frer_path_b, bad);
      send(frer_path_a, good);
    end
  end
  frer_finish();
  check(model_drops_all(DROP_FRER_DUP) == 0, "the model eliminated a good copy");
endtask

// Latent error detection: both paths up, then one path cut. The flag,
// the sticky status bit and the interrupt follow the model within the
// bound of one sweep period after each test.
task automatic latent_phase(longint da, int frames, bit cut, int run);
  /*verilator no_inline_task*/
  for (int n = 0; n < frames; n++) begin
    int seq = run * frames + n;
    while (!rx_drv[frer_path_a].idle() || !rx_drv[frer_path_b].idle()) @(posedge clk);
    send(frer_path_a, numbered_frame(da, 1, 5, seq, 128, run));
    if (!cut) send(frer_path_b, numbered_frame(da, 1, 5, seq, 128, run));
    repeat ($urandom_range(ms_cycles() / 8)) @(posedge clk);
  end
endtask

// Latent tests that found an error before the last clear of FRER_LATENT
longint latent_found_cleared;

task automatic check_latent(int func, string when);
  /*verilator no_inline_task*/
  logic [31:0] status;
  int maybe;
  longint found;
  check_frer_entry(TBL_FRER_RECOV, func);
  found = gg_model_frer_latent_irqs(maybe) - latent_found_cleared;
  regs.read(REG_IRQ_STATUS, status);
  $display("%s: latent error flag %0d in the model, %0d tests found one, IRQ_STATUS %08h", when,
           gg_model_frer_latent_error(func), found, status);
  if (found > 0) check(status[IRQ_FRER_LATENT], $sformatf("%s: FRER_LATENT not set", when));
  else if (!maybe) check(!status[IRQ_FRER_LATENT], $sformatf("%s: FRER_LATENT set", when));
  if (found > 0 && status[IRQ_FRER_LATENT]) begin
    repeat (2) @(posedge clk);
    check(irq === 1'b1, $sformatf("%s: interrupt low with FRER_LATENT enabled and set", when));
  end
endtask

// A reset timeout of one second: a number far ahead is rogue just before
// the timeout ends and passes, after a reset, just after it
task automatic timer_one_second();
  /*verilator no_inline_task*/
  longint da = mac_of(316), pass_ms;
  bit [255:0] state;
  frer_recov(5, frer_recov_entry(1'b0, 8, 1000));
  frer_stream(9, da, 1, 6, 1 << frer_out_a, 5, -1, 1 << frer_out_a);
  send(frer_path_a, numbered_frame(da, 1, 6, 100, 200, 20));
  drain(20000);
  void'(gg_model_frer_read(TBL_FRER_RECOV, 5, state));
  pass_ms = longint'(state[223:192]);
  for (int step = 0; step < 2; step++) begin
    wait_ms_offset(pass_ms + 999 + step, 0.5);
    send(frer_path_a, numbered_frame(da, 1, 6, 200 + 100 * step, 200, 20));
    send(frer_path_b, numbered_frame(da, 1, 6, 200 + 100 * step, 200, 20));
    drain(20000);
  end
  check(gg_model_frer_counter(5, FRER_RESETS) == 1 && gg_model_frer_counter(5, 3) == 2,
        "the model does not reset the function after one second");
endtask

// At the standard's periods the whole run up to the first test (2 s) is
// simulated, so both paths deliver for a while and one is then cut before
// that test. The latent reset at 30 s is out of reach.
task automatic test_frer_latent(bit standard_periods);
  /*verilator no_inline_task*/
  longint da = mac_of(305), commit_ms;
  int test_period = standard_periods ? 2000 : 4, reset_period = standard_periods ? 30000 : 7;
  int frames = 30, maybe;
  frer_bring_up();
  regs.set_time_incr(fast_time_incr());
  $display("local time at %0d cycles per millisecond", ms_cycles());
  regs.write(REG_IRQ_ENABLE, 1 << IRQ_FRER_LATENT);
  latent_found_cleared = 0;
  commit_ms = ms_now();
  frer_recov(4, frer_recov_entry(1'b0, 16, 0, 1'b0, -1, 2, 3, test_period, reset_period));
  frer_stream(8, da, 1, 5, 1 << frer_out_a, 4, -1, 1 << frer_out_a);

  // both paths deliver: no error at a test
  latent_phase(da, frames, 1'b0, 1);
  if (!standard_periods) begin
    wait_ms_offset(ms_now() + test_period + 1, 0.5);
    check_latent(4, "both paths up");
  end

  // one path cut
  latent_phase(da, frames, 1'b1, 2);
  drain(20000);
  if (standard_periods) timer_one_second();
  wait_ms_offset(standard_periods ? commit_ms + test_period + 1 : ms_now() + test_period + 1, 0.5);
  check_latent(4, "one path cut");
  check(gg_model_frer_latent_irqs(maybe) > 0, "no test found the cut path in the model");
  latent_found_cleared = gg_model_frer_latent_irqs(maybe);
  regs.write(REG_IRQ_STATUS, 1 << IRQ_FRER_LATENT);

  // the path back, past the latent reset
  if (!standard_periods) begin
    latent_phase(da, frames, 1'b0, 3);
    wait_ms_offset(ms_now() + reset_period + test_period + 2, 0.5);
    check_latent(4, "path restored");
  end
  frer_finish();
endtask

// Latent error in both signs. A balanced compound stream runs throughout.
// Then one stream loses a path, so its difference grows, and another gets a
// third copy of every number from a loop on a third port, so its difference
// falls. Each unbalanced function runs while FRER_LATENT is clear, so the
// status bit and the interrupt belong to it.
task automatic latent_numbers(longint da_balanced, longint da_other, int other_ports[$], int first, int count);
  /*verilator no_inline_task*/
  for (int n = 0; n < count; n++) begin
    while (!rx_drv[frer_path_a].idle() || !rx_drv[frer_path_b].idle()) @(posedge clk);
    foreach (other_ports[i]) while (!rx_drv[other_ports[i]].idle()) @(posedge clk);
    send(frer_path_a, numbered_frame(da_balanced, 1, 4, first + n, 128, 21));
    send(frer_path_b, numbered_frame(da_balanced, 1, 4, first + n, 128, 21));
    foreach (other_ports[i]) send(other_ports[i], numbered_frame(da_other, 1, 4, first + n, 128, 22));
    repeat ($urandom_range(ms_cycles() / 8)) @(posedge clk);
  end
endtask

// The model must know the flag, and the read-back and FRER_LATENT follow it
task automatic check_latent_sign(int func, bit expected, string when);
  /*verilator no_inline_task*/
  bit [255:0] entry;
  logic [31:0] status;
  int exact;
  check_frer_entry(TBL_FRER_RECOV, func);
  exact = gg_model_frer_read(TBL_FRER_RECOV, func, entry);
  $display("%s: function %0d latent difference %0d, flag %0d in the model", when, func, $signed(entry[255:224]),
           gg_model_frer_latent_error(func));
  check(exact[3] && exact[2], $sformatf("%s: the model does not know the latent state of function %0d", when, func));
  check(entry[145] == expected, $sformatf("%s: the model's latent error flag of function %0d is %0d", when, func,
                                          entry[145]));
  if (expected) begin
    regs.read(REG_IRQ_STATUS, status);
    check(status[IRQ_FRER_LATENT], $sformatf("%s: FRER_LATENT not set", when));
    repeat (2) @(posedge clk);
    check(irq === 1'b1, $sformatf("%s: interrupt low with FRER_LATENT enabled and set", when));
  end
endtask

task automatic check_latent_quiet(string when);
  /*verilator no_inline_task*/
  logic [31:0] status;
  regs.read(REG_IRQ_STATUS, status);
  check(!status[IRQ_FRER_LATENT], $sformatf("%s: FRER_LATENT set", when));
  check(irq === 1'b0, $sformatf("%s: interrupt high", when));
endtask

task automatic test_frer_latent_signs();
  /*verilator no_inline_task*/
  longint da_balanced = mac_of(320), da_cut = mac_of(321), da_loop = mac_of(322);
  int loop_port, test_period = 4, frames = 20, f_balanced = 6, f_cut = 7, f_loop = 8;
  int none[$], cut[$], loop[$];
  frer_bring_up();
  loop_port = NUM_PORTS >= 6 ? 0 : frer_out_b;
  cut = '{frer_path_a};
  loop = '{frer_path_a, frer_path_b, loop_port};
  regs.set_time_incr(fast_time_incr());
  $display("local time at %0d cycles per millisecond, third copies from port %0d", ms_cycles(), loop_port);
  regs.write(REG_IRQ_ENABLE, 1 << IRQ_FRER_LATENT);

  // two paths, threshold 3, no latent reset within the run
  frer_recov(f_balanced, frer_recov_entry(1'b0, 16, 0, 1'b0, -1, 2, 3, test_period, 60000));
  frer_recov(f_cut, frer_recov_entry(1'b0, 16, 0, 1'b0, -1, 2, 3, test_period, 60000));
  frer_recov(f_loop, frer_recov_entry(1'b0, 16, 0, 1'b0, -1, 2, 3, test_period, 60000));
  frer_stream(12, da_balanced, 1, 4, 1 << frer_out_a, f_balanced, -1, 1 << frer_out_a);
  frer_stream(13, da_cut, 1, 4, 1 << frer_out_a, f_cut, -1, 1 << frer_out_a);
  frer_stream(14, da_loop, 1, 4, 1 << frer_out_a, f_loop, -1, 1 << frer_out_a);

  // balanced alone
  latent_numbers(da_balanced, da_cut, none, 100, frames);
  wait_ms_offset(ms_now() + test_period + 1, 0.5);
  check_latent_sign(f_balanced, 1'b0, "balanced");
  check_latent_quiet("balanced");

  // one path cut: the difference grows to +frames
  latent_numbers(da_balanced, da_cut, cut, 100 + frames, frames);
  wait_ms_offset(ms_now() + test_period + 1, 0.5);
  check_latent_sign(f_cut, 1'b1, "path cut");
  check_latent_sign(f_balanced, 1'b0, "balanced beside the cut path");

  // The function is rewritten without detection before FRER_LATENT is
  // cleared, so its next test cannot set the bit again.
  regs.table_write(TBL_FRER_RECOV, f_cut, frer_recov_entry(1'b0, 16));
  repeat (100) @(posedge clk);
  regs.write(REG_IRQ_STATUS, 1 << IRQ_FRER_LATENT);
  wait_ms_offset(ms_now() + test_period + 1, 0.5);
  check_latent_quiet("after the cut path");

  // a third copy of every number: the difference falls to -frames
  latent_numbers(da_balanced, da_loop, loop, 100 + 2 * frames, frames);
  wait_ms_offset(ms_now() + test_period + 1, 0.5);
  check_latent_sign(f_loop, 1'b1, "third copy");
  check_latent_sign(f_balanced, 1'b0, "balanced beside the third copy");

  frer_finish();
  check(gg_model_frer_counter(f_loop, 0) == frames && gg_model_frer_counter(f_loop, 1) == 2 * frames &&
            gg_model_frer_counter(f_cut, 0) == frames && gg_model_frer_counter(f_cut, 1) == 0 &&
            gg_model_frer_counter(f_balanced, 0) == 3 * frames &&
            gg_model_frer_counter(f_balanced, 1) == 3 * frames,
        "the model's passed and discarded counts differ from the copies sent");
endtask

// A compound stream over two ports and a plain stream on one of
// them, shaped to one egress port. The compound stream's passed frames use a
// shaped queue of their own, and E never falls in any shaped queue.
task automatic test_frer_shaped_queue();
  /*verilator no_inline_task*/
  int numbers_a[$], numbers_b[$];
  longint da_compound = mac_of(306), da_plain = mac_of(307);
  int to;
  frer_bring_up();
  to = frer_out_a;
  learn_stations();
  shaped_queue_map();
  for (int p = 0; p < NUM_PORTS; p++) regs.table_write(TBL_SQ_MAP, p * 8 + shaped_pcp, sq_map_entry(p % 15));

  // compound stream: instance 20 in group 20 alone, shaped queue 15
  regs.table_write(TBL_ATS_GROUP, 20, ats_group_entry(64'd2_000_000 * NS));
  regs.table_write(TBL_ATS_INST, 20, ats_inst_entry(int'(NS), 4000, 20));
  regs.table_write(TBL_FILTER, 10, filter_entry(20));
  frer_recov(10, frer_recov_entry(1'b0, 8, 0, 1'b0, 15));
  frer_stream(10, da_compound, 1, shaped_pcp, 1 << to, 10, -1, 1 << to);

  // plain stream from path a: instance 21 in group 21
  regs.table_write(TBL_ATS_GROUP, 21, ats_group_entry(64'd2_000_000 * NS));
  regs.table_write(TBL_ATS_INST, 21, ats_inst_entry(int'(NS), 4000, 21));
  regs.table_write(TBL_FILTER, 11, filter_entry(21));
  regs.table_write(TBL_STREAM_TCAM, 11, stream_entry(da_plain, 1, shaped_pcp, 11));
  static_fdb(da_plain, 1, 1 << to);

  fork
    begin
      path_numbers(7, 150, 5, 5, 10, 0, numbers_a);
      path_numbers(7, 150, 5, 5, 10, 0, numbers_b);
      send_paths(numbers_a, numbers_b, da_compound, 1, shaped_pcp, 500, 6);
    end
    for (int n = 0; n < 100; n++) begin
      gg_frame frame = frame_to(frer_path_b, da_plain, $urandom_range(1000, 64), 1, shaped_pcp);
      frame.gap = $urandom_range(200);
      send(frer_path_b, frame);
    end
  join
  drain();
  check(scoreboard.outstanding() == 0,
        $sformatf("%0d copies still held 150,000 cycles after the last frame in", scoreboard.outstanding()));
  if (scoreboard.outstanding() > 0) begin
    gg_model_report_outstanding(to);
    for (int queue = 6 * 16; queue < 7 * 16; queue++) begin
      longint serial, elig;
      int in_port;
      gg_model_tx_head(to, queue, serial, elig, in_port);
      if (serial >= 0)
        $display("port %0d shaped queue %0d: head serial %0d from port %0d, E %0d ns after now", to, queue % 16,
                 serial, in_port, (elig - gg_model_time_at(cycle)) / NS);
    end
  end
  $display("%0d copies passed by recovery and shaped", u_dut.u_ats_mon.shaped);
  check(gg_model_elig_disorder() == 0,
        $sformatf("%0d copies queued behind a later E in their shaped queue", gg_model_elig_disorder()));
  if (EN_TAS && NUM_PORTS >= 6) check_cell_capacity("after the compound stream");
  frer_finish();
endtask

// A talker babbling at twice its contract on both paths is held
// to the contract by the meter behind recovery, and a conforming burst over
// both paths passes whole
task automatic test_frer_meter();
  /*verilator no_inline_task*/
  longint da = mac_of(308);
  longint rate_400m = 4 * 3355443;
  longint red_before;
  frer_bring_up();
  regs.table_write(TBL_METER, 12, meter_entry(rate_400m, 4000, 0, 0, 1'b0, 1'b0));
  regs.table_write(TBL_FILTER, 12, filter_entry(-1, 0, 1'b0, 12));
  frer_recov(12, frer_recov_entry(1'b0, 16));
  frer_stream(12, da, 1, 3, 1 << frer_out_a, 12, -1, 1 << frer_out_a);

  // 1,000-byte frames every 10 us: 800 Mb/s against a 400 Mb/s contract
  for (int n = 0; n < 60; n++) begin
    gg_frame frame = rtag_frame(da, frer_talker, 1, 3, 1000, n, 7 << 16 | n);
    while (!rx_drv[frer_path_a].idle() || !rx_drv[frer_path_b].idle()) @(posedge clk);
    send(frer_path_a, frame);
    send(frer_path_b, frame);
    repeat (3200 - 270) @(posedge clk);
  end
  drain();
  red_before = model_drops_all(DROP_RED);
  $display("babbling talker: %0d of 60 numbers dropped red", red_before);
  check(red_before >= 20 && red_before <= 40, "the model does not hold the talker near its contract");

  // a conforming burst of the bucket's size, after it has filled
  repeat (40000) @(posedge clk);
  for (int n = 0; n < 4; n++) begin
    gg_frame frame = rtag_frame(da, frer_talker, 1, 3, 1000, 100 + n, 7 << 16 | (100 + n));
    send(frer_path_a, frame);
    send(frer_path_b, frame);
  end
  drain();
  check(model_drops_all(DROP_RED) == red_before, "the model drops part of a conforming burst");
  frer_finish();
endtask

// A tagless frame passed by take-no-sequence leaves an encoding
// port without an R-TAG, next to numbered frames that get one
task automatic test_frer_tagless();
  /*verilator no_inline_task*/
  longint da = mac_of(309), da_strict = mac_of(310);
  int runt_lens[6] = '{15, 18, 19, 20, 22, 23};
  frer_bring_up();
  frer_recov(3, frer_recov_entry(1'b0, 4, 0, 1'b1));
  frer_recov(4, frer_recov_entry(1'b1, 4, 0, 1'b0));
  frer_stream(4, da, 1, 0, (1 << frer_out_a) | (1 << frer_out_b), 3, -1, (1 << frer_out_a) | (1 << frer_out_b));
  frer_stream(5, da_strict, 1, 0, 1 << frer_out_a, 4, -1, 1 << frer_out_a);
  for (int n = 0; n < 40; n++) begin
    bit tagless = $urandom_range(2) == 0;
    gg_frame frame = rtag_frame(n % 3 == 2 ? da_strict : da, frer_talker, -1, 0, 64 + 9 * n, tagless ? -1 : n,
                                next_tag++);
    frame.gap = $urandom_range(20);
    send(n % 2 ? frer_path_a : frer_path_b, frame);
  end

  // frames too short for their R-TAG and the EtherType behind it are runts
  foreach (runt_lens[i]) begin
    gg_frame frame = rtag_frame(da, frer_talker, i < 3 ? -1 : 1, 0, runt_lens[i], 77, next_tag++);
    frame.gap = 20;
    send(frer_path_a, frame);
  end
  frer_finish();
  check(model_drops_all(DROP_FRER_NOSEQ) > 0, "no tagless frame was dropped in the model");
  check(gg_model_drops(frer_path_a, 3) == 6, "the model did not take the short R-TAG frames as runts");
endtask

// History lengths 0, 1 and 33 are refused, 2 and 32 carry traffic
task automatic test_frer_history();
  /*verilator no_inline_task*/
  int numbers_a[$], numbers_b[$];
  longint da = mac_of(311);
  int lengths[3] = '{0, 1, 33};
  frer_bring_up();
  frer_recov(6, frer_recov_entry(1'b0, 2));
  foreach (lengths[i]) expect_field_refused(TBL_FRER_RECOV, 6, frer_recov_entry(1'b0, 2),
                                            frer_recov_entry(1'b0, lengths[i]),
                                            $sformatf("history length %0d", lengths[i]));
  check_frer_entry(TBL_FRER_RECOV, 6);
  frer_stream(7, da, 1, 7, 1 << frer_out_a, 6, -1, 1 << frer_out_a);
  for (int round = 0; round < 2; round++) begin
    if (round == 1) frer_recov(6, frer_recov_entry(1'b0, 32));
    path_numbers(1000 * round, 120, 10, 5, 25, 3, numbers_a);
    path_numbers(1000 * round, 120, 10, 5, 25, 3, numbers_b);
    send_paths(numbers_a, numbers_b, da, 1, 7, 200, 8 + round);
    drain();
    check_frer_entry(TBL_FRER_RECOV, 6);
  end

  // a stream entry that names a function past the table is refused as well
  expect_field_refused(TBL_FRER_STREAM, 7, frer_stream_entry(6, -1, 1 << frer_out_a),
                       frer_stream_entry(NUM_INST / 2, -1, 0), "recovery function NUM_INST / 2");
  expect_field_refused(TBL_FRER_STREAM, 7, frer_stream_entry(6, -1, 1 << frer_out_a),
                       frer_stream_entry(6, NUM_INST / 2, 0), "generation function NUM_INST / 2");
  frer_finish();
endtask

// The SA of a compound stream is learned from neither path, while a
// stream without the flag moves its SA as usual
task automatic test_frer_no_learn();
  /*verilator no_inline_task*/
  int numbers_a[$], numbers_b[$];
  longint da = mac_of(312), da_learning = mac_of(313);
  longint other_talker = mac_of(201);
  frer_bring_up();
  frer_recov(8, frer_recov_entry(1'b1, 2));
  frer_stream(13, da, 1, 1, 1 << frer_out_a, 8, -1, 0);
  frer_stream(14, da_learning, 1, 2, 1 << frer_out_a, -1, -1, 0, 1'b0);
  path_numbers(0, 20, 0, 0, 0, 0, numbers_a);
  path_numbers(0, 20, 0, 0, 0, 0, numbers_b);
  send_paths(numbers_a, numbers_b, da, 1, 1, 100, 10);
  for (int n = 0; n < 6; n++) send(n % 2 ? frer_path_a : frer_path_b,
                                   rtag_frame(da_learning, other_talker, 1, 2, 80, -1, next_tag++));
  drain();

  // frames to both talkers: the first floods, the second goes to the last port it came from
  for (int n = 0; n < 4; n++) begin
    send(0, frame_to(0, frer_talker, 90));
    send(0, frame_to(0, other_talker, 90));
  end
  frer_finish();
endtask

// A gate close and a credit-based shaper on a port where the longest
// frame grows by a VLAN tag and an R-TAG. The gate monitor checks that no
// frame overruns the close.
task automatic test_frer_gate_insert();
  /*verilator no_inline_task*/
  int gates[2] = '{8'h08, 8'hf7};
  longint intervals[2] = '{14_000, 6_000};
  longint da = mac_of(314), base_ns;
  int to = TAS_PORT, vid = 6, tag;
  frer_bring_up();
  if (!EN_TAS || !EN_CBS) begin
    fail("the gate test needs the time-aware gate and the credit-based shaper");
    return;
  end
  learn_stations(1);
  capture_on = 1'b1;
  drain_quiet = 20000;
  regs.table_write(TBL_VLAN, vid, vlan_entry(all_ports_mask, 0));
  regs.table_write(TBL_PORT_IN, frer_path_a, port_in_entry(vid, 3, 1'b1, 1'b1));
  regs.table_write(TBL_FRER_GEN, 9, frer_gen_entry(0));
  frer_stream(15, da, vid, 3, 1 << to, -1, 9, 1 << to);
  shape_class(to, 3, 60);
  base_ns = tas_base_after(20_000);
  tas_program(to, base_ns, 20_000, gates, intervals);

  // untagged 1,518-byte frames of class 3 leave with 10 bytes more, and
  // the 14 us window holds one of them (1,552 bytes on the wire at 1 Gb/s)
  for (int n = 0; n < 12; n++) begin
    gg_frame frame = rtag_frame(da, frer_talker, -1, 3, n % 3 ? 1518 : 1400 + 10 * n, -1, next_tag++);
    u_tas_mon.name_class((frame.data[14] << 24) | (frame.data[15] << 16) | (frame.data[16] << 8) | frame.data[17], 3);
    frame.gap = $urandom_range(3000);
    send(frer_path_a, frame);
  end
  // class 7 frames fit its 6 us window
  for (int n = 0; n < 20; n++) begin
    gg_frame frame = tagged_frame(frer_path_b, mac_of(to), 64 + 24 * n, 1, 7, tag);
    u_tas_mon.name_class(tag, 7);
    frame.gap = $urandom_range(2000);
    send(frer_path_b, frame);
  end
  frer_finish();
endtask

// 64-byte line rate with FRER streams on every port, and the idle
// latency through recovery, generation and the tag insert
task automatic test_frer_line_rate();
  /*verilator no_inline_task*/
  int frames = 200;
  void'($value$plusargs("frames=%d", frames));
  frer_bring_up();
  learn_stations();

  // every port's stream recovers and renumbers, with the tag rewritten on its egress port
  for (int p = 0; p < NUM_PORTS; p++) begin
    int to = line_rate_to(p);
    frer_recov(p, frer_recov_entry(p % 2, 32));
    regs.table_write(TBL_FRER_STREAM, 16 + p, frer_stream_entry(p, p, 1 << to));
    regs.table_write(TBL_STREAM_TCAM, p, stream_entry(mac_of(to), 1, 0, 16 + p));
  end
  rate_start();
  for (int n = 0; n < frames; n++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      int to = line_rate_to(p);
      if (port_gbps(p) == 1 && n >= frames / 10) continue;
      send(p, rtag_frame(mac_of(to), mac_of(p), -1, 0, 64, n, next_tag++));
    end
  drain();
  check_rate_backlogs();

  // the frames leave 64 bytes long, tag rewritten in place: 84 bytes of line time each
  begin
    real lowest = 100.0;
    int lowest_port = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int count = tx_mon[p].frame_starts.size();
      real starts_ns[$];
      real share;
      wire_starts(p, 84, starts_ns);
      share = steady_gbps(p, starts_ns, 84) / port_gbps(p);
      if (share < lowest) begin
        lowest = share;
        lowest_port = p;
      end
      $display("port %0d: %0d frames of 64 bytes out at %.4f of line rate", p, count, share);
      check(count > 10, $sformatf("port %0d: %0d frames out", p, count));
      check_line_share(p, share * port_gbps(p));
    end
    $display("lowest egress rate: port %0d at %.4f of line rate", lowest_port, lowest);
  end

  // idle latency of a frame that is recovered, numbered and gets an R-TAG inserted
  scoreboard.min_latency = 64'h7fff_ffff_ffff_ffff;
  scoreboard.max_latency = 0;
  scoreboard.latency_count = 0;
  regs.table_write(TBL_FRER_STREAM, 40, frer_stream_entry(20, 20, 1 << frer_out_a));
  frer_recov(20, frer_recov_entry(1'b0, 32, 0, 1'b1));
  regs.table_write(TBL_STREAM_TCAM, 20, stream_entry(mac_of(frer_out_a), 1, 1, 40));
  for (int n = 0; n < 20; n++) begin
    send(frer_path_a, rtag_frame(mac_of(frer_out_a), mac_of(frer_path_a), 1, 1, 64 + 32 * n, -1, next_tag++));
    drain(4000);
  end
  $display("idle latency with recovery, generation and R-TAG insert: %0d cycles at most (limit 48)",
           scoreboard.max_latency);
  check(scoreboard.latency_count == 20, $sformatf("%0d of 20 latency samples", scoreboard.latency_count));
  check(scoreboard.max_latency <= 48, $sformatf("latency %0d cycles above 48", scoreboard.max_latency));
  frer_finish();
endtask

// Random streams with recovery, generation and encode masks, random
// loss, duplication and reordering, and commits while frames are in flight.
// In a build without FRER the tables read zero and every frame passes as it
// came.
typedef struct {
  longint da;
  int pcp;
  int sources[2];
  int paths;
  int next_seq;
  int handle;
  int recov;
  int gen;
} frer_random_stream_t;

task automatic test_frer_random();
  /*verilator no_inline_task*/
  int frames = 400, streams = 8;
  frer_random_stream_t stream[8];
  void'($value$plusargs("frames=%d", frames));
  frer_bring_up();
  for (int s = 0; s < streams; s++) begin
    int dst_mask = 0, encode_mask;
    stream[s].da = mac_of(400 + s);
    stream[s].pcp = s % 8;
    stream[s].handle = (s * 7 + 3) % NUM_INST;
    stream[s].sources[0] = $urandom_range(NUM_PORTS - 1);
    stream[s].sources[1] = (stream[s].sources[0] + 1 + $urandom_range(NUM_PORTS - 2)) % NUM_PORTS;
    stream[s].paths = $urandom_range(1, 2);
    stream[s].next_seq = $urandom_range(16'hffff);
    stream[s].recov = $urandom_range(3) == 0 ? -1 : s % (NUM_INST / 2);
    stream[s].gen = $urandom_range(2) == 0 ? (s + 5) % (NUM_INST / 2) : -1;
    while (dst_mask == 0)
      for (int p = 0; p < NUM_PORTS; p++)
        if (p != stream[s].sources[0] && p != stream[s].sources[1] && $urandom_range(3) == 0) dst_mask |= 1 << p;
    encode_mask = dst_mask & $urandom_range(16'hffff);
    if (stream[s].recov >= 0)
      frer_recov(stream[s].recov, frer_recov_entry($urandom_range(1), $urandom_range(32, 2), 0, $urandom_range(1)));
    if (stream[s].gen >= 0) regs.table_write(TBL_FRER_GEN, stream[s].gen, frer_gen_entry($urandom_range(16'hffff)));
    frer_stream(stream[s].handle, stream[s].da, 1, stream[s].pcp, dst_mask, stream[s].recov, stream[s].gen,
                encode_mask, $urandom_range(1));
  end

  fork
    for (int n = 0; n < frames; n++) begin
      int s = $urandom_range(streams - 1);
      int seq = stream[s].next_seq;
      if ($urandom_range(19) == 0) seq = (seq - $urandom_range(40)) & 16'hffff;
      else stream[s].next_seq = (stream[s].next_seq + 1 + ($urandom_range(9) == 0 ? $urandom_range(5) : 0)) & 16'hffff;
      for (int path = 0; path < stream[s].paths; path++)
        for (int copy = 0; copy < 2; copy++) begin
          gg_frame frame;
          if (copy == 0 && $urandom_range(9) == 0) continue;
          if (copy == 1 && $urandom_range(19) != 0) continue;
          frame = rtag_frame(stream[s].da, frer_talker + s, $urandom_range(1) ? 1 : -1, stream[s].pcp,
                             frer_len(seq, 400), $urandom_range(15) == 0 ? -1 : seq, (s << 16) | seq);
          frame.gap = $urandom_range(60);
          send(stream[s].sources[path], frame);
        end
      repeat ($urandom_range(30)) @(posedge clk);
    end

    // rewrites of recovery and generation functions and of stream entries
    for (int n = 0; n < 12; n++) begin
      int s = $urandom_range(streams - 1);
      repeat ($urandom_range(2000, 200)) @(posedge clk);
      case ($urandom_range(2))
        0: if (stream[s].recov >= 0)
             frer_recov(stream[s].recov, frer_recov_entry($urandom_range(1), $urandom_range(32, 2), 0, $urandom_range(1)));
        1: if (stream[s].gen >= 0) regs.table_write(TBL_FRER_GEN, stream[s].gen, frer_gen_entry($urandom_range(16'hffff)));
        default: regs.table_write(TBL_FRER_STREAM, stream[s].handle,
                                  frer_stream_entry(stream[s].recov, stream[s].gen, all_ports_mask & $urandom_range(16'hffff)));
      endcase
    end
  join
  drain();
  for (int s = 0; s < streams; s++) begin
    check_frer_entry(TBL_FRER_STREAM, stream[s].handle);
    if (stream[s].gen >= 0) check_frer_entry(TBL_FRER_GEN, stream[s].gen);
  end
  if (!EN_FRER) begin
    check(model_drops_all(DROP_FRER_DUP) + model_drops_all(DROP_FRER_ROGUE) + model_drops_all(DROP_FRER_NOSEQ) == 0,
          "the model eliminated frames in a build without FRER");
    check_frer_entry(TBL_FRER_RECOV, 0);
  end
  frer_finish();
endtask

// A reset of the switch while FRER streams run: after it the tables and
// the recovery state start from zero, and traffic resumes once the tables
// are written again
task automatic test_frer_reset_traffic();
  /*verilator no_inline_task*/
  int numbers_a[$], numbers_b[$];
  longint da = mac_of(315);
  for (int round = 0; round < 2; round++) begin
    frer_bring_up();
    if (round == 1) begin
      check_frer_entry(TBL_FRER_RECOV, 11);
      check_frer_entry(TBL_FRER_STREAM, 11);
      check_frer_entry(TBL_FRER_GEN, 11);
    end
    frer_recov(11, frer_recov_entry(round, 16));
    regs.table_write(TBL_FRER_GEN, 11, frer_gen_entry(16'hfff0));
    frer_stream(11, da, 1, 3, (1 << frer_out_a) | (1 << frer_out_b), 11, 11, 1 << frer_out_b);
    path_numbers(60000, 120, 10, 5, 10, 1, numbers_a);
    path_numbers(60000, 120, 10, 5, 10, 1, numbers_b);
    if (round == 0) begin
      fork
        begin
          fork
            send_paths(numbers_a, numbers_b, da, 1, 3, 300, 11);
          join_none
          repeat (6000) @(posedge clk);
          disable fork;
        end
      join
    end else begin
      send_paths(numbers_a, numbers_b, da, 1, 3, 300, 12);
    end
  end
  frer_finish();
endtask

function automatic bit is_frer_test(string name);
  return name.substr(0, 4) == "frer_";
endfunction

task automatic run_frer_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "frer_vector": test_frer_compound(1'b0);
    "frer_match": test_frer_compound(1'b1);
    "frer_generation": test_frer_generation();
    "frer_relay": test_frer_relay();
    "frer_timer": test_frer_timer();
    "frer_errored": test_frer_errored();
    "frer_latent": test_frer_latent(1'b0);
    "frer_latent_standard": test_frer_latent(1'b1);
    "frer_latent_signs": test_frer_latent_signs();
    "frer_shaped_queue": test_frer_shaped_queue();
    "frer_meter": test_frer_meter();
    "frer_tagless": test_frer_tagless();
    "frer_history": test_frer_history();
    "frer_no_learn": test_frer_no_learn();
    "frer_gate_insert": test_frer_gate_insert();
    "frer_line_rate": test_frer_line_rate();
    "frer_random": test_frer_random();
    "frer_reset_traffic": test_frer_reset_traffic();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
