// Directed top-level tests of the wrap, selection, shaper, gate and counter cases

// Frames seen at the ports
typedef struct {
  longint first_cycle;
  longint last_cycle;
  int len;
  int tag;
  bit has_tag;
  int pcp;
  bit dei;
} seen_frame_t;

bit capture_on;
seen_frame_t rx_seen[16][$];
seen_frame_t tx_seen[16][$];
byte unsigned open_bytes[2][16][24];
int open_len[2][16];
longint open_first[2][16];

function automatic void capture_beat(int side, int port, logic [63:0] data, logic [7:0] keep, logic last);
  int count = 8;
  if (open_len[side][port] == 0) open_first[side][port] = cycle;
  if (last) begin
    count = 0;
    for (int i = 0; i < 8; i++) if (keep[i]) count = i + 1;
  end
  for (int i = 0; i < count; i++)
    if (open_len[side][port] + i < 24) open_bytes[side][port][open_len[side][port]+i] = data[8*i+:8];
  open_len[side][port] += count;
  if (last) begin
    seen_frame_t frame;
    int at;
    frame.first_cycle = open_first[side][port];
    frame.last_cycle = cycle;
    frame.len = open_len[side][port];
    frame.has_tag = open_bytes[side][port][12] == 8'h81 && open_bytes[side][port][13] == 8'h00;
    frame.pcp = frame.has_tag ? open_bytes[side][port][14] >> 5 : 0;
    frame.dei = frame.has_tag ? open_bytes[side][port][14][4] : 1'b0;
    at = frame.has_tag ? 18 : 14;
    frame.tag = 0;
    for (int i = 0; i < 4; i++) frame.tag = (frame.tag << 8) | open_bytes[side][port][at+i];
    if (side == 0) rx_seen[port].push_back(frame);
    else tx_seen[port].push_back(frame);
    open_len[side][port] = 0;
  end
endfunction

always @(posedge clk) begin
  if (!rst_n || in_reset || !capture_on) begin
    for (int p = 0; p < 16; p++) begin
      open_len[0][p] = 0;
      open_len[1][p] = 0;
    end
  end else begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rx_tvalid[p] && rx_tready[p] === 1'b1) capture_beat(0, p, rx_tdata[p], rx_tkeep[p], rx_tlast[p]);
      if (tx_tvalid[p] === 1'b1 && tx_tready[p]) capture_beat(1, p, tx_tdata[p], tx_tkeep[p], tx_tlast[p]);
    end
  end
end

function automatic int find_seen(int side, int port, int tag);
  if (side == 0) begin
    for (int i = 0; i < rx_seen[port].size(); i++) if (rx_seen[port][i].tag == tag) return i;
  end else begin
    for (int i = 0; i < tx_seen[port].size(); i++) if (tx_seen[port][i].tag == tag) return i;
  end
  return -1;
endfunction

// Priority of a received frame, found by its tag
function automatic int rx_pcp(int tag);
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < rx_seen[p].size(); i++) if (rx_seen[p][i].tag == tag) return rx_seen[p][i].pcp;
  return -1;
endfunction

// Tagged frame whose tag is returned
function automatic gg_frame tagged_frame(int from, longint da, int len, int vid, int pcp, output int tag,
                                         input int dei = 0);
  tag = next_tag;
  next_tag++;
  return make_frame(da, mac_of(from), vid, pcp, len, tag, 16'h88b5, dei);
endfunction

// Time on the wire, preamble, FCS and gap included
function automatic real wire_cycles(int port, int sent_len);
  int bytes = (sent_len < 60 ? 60 : sent_len) + 24;
  return bytes * 8.0 / port_gbps(port) / 3.125;
endfunction

// Local time of any cycle since reset, unwrapped, from the increments we wrote
longint incr_start[$];
longint incr_value[$];
longint incr_acc[$];

function automatic longint local_time(longint at_cycle);
  longint start = reset_release_cycle + TIME_ZERO_DELAY, value = TIME_INCR_RESET, acc = 0;
  for (int i = 0; i < incr_start.size(); i++)
    if (incr_start[i] <= at_cycle) begin
      start = incr_start[i];
      value = incr_value[i];
      acc = incr_acc[i];
    end
  if (at_cycle < start) return 0;
  return (acc + (at_cycle - start) * value) >>> (TIME_INCR_FRAC - 16);
endfunction

// The new increment first acts in the sum that ends the cycle after the write
task automatic set_local_incr(int incr);
  /*verilator no_inline_task*/
  longint start, acc;
  regs.set_time_incr(incr);
  start = axil.last_write_cycle + 1;
  if (incr_start.size() > 0) begin
    longint previous = incr_start[$];
    acc = incr_acc[$] + (start - previous) * incr_value[$];
  end else begin
    acc = (start - reset_release_cycle - TIME_ZERO_DELAY) * longint'(TIME_INCR_RESET);
  end
  incr_start.push_back(start);
  incr_value.push_back(longint'(unsigned'(incr)));
  incr_acc.push_back(acc);
endtask

// gPTP time in ns while PTP_INCR keeps its reset value
function automatic real ptp_ns(longint at_cycle);
  return (at_cycle - reset_release_cycle - TIME_ZERO_DELAY) * 3.125;
endfunction

task automatic wait_local_time(longint target);
  /*verilator no_inline_task*/
  while (local_time(cycle) < target) @(posedge clk);
endtask

task automatic wait_ptp(real target_ns);
  /*verilator no_inline_task*/
  while (ptp_ns(cycle) < target_ns) @(posedge clk);
endtask

task automatic wait_rx_frames(int port, int count, int limit = 20000);
  /*verilator no_inline_task*/
  int waited = 0;
  while (rx_seen[port].size() < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(rx_seen[port].size() >= count, $sformatf("port %0d: only %0d of %0d frames received", port,
                                                 rx_seen[port].size(), count));
endtask

// MAC that takes beats no faster than its line, with about two cycles of
// buffer. It steers the monitor's tready through its backpressure setting,
// which acts two edges later, so the beat already allowed is counted ahead.
bit pace_on[16];

task automatic pace_mac(int port, real buffer_cycles = 2.0);
  /*verilator no_inline_task*/
  real wire_free = 0, projected;
  real beat_cycles = 8.0 * 8.0 / port_gbps(port) / 3.125;
  bit allowed = 1'b1;
  while (pace_on[port]) begin
    @(posedge clk);
    if (tx_tvalid[port] === 1'b1 && tx_tready[port]) begin
      int count = 0;
      for (int i = 0; i < 8; i++) if (tx_tkeep[port][i]) count = i + 1;
      if (wire_free < cycle) wire_free = cycle;
      wire_free += count * 8.0 / port_gbps(port) / 3.125;
      if (tx_tlast[port]) wire_free += 24 * 8.0 / port_gbps(port) / 3.125;
    end
    @(negedge clk);
    projected = wire_free < cycle + 1 ? cycle + 1 : wire_free;
    if (allowed) projected += beat_cycles;
    allowed = projected <= cycle + 2 + buffer_cycles;
    tx_mon[port].backpressure = allowed ? 0 : 100;
  end
  tx_mon[port].backpressure = 0;
endtask

// Fastest local time the bounds allow at NUM_INST = 512: 128 ns per cycle
localparam int FAST_INCR = 32'h8000_0000;
localparam longint FAST_UNITS = 64'd128 * NS;
localparam longint WRAP_UNITS = 64'd1 << 40;

// Table entries
function automatic bit [255:0] sgate_list_entry(int init_state, int length, longint cycle_ns, longint base_ns);
  bit [255:0] data = '0;
  data[0] = 1'b1;
  data[1] = 1'b1;
  data[6:2] = init_state[4:0];
  data[11:7] = length[4:0];
  data[63:32] = cycle_ns[31:0];
  data[127:64] = base_ns[63:0];
  return data;
endfunction

function automatic bit [255:0] sgate_gcl_entry(int state, longint interval_ns);
  bit [255:0] data = '0;
  data[31:0] = interval_ns[31:0];
  data[36:32] = state[4:0];
  return data;
endfunction

function automatic bit [255:0] tas_entry(longint base_ns, longint cycle_ns, int length, int disabled_gates,
                                         bit enable);
  bit [255:0] data = '0;
  data[63:0] = base_ns[63:0];
  data[95:64] = cycle_ns[31:0];
  data[102:96] = length[6:0];
  data[110:103] = disabled_gates[7:0];
  data[111] = enable;
  data[112] = 1'b1;
  return data;
endfunction

function automatic bit [255:0] tas_gcl_entry(int gates, longint interval_ns);
  bit [255:0] data = '0;
  data[7:0] = gates[7:0];
  data[39:8] = interval_ns[31:0];
  return data;
endfunction

function automatic bit [255:0] cbs_entry(int idle_slope, int send_slope, int hi_credit, int lo_credit);
  bit [255:0] data = '0;
  data[31:0] = idle_slope;
  data[63:32] = send_slope;
  data[95:64] = hi_credit;
  data[127:96] = lo_credit;
  data[128] = 1'b1;
  return data;
endfunction

function automatic bit [255:0] queue_limit_entry(int cell_reserve, int cell_shift, int entry_reserve, int entry_shift);
  bit [255:0] data = '0;
  data[15:0] = cell_reserve[15:0];
  data[19:16] = cell_shift[3:0];
  data[35:20] = entry_reserve[15:0];
  data[39:36] = entry_shift[3:0];
  return data;
endfunction

// Two-rate meter of the policing rules, exact in 2^-44 bytes
typedef struct {
  bit [127:0] committed;
  bit [127:0] excess;
  longint last;
  longint cir;
  longint eir;
  int cbs;
  int ebs;
} meter_state_t;

function automatic bit [127:0] meter_refill(bit [127:0] bucket, longint interval, longint rate, int limit);
  bit [127:0] filled = bucket + 128'(interval) * 128'(rate);
  bit [127:0] cap = 128'(limit) << 44;
  return filled > cap ? cap : filled;
endfunction

// Color of one frame, green entering unless its DEI is set
function automatic gg_color_e meter_color(inout meter_state_t state, input longint t_eof, int len, bit dei);
  bit [127:0] length = 128'(len) << 44;
  state.committed = meter_refill(state.committed, t_eof - state.last, state.cir, state.cbs);
  state.excess = meter_refill(state.excess, t_eof - state.last, state.eir, state.ebs);
  state.last = t_eof;
  if (!dei && state.committed >= length) begin
    state.committed -= length;
    return COLOR_GREEN;
  end
  if (state.excess >= length) begin
    state.excess -= length;
    return COLOR_YELLOW;
  end
  return COLOR_RED;
endfunction

// A flow meter idle past the local time wrap. The buckets are emptied, time
// runs at 128 ns per cycle until the interval since the last update is one
// wrap plus about 10 us, and then runs at the reset rate again for the frames.
// The committed rate of 500 kb/s refills about 1,050 bytes over that idle, so
// the bucket is still short of its 1,600 bytes and the refill must be exact.
task automatic test_meter_idle_wrap();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, to = NUM_PORTS - 4;
  int vid = 30, pcp = 3, handle = 20, meter = 20;
  longint rate_500k = 16777;
  int tags[$], lengths[$];
  bit deis[$];
  int burst_dei[8] = '{0, 1, 0, 0, 0, 1, 0, 0};
  meter_state_t state;
  longint last_update, target, conform_len;
  int tag, conform, index, colors[3];
  bring_up();
  regs.table_write(TBL_VLAN, vid, vlan_entry(all_ports_mask, 0));
  learn_stations(vid);

  // color-aware and uncoupled, 1,600 and 1,200 byte buckets
  regs.table_write(TBL_METER, meter, meter_entry(rate_500k, 1600, rate_500k, 1200, 1'b0, 1'b1));
  regs.table_write(TBL_FILTER, handle, filter_entry(-1, 0, 1'b0, meter));
  regs.table_write(TBL_STREAM_TCAM, 0, stream_entry(mac_of(to), vid, pcp, handle));
  capture_on = 1'b1;

  // empty both buckets
  for (int n = 0; n < 8; n++) begin
    send(from, tagged_frame(from, mac_of(to), 500, vid, pcp, tag));
    tags.push_back(tag);
    lengths.push_back(500);
    deis.push_back(1'b0);
  end
  drain();

  // both buckets start full, so any update time before the first frame will do
  state.committed = 128'(1600) << 44;
  state.excess = 128'(1200) << 44;
  state.last = local_time(rx_seen[from][0].last_cycle);
  state.cir = rate_500k;
  state.eir = rate_500k;
  state.cbs = 1600;
  state.ebs = 1200;
  for (int n = 0; n < 8; n++)
    void'(meter_color(state, local_time(rx_seen[from][n].last_cycle), lengths[n], deis[n]));
  last_update = state.last;

  // idle one wrap and about 10 us
  target = last_update + WRAP_UNITS + 64'd10_000 * NS;
  set_local_incr(FAST_INCR);
  wait_local_time(target - 64'd30 * FAST_UNITS);
  set_local_incr(TIME_INCR_RESET);

  // just below the committed bucket, which only grows until the frame ends
  conform_len = longint'(meter_refill(state.committed, local_time(cycle) - state.last, state.cir, state.cbs) >> 44) - 1;
  $display("meter idle for %0d ns, committed bucket %0d bytes", (local_time(cycle) - last_update) / NS,
           conform_len + 1);
  check(conform_len > 500 && conform_len < 1599, $sformatf("committed bucket of %0d bytes after the idle",
                                                           conform_len + 1));
  send(from, tagged_frame(from, mac_of(to), int'(conform_len), vid, pcp, tag));
  conform = tags.size();
  tags.push_back(tag);
  lengths.push_back(int'(conform_len));
  deis.push_back(1'b0);
  drain();
  check(local_time(rx_seen[from][conform].last_cycle) - last_update > WRAP_UNITS,
        "the meter was not idle for a whole wrap");

  // a burst that runs both buckets dry again, some frames entering yellow
  for (int n = 0; n < 8; n++) begin
    send(from, tagged_frame(from, mac_of(to), 300 + 50 * n, vid, pcp, tag, burst_dei[n]));
    tags.push_back(tag);
    lengths.push_back(300 + 50 * n);
    deis.push_back(burst_dei[n]);
  end
  drain();

  // every frame as the meter rules color it; red is dropped, yellow leaves with DEI
  colors = '{0, 0, 0};
  for (int n = 8; n < tags.size(); n++) begin
    gg_color_e color = meter_color(state, local_time(rx_seen[from][n].last_cycle), lengths[n], deis[n]);
    colors[int'(color)]++;
    if (n == conform) check(color == COLOR_GREEN, "reference meter makes the conforming frame other than green");
  end
  state.committed = 128'(1600) << 44;
  state.excess = 128'(1200) << 44;
  state.last = local_time(rx_seen[from][0].last_cycle);
  for (int n = 0; n < tags.size(); n++) begin
    gg_color_e color = meter_color(state, local_time(rx_seen[from][n].last_cycle), lengths[n], deis[n]);
    index = find_seen(1, to, tags[n]);
    check((index >= 0) == (color != COLOR_RED),
          $sformatf("frame %0d of %0d bytes, DEI %0d: %s, expected %s", n, lengths[n], deis[n],
                    index >= 0 ? "sent" : "dropped", color.name()));
    if (index >= 0)
      check(tx_seen[to][index].dei == (deis[n] || color == COLOR_YELLOW),
            $sformatf("frame %0d of %0d bytes: DEI %0d, expected %s", n, lengths[n], tx_seen[to][index].dei,
                      color.name()));
  end
  $display("after the idle: %0d green, %0d yellow, %0d red", colors[0], colors[1], colors[2]);
  check(colors[1] > 0 && colors[2] > 0, "the burst after the idle did not reach yellow and red");
endtask

// A stream gate that opens and then stays open for 1 s of gPTP time. Local
// time runs at 128 ns per cycle between frames, so frames come 9 ms and
// 13 ms of local time after the opening.
task automatic test_gate_idle_wrap();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, to = NUM_PORTS - 4;
  int pcp = 4, handle = 21, gate = 3;
  real base_ns;
  longint opened;
  longint offsets_ms[3] = '{9, 13, 15};
  int tags[3], early_tag;
  bit [255:0] entry;
  bring_up();
  learn_stations(1);
  capture_on = 1'b1;

  // open and stopped first, so the reference model, which knows only the
  // initial state, agrees with every state a frame will see
  regs.table_write(TBL_SGATE, gate, sgate_entry(1));
  regs.table_write(TBL_FILTER, handle, filter_entry(-1) | (256'(1) << 16) | (256'(gate) << 17));
  regs.table_write(TBL_STREAM_TCAM, 0, stream_entry(mac_of(to), 1, pcp, handle));
  send(from, tagged_frame(from, mac_of(to), 100, 1, pcp, early_tag));
  drain(20000);
  check(find_seen(1, to, early_tag) >= 0, "frame through the stopped open gate was dropped");

  // closed 2 us, then open for 1 s
  regs.table_write(TBL_SGATE_GCL, gate * 16, sgate_gcl_entry(0, 2000));
  regs.table_write(TBL_SGATE_GCL, gate * 16 + 1, sgate_gcl_entry(1, 1_000_000_000));
  base_ns = $floor(ptp_ns(cycle) / 1000.0) * 1000.0 + 20_000.0;
  regs.table_write(TBL_SGATE, gate, sgate_list_entry(1, 2, 1_000_002_000, longint'(base_ns)));

  // the list must run: closed in its first entry, open in its second
  wait_ptp(base_ns + 300.0);
  regs.table_read(TBL_SGATE, gate, entry);
  check(entry[129] && entry[134:130] == 5'd0,
        $sformatf("gate %0d at base + %0.0f ns: running %0d state %0h, expected running and closed", gate,
                  ptp_ns(cycle) - base_ns, entry[129], entry[134:130]));
  wait_ptp(base_ns + 3000.0);
  regs.table_read(TBL_SGATE, gate, entry);
  check(entry[129] && entry[134:130] == 5'd1,
        $sformatf("gate %0d after the opening: running %0d state %0h", gate, entry[129], entry[134:130]));

  // local time still equals gPTP time here
  opened = longint'((base_ns + 2000.0) * 65536.0);
  for (int n = 0; n < 3; n++) begin
    set_local_incr(FAST_INCR);
    wait_local_time(opened + offsets_ms[n] * 64'd1_000_000 * NS - 64'd20 * FAST_UNITS);
    set_local_incr(TIME_INCR_RESET);
    send(from, tagged_frame(from, mac_of(to), 64 + 8 * n, 1, pcp, tags[n]));
    drain(20000);
    check(find_seen(1, to, tags[n]) >= 0,
          $sformatf("frame %0d ms after the gate opened was dropped", offsets_ms[n]));
  end
  regs.table_read(TBL_SGATE, gate, entry);
  check(entry[129] && entry[134:130] == 5'd1, $sformatf("gate %0d state %0h at the end", gate, entry[134:130]));
endtask

// Two frames of one shaped queue and a third from another queue of the same
// class wait 10.5 ms of local time, first behind a closed gate and across the
// wrap, then behind class 7 frames. Time runs at 128 ns per cycle while they
// wait and at the reset rate again before the class is released.
task automatic head_wait_round(int round, int from, int other, int to, longint release_at);
  /*verilator no_inline_task*/
  int blocker = NUM_PORTS - 3, pcp = 5, blockers = 24;
  int tags[3], blocker_tags[$], order[3];
  longint released, first_rx;
  seen_frame_t frames[3];
  real free_cycle;
  int sent_before = tx_seen[to].size(), received = rx_seen[from].size(), tag;

  // class 5 held by the gate, or by a queue of class 7 frames on a line-rate MAC
  set_local_incr(FAST_INCR);
  if (round == 1) begin
    regs.table_write(TBL_TAS, to, tas_entry(0, 1000, 1, 8'hdf, 1'b0));
  end else begin
    for (int n = 0; n < blockers; n++) begin
      send(blocker, tagged_frame(blocker, mac_of(to), 1518, 1, 7, tag));
      blocker_tags.push_back(tag);
    end
    while (tx_seen[to].size() == sent_before) @(posedge clk);
  end
  wait_local_time(release_at);
  send(from, tagged_frame(from, mac_of(to), 200, 1, pcp, tags[0]));
  wait_rx_frames(from, received + 1);
  send(other, tagged_frame(other, mac_of(to), 300, 1, pcp, tags[1]));
  wait_rx_frames(other, rx_seen[other].size() + 1);
  send(from, tagged_frame(from, mac_of(to), 250, 1, pcp, tags[2]));
  wait_rx_frames(from, received + 2);
  first_rx = rx_seen[from][received].first_cycle;
  $display("round %0d: class 5 frames end at cycles %0d, %0d and %0d", round, rx_seen[from][received].last_cycle,
           rx_seen[other][$].last_cycle, rx_seen[from][$].last_cycle);
  wait_local_time(local_time(first_rx) + 64'd10_500_000 * NS);

  // The time rate must not change while a frame is on the wire, because the
  // reference model cannot place a start before the change. So the gate
  // holds class 5 while the class 7 queue runs out, and two more class 7
  // frames are sent at the reset rate.
  if (round == 2) begin
    check(find_seen(1, to, blocker_tags[$-1]) < 0,
          $sformatf("round %0d: the class 7 queue ran dry before the hold was over", round));
    regs.table_write(TBL_TAS, to, tas_entry(0, 1000, 1, 8'hdf, 1'b0));
    while (find_seen(1, to, blocker_tags[$]) < 0) @(posedge clk);
    repeat (int'(wire_cycles(to, 1514)) + 8) @(posedge clk);
  end
  set_local_incr(TIME_INCR_RESET);
  for (int n = 0; n < 3; n++)
    check(find_seen(1, to, tags[n]) < 0,
          $sformatf("round %0d: class 5 frame %0d left while the class was held", round, n));

  // release
  if (round == 2) begin
    sent_before = tx_seen[to].size();
    for (int n = 0; n < 2; n++) begin
      send(blocker, tagged_frame(blocker, mac_of(to), 1518, 1, 7, tag));
      blocker_tags.push_back(tag);
    end
    while (tx_seen[to].size() == sent_before && !(tx_tvalid[to] === 1'b1 && tx_tready[to])) @(posedge clk);
  end
  regs.table_write(TBL_TAS, to, tas_entry(0, 1000, 1, 8'hff, 1'b0));
  released = axil.last_write_cycle;
  drain(60000);
  for (int i = sent_before - 30 < 0 ? 0 : sent_before - 30; i < tx_seen[to].size(); i++)
    $display("round %0d: port %0d frame %0d: PCP %0d, %0d bytes, cycles %0d to %0d, local time %0d ns", round, to, i,
             rx_pcp(tx_seen[to][i].tag), tx_seen[to][i].len, tx_seen[to][i].first_cycle, tx_seen[to][i].last_cycle,
             local_time(tx_seen[to][i].first_cycle) / NS);
  for (int n = 0; n < 3; n++) begin
    order[n] = find_seen(1, to, tags[n]);
    check(order[n] >= 0, $sformatf("round %0d: class 5 frame %0d never sent", round, n));
    if (order[n] < 0) return;
    frames[n] = tx_seen[to][order[n]];
  end

  // earliest E first, each as soon as the port is free
  check(order[0] < order[1] && order[1] < order[2],
        $sformatf("round %0d: frames left in order %0d %0d %0d, E order is 0 1 2", round, order[0] - sent_before,
                  order[1] - sent_before, order[2] - sent_before));
  if (round == 1) begin
    $display("round %0d: first frame starts %0d cycles after the gate opened", round, frames[0].first_cycle - released);
    check(frames[0].first_cycle - released <= 24,
          $sformatf("round %0d: first frame starts %0d cycles after the gate opened", round,
                    frames[0].first_cycle - released));
  end else begin
    seen_frame_t last_blocker = tx_seen[to][find_seen(1, to, blocker_tags[$])];
    check(order[0] == find_seen(1, to, blocker_tags[$]) + 1,
          "the first class 5 frame does not follow the class 7 frames");
    free_cycle = last_blocker.first_cycle + wire_cycles(to, last_blocker.len);
    if (last_blocker.last_cycle + 1 > free_cycle) free_cycle = last_blocker.last_cycle + 1;
    $display("round %0d: first frame starts %0.1f cycles after the port is free", round,
             frames[0].first_cycle - free_cycle);
    check(frames[0].first_cycle <= free_cycle + 16.0,
          $sformatf("round %0d: first frame starts %0.1f cycles after the port is free", round,
                    frames[0].first_cycle - free_cycle));
  end
  for (int n = 1; n < 3; n++) begin
    free_cycle = frames[n-1].first_cycle + wire_cycles(to, frames[n-1].len);
    if (frames[n-1].last_cycle + 1 > free_cycle) free_cycle = frames[n-1].last_cycle + 1;
    $display("round %0d: frame %0d starts %0.1f cycles after the port is free", round, n,
             frames[n].first_cycle - free_cycle);
    check(frames[n].first_cycle <= free_cycle + 16.0,
          $sformatf("round %0d: frame %0d starts %0.1f cycles after the port is free", round, n,
                    frames[n].first_cycle - free_cycle));
  end
endtask

task automatic test_head_wait_wrap();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, other = NUM_PORTS - 4, to = 2;
  int inst = 25, group = 12;
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  regs.table_write(TBL_ATS_GROUP, group, ats_group_entry(64'd1_000_000 * NS));
  regs.table_write(TBL_ATS_INST, inst, ats_inst_entry(int'(8 * NS), 3000, group));
  regs.table_write(TBL_FILTER, 25, filter_entry(inst));
  regs.table_write(TBL_STREAM_TCAM, 0, stream_entry(mac_of(to), 1, 5, 25));
  capture_on = 1'b1;
  pace_on[to] = 1'b1;
  fork
    pace_mac(to);
  join_none

  // the first frames arrive 6.5 ms after reset, so their wait crosses the wrap
  head_wait_round(1, from, other, to, 64'd6_500_000 * NS);
  head_wait_round(2, from, other, to, local_time(cycle) + 64'd100_000 * NS);
  pace_on[to] = 1'b0;
endtask

// Credit-based shaper at 2.5 Gb/s on class 2 of a 10 Gb/s port, back to back.
// A class 7 frame goes first, so class 2 waits at hiCredit when it starts.
task automatic test_cbs_back_to_back();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, blocker = NUM_PORTS - 2, to = NUM_PORTS - 3;
  int frames = 30;
  int hi_credit = 1000, lo_credit = -20000;
  real idle_per_cycle = 2.5 * 3.125, send_per_cycle = (2.5 - 10.0) * 3.125;
  real credit, worst, tolerance, gbps, bits, wire_start[30];
  int tags[30], blocker_tag;
  seen_frame_t sent[$];
  bring_up();
  learn_stations(1);
  regs.table_write(TBL_CBS, to * 8 + 2, cbs_entry(512_000, -1_536_000, hi_credit, lo_credit));
  capture_on = 1'b1;
  pace_on[to] = 1'b1;
  fork
    pace_mac(to);
  join_none

  send(blocker, tagged_frame(blocker, mac_of(to), 1518, 1, 7, blocker_tag));
  while (tx_seen[to].size() == 0 && !(tx_tvalid[to] && tx_tready[to])) @(posedge clk);
  for (int n = 0; n < frames; n++)
    send(from, tagged_frame(from, mac_of(to), n == 0 ? 64 : 64 + (n * 397) % 1450, 1, 2, tags[n]));
  drain();

  for (int n = 0; n < frames; n++) begin
    int index = find_seen(1, to, tags[n]);
    check(index >= 0, $sformatf("class 2 frame %0d never sent", n));
    if (index < 0) return;
    sent.push_back(tx_seen[to][index]);
  end
  check(find_seen(1, to, blocker_tag) == 0, "the class 7 frame did not go first");

  // 802.1Q credit at each start, from the observed starts and wire times.
  // The testbench MAC takes a beat every cycle, so a frame may begin before
  // the last one's wire time is over. We start it on the wire when that ends.
  credit = hi_credit;
  worst = credit;
  tolerance = -25.0 * idle_per_cycle;
  wire_start[0] = sent[0].first_cycle;
  for (int n = 1; n < frames; n++) begin
    real previous_end = wire_start[n-1] + wire_cycles(to, sent[n-1].len);
    wire_start[n] = sent[n].first_cycle > previous_end ? sent[n].first_cycle : previous_end;
    credit += send_per_cycle * wire_cycles(to, sent[n-1].len);
    if (credit < lo_credit) credit = lo_credit;
    credit += idle_per_cycle * (wire_start[n] - previous_end);
    if (credit > hi_credit) credit = hi_credit;
    if (credit < worst) worst = credit;
    check(credit >= tolerance, $sformatf("class 2 frame %0d of %0d bytes starts with credit %0.1f bits", n,
                                         sent[n].len, credit));
    $display("class 2 frame %2d: %4d bytes, first beat %0d, last beat %0d, on the wire from %0.1f, credit %0.1f",
             n, sent[n].len, sent[n].first_cycle, sent[n].last_cycle, wire_start[n], credit);
  end
  pace_on[to] = 1'b0;

  // rate over the wire time between the first and the last start
  bits = 0;
  for (int n = 0; n < frames - 1; n++) bits += ((sent[n].len < 60 ? 60 : sent[n].len) + 24) * 8.0;
  gbps = bits / ((wire_start[frames-1] - wire_start[0]) * 3.125);
  $display("class 2: %0.4f Gb/s against an idle slope of 2.5 Gb/s, lowest credit at a start %0.1f bits (limit %0.1f)",
           gbps, worst, tolerance);
  check(gbps >= 0.97 * 2.5 && gbps <= 1.02 * 2.5, $sformatf("class 2 rate %0.4f Gb/s", gbps));
endtask

// A window that just fits one 1,000-byte frame per class. The MAC holds the
// frame before it 150 cycles past its wire time, so the frame misses its
// latest start and is dropped, counted once on its egress port.
task automatic test_tas_late_start();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, to = 4;
  int gates[3] = '{8'h01, 8'h08, 8'h00};
  longint intervals[3] = '{8500, 8500, 3000};
  longint cycle_ns = 20_000;
  int tags[4];
  int pcps[4] = '{0, 3, 0, 3};
  real base_ns, stall_end;
  seen_frame_t first;
  int gate_drops = 0;
  longint drop_frames, drop_octets;
  bring_up();
  learn_stations(1);
  capture_on = 1'b1;
  // The model takes the dropped copy as refused, while the switch counts it
  // as TX_GATE_DROP, so we count the drop here and skip the counter check
  set_tolerant(to, 1'b1);
  skip_counters = 1'b1;

  // all gates closed until the list starts
  regs.table_write(TBL_TAS, to, tas_entry(0, cycle_ns, 3, 8'h00, 1'b0));
  for (int n = 0; n < 3; n++) regs.table_write(TBL_TAS_GCL, to * 64 + n, tas_gcl_entry(gates[n], intervals[n]));
  for (int n = 0; n < 4; n++) send(from, tagged_frame(from, mac_of(to), 1004, 1, pcps[n], tags[n]));
  wait_rx_frames(from, 4);
  repeat (200) @(posedge clk);
  check(tx_seen[to].size() == 0, "frames left while every gate was closed");

  base_ns = $floor(ptp_ns(cycle) / 1000.0) * 1000.0 + 10_000.0;
  regs.table_write(TBL_TAS, to, tas_entry(longint'(base_ns), cycle_ns, 3, 8'h00, 1'b1));

  // MAC stall on the first class 0 frame
  while (!(tx_tvalid[to] === 1'b1 && tx_tready[to])) @(posedge clk);
  first.first_cycle = cycle;
  tx_mon[to].backpressure = 100;
  stall_end = cycle + wire_cycles(to, 1000) + 150 - 100;
  while (cycle < stall_end) @(posedge clk);
  tx_mon[to].backpressure = 0;
  drain(40000);

  // gate drops from the port counters, so the test also runs on the netlist
  regs.snapshot();
  regs.port_counter(to, CNT_TX_GATE_DROP, drop_frames, drop_octets);
  gate_drops = int'(drop_frames);
  check(drop_octets == 1004, $sformatf("TX_GATE_DROP counts %0d octets, expected 1004", drop_octets));

  // the late frame dropped and counted, the others sent
  check(find_seen(1, to, tags[1]) < 0, "the frame that missed its latest start was sent");
  for (int n = 0; n < 4; n++)
    if (n != 1) check(find_seen(1, to, tags[n]) >= 0, $sformatf("frame %0d never sent", n));
  check(gate_drops == 1, $sformatf("%0d gate drops counted, expected 1", gate_drops));
  check(gg_model_refused(to, 1) == 1, "expected frames other than the dropped one never sent");

  // every frame inside an open entry of its class, by its estimated end
  for (int i = 0; i < tx_seen[to].size(); i++) begin
    seen_frame_t frame = tx_seen[to][i];
    real start = ptp_ns(frame.first_cycle), offset, entry_start = 0, entry_end;
    int entry = 0, tclass = -1;
    for (int n = 0; n < 4; n++) if (frame.tag == tags[n]) tclass = pcps[n];
    if (tclass < 0) continue;
    check(start >= base_ns, $sformatf("class %0d frame starts before the list runs", tclass));
    offset = start - base_ns - cycle_ns * $floor((start - base_ns) / cycle_ns);
    while (entry < 2 && offset >= entry_start + intervals[entry]) begin
      entry_start += intervals[entry];
      entry++;
    end
    entry_end = start - offset + entry_start + intervals[entry];
    check(gates[entry][tclass],
          $sformatf("class %0d frame starts %0.1f ns into gate cycle entry %0d, which is closed to it",
                                          tclass, offset, entry));
    check(start + wire_cycles(to, frame.len) * 3.125 <= entry_end,
          $sformatf("class %0d frame of %0d bytes ends %0.1f ns after its gate entry closes", tclass, frame.len,
                    start + wire_cycles(to, frame.len) * 3.125 - entry_end));
    if (frame.tag == tags[0]) first = frame;
  end

  // the stall must have run past the class 3 frame's latest start
  check(ptp_ns(first.last_cycle) > base_ns + 17000.0 - (1008 + 24) * 8.0 - 50.0,
        $sformatf("stalled frame ended at base + %0.1f ns, before the class 3 latest start",
                  ptp_ns(first.last_cycle) - base_ns));
  $display("stalled frame ended at base + %0.1f ns, %0d gate drop", ptp_ns(first.last_cycle) - base_ns,
           gate_drops);
endtask

// An idle 1 Gb/s port gets a 1,518-byte class 5 frame X with E about 30
// cycles after its head appears, and a class 7 frame Y that ends 1 cycle
// (first round) or 45 cycles (second round) after X.
task automatic preselect_round(int from, int other, int to, int offset, int round);
  /*verilator no_inline_task*/
  longint tpb = 8 * NS;
  int lead_tag, x_tag, y_tag;
  longint lead_arrival, x_elig, x_elig_cycle, send_cycle;
  gg_frame x_frame, y_frame;
  seen_frame_t x_rx, y_rx, x_tx, y_tx;
  int x_index, y_index;

  // a 64-byte frame leaves B at its arrival
  send(from, tagged_frame(from, mac_of(to), 64, 1, 5, lead_tag));
  wait_rx_frames(from, rx_seen[from].size() + 1);
  lead_arrival = local_time(rx_seen[from][$].first_cycle);
  x_elig = lead_arrival + 1518 * tpb;
  x_elig_cycle = gg_model_cycle_of_time(x_elig);

  // The drivers take both frames at the next edge. At 10 Gb/s the last beat
  // of 1,518 bytes is accepted 389 cycles later, and that of 64 bytes 16
  // cycles after its gap. Pushing between edges keeps both drivers in step.
  x_frame = tagged_frame(from, mac_of(to), 1518, 1, 5, x_tag);
  y_frame = tagged_frame(other, mac_of(to), 64, 1, 7, y_tag);
  y_frame.gap = 389 - 16 + offset;
  send_cycle = x_elig_cycle - 57 - 390;
  while (cycle < send_cycle) @(posedge clk);
  #100;
  send(from, x_frame);
  send(other, y_frame);
  drain(20000);

  x_rx = rx_seen[from][find_seen(0, from, x_tag)];
  y_rx = rx_seen[other][find_seen(0, other, y_tag)];
  x_index = find_seen(1, to, x_tag);
  y_index = find_seen(1, to, y_tag);
  check(x_index >= 0 && y_index >= 0, $sformatf("round %0d: a frame never left", round));
  if (x_index < 0 || y_index < 0) return;
  x_tx = tx_seen[to][x_index];
  y_tx = tx_seen[to][y_index];
  $display("round %0d: E of X %0d cycles after its last beat, Y ends %0d cycles after X",
           round, x_elig_cycle - x_rx.last_cycle, y_rx.last_cycle - x_rx.last_cycle);
  $display("round %0d: X starts %0d and Y %0d cycles after E of X", round, x_tx.first_cycle - x_elig_cycle,
           y_tx.first_cycle - x_elig_cycle);
  check(x_elig_cycle - x_rx.last_cycle >= 55 && x_elig_cycle - x_rx.last_cycle <= 60,
        $sformatf("round %0d: stimulus put E %0d cycles after the last beat of X", round,
                  x_elig_cycle - x_rx.last_cycle));
  check(y_rx.last_cycle - x_rx.last_cycle == offset,
        $sformatf("round %0d: stimulus ended Y %0d cycles after X", round, y_rx.last_cycle - x_rx.last_cycle));

  if (offset < 8) begin
    // Y appears before X qualifies at now + lead, so Y goes first
    real free_cycle = y_tx.first_cycle + wire_cycles(to, y_tx.len);
    check(y_index < x_index, $sformatf("round %0d: X left before the class 7 frame", round));
    check(y_tx.first_cycle - y_rx.last_cycle <= 48,
          $sformatf("round %0d: class 7 latency %0d cycles", round, y_tx.first_cycle - y_rx.last_cycle));
    if (y_tx.last_cycle + 1 > free_cycle) free_cycle = y_tx.last_cycle + 1;
    check(x_tx.first_cycle <= free_cycle + 16.0,
          $sformatf("round %0d: X starts %0.1f cycles after the port is free", round, x_tx.first_cycle - free_cycle));
    $display("round %0d: class 7 latency %0d cycles", round, y_tx.first_cycle - y_rx.last_cycle);
  end else begin
    // X was committed before Y appeared
    check(x_index < y_index, $sformatf("round %0d: the class 7 frame replaced a committed X", round));
    check(x_tx.first_cycle - x_elig_cycle <= 16,
          $sformatf("round %0d: X starts %0d cycles after E on an idle port", round, x_tx.first_cycle - x_elig_cycle));
  end
endtask

task automatic test_preselect_replace();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, other = NUM_PORTS - 4, to = 5;
  int inst = 30, group = 14;
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  regs.table_write(TBL_ATS_GROUP, group, ats_group_entry(64'd1_000_000 * NS));
  regs.table_write(TBL_ATS_INST, inst, ats_inst_entry(int'(8 * NS), 64, group));
  regs.table_write(TBL_FILTER, 30, filter_entry(inst));
  regs.table_write(TBL_STREAM_TCAM, 0, stream_entry(mac_of(to), 1, 5, 30));
  capture_on = 1'b1;
  pace_on[to] = 1'b1;
  fork
    pace_mac(to);
  join_none
  preselect_round(from, other, to, 1, 1);
  repeat (8000) @(posedge clk);
  preselect_round(from, other, to, 45, 2);
  pace_on[to] = 1'b0;
endtask

// Frames without an instance share a shaped queue with shaped frames of one
// ingress port and priority, with the port default group set to their group.
task automatic test_default_group();
  /*verilator no_inline_task*/
  int from = NUM_PORTS - 5, to = 4, other_station = 60;
  int inst = 19, group = 9, handle = 6;
  longint tpb = 16 * NS, burst = 1000 * 16 * NS, residence = 64'd1_000_000 * NS;
  longint bucket, group_time, elig[$], arrival;
  int tags[$], shaped[$];
  int delayed_unshaped = 0, index, previous;
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  send(to, make_frame(48'hff_ff_ff_ff_ff_ff, mac_of(other_station), 1, 0, 64, next_tag++));
  drain();
  shaped_stream(handle, mac_of(to), 1, inst, tpb, 1000, group, residence);
  regs.table_write(TBL_ATS_PORT_GROUP, from * 8 + shaped_pcp, ats_port_group_entry(group, 1'b1));
  capture_on = 1'b1;

  for (int n = 0; n < 40; n++) begin
    int tag;
    bit is_shaped = n % 3 != 0;
    longint da = is_shaped ? mac_of(to) : mac_of(other_station);
    send(from, tagged_frame(from, da, is_shaped ? 100 + 20 * n : 200 + 10 * n, 1, shaped_pcp, tag));
    tags.push_back(tag);
    shaped.push_back(is_shaped);
  end
  drain();

  // E by the eligibility rule, in arrival order; the reset bits left B and G at now - H
  bucket = -(64'd1 << 38);
  group_time = -(64'd1 << 38);
  for (int n = 0; n < 40; n++) begin
    seen_frame_t frame;
    longint frame_elig;
    index = find_seen(0, from, tags[n]);
    check(index >= 0, $sformatf("frame %0d never received", n));
    if (index < 0) return;
    frame = rx_seen[from][index];
    arrival = local_time(frame.first_cycle);
    frame_elig = arrival > group_time ? arrival : group_time;
    if (shaped[n] && bucket + frame.len * tpb > frame_elig) frame_elig = bucket + frame.len * tpb;
    check(frame_elig <= arrival + residence, $sformatf("frame %0d would be discarded", n));
    if (shaped[n])
      bucket = bucket + frame.len * tpb + (frame_elig > bucket + burst ? frame_elig - bucket - burst : 0);
    else if (frame_elig > arrival) delayed_unshaped++;
    group_time = frame_elig;
    elig.push_back(frame_elig);
  end
  check(delayed_unshaped > 0, "no frame without an instance waited for its group");

  // one FIFO on the egress port, so arrival order and rising E
  previous = -1;
  for (int n = 0; n < 40; n++) begin
    index = find_seen(1, to, tags[n]);
    check(index > previous, $sformatf("frame %0d left at position %0d, after position %0d", n, index, previous));
    if (index < 0) continue;
    previous = index;
    if (n > 0) check(elig[n] >= elig[n-1], $sformatf("E falls from frame %0d to frame %0d", n - 1, n));
    check(local_time(tx_seen[to][index].first_cycle) >= elig[n],
          $sformatf("frame %0d starts %0d ns before E", n,
                    (elig[n] - local_time(tx_seen[to][index].first_cycle)) / NS));
  end
  $display("%0d of %0d frames without an instance waited for the group", delayed_unshaped, 14);
endtask

// Every port offered 64-byte frames at line rate, each egress port fed by one
// ingress port of its speed. Half of the frames are tagged and leave untagged.
task automatic test_counter_full_load();
  /*verilator no_inline_task*/
  int frames = 400;
  longint rx_base[16], rx_octet_base[16], tx_base[16], tx_octet_base[16], drop_base[16][DROP_CODES];
  longint rx_expect[16], tx_expect[16], tx_octet_expect[16];
  longint count, octets;
  bring_up();
  learn_stations();
  capture_on = 1'b1;

  regs.snapshot();
  for (int p = 0; p < NUM_PORTS; p++) begin
    regs.port_counter(p, CNT_RX_GOOD, rx_base[p], rx_octet_base[p]);
    regs.port_counter(p, CNT_TX, tx_base[p], tx_octet_base[p]);
    for (int kind = 1; kind < DROP_CODES; kind++) regs.port_counter(p, kind, drop_base[p][kind], octets);
    rx_expect[p] = 0;
    tx_expect[p] = 0;
    tx_octet_expect[p] = 0;
  end

  // The drivers space frames by 84 byte times. The gaps stretch that to
  // about 88, the wire time of a 64-byte frame with its FCS.
  for (int n = 0; n < frames; n++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      int to;
      gg_frame frame;
      bit with_tag = (n + p) % 2 == 0;
      if (port_gbps(p) == 1) to = (p + 1) % (NUM_PORTS - 5);
      else to = (p == NUM_PORTS - 1) ? NUM_PORTS - 5 : p + 1;
      if (port_gbps(p) == 1 && n >= frames / 10) continue;
      frame = frame_to(p, mac_of(to), 64, with_tag ? 1 : -1, 0);
      frame.gap = port_gbps(p) == 1 ? 80 : 5 + n % 2;
      send(p, frame);
      rx_expect[p]++;
      tx_expect[to]++;
      tx_octet_expect[to] += with_tag ? 60 : 64;
    end
  drain();

  // offered load, 88 byte times per frame on the wire
  for (int p = 0; p < NUM_PORTS; p++) begin
    int count = rx_seen[p].size();
    real gbps = 0.0;
    if (count > 1)
      gbps = (count - 1) * 88.0 * 8.0 / ((rx_seen[p][count-1].first_cycle - rx_seen[p][0].first_cycle) * 3.125);
    $display("port %0d: %0d frames offered at %0.3f Gb/s (line rate %0d Gb/s)", p, count, gbps, port_gbps(p));
    check(gbps >= 0.97 * port_gbps(p), $sformatf("port %0d: offered only %0.3f Gb/s", p, gbps));
  end

  regs.snapshot();
  for (int p = 0; p < NUM_PORTS; p++) begin
    regs.port_counter(p, CNT_RX_GOOD, count, octets);
    check(count - rx_base[p] == rx_expect[p] && octets - rx_octet_base[p] == 64 * rx_expect[p],
          $sformatf("port %0d: RX_GOOD rose by %0d frames and %0d octets, expected %0d and %0d", p,
                    count - rx_base[p], octets - rx_octet_base[p], rx_expect[p], 64 * rx_expect[p]));
    regs.port_counter(p, CNT_TX, count, octets);
    check(count - tx_base[p] == tx_expect[p] && octets - tx_octet_base[p] == tx_octet_expect[p],
          $sformatf("port %0d: TX rose by %0d frames and %0d octets, expected %0d and %0d", p, count - tx_base[p],
                    octets - tx_octet_base[p], tx_expect[p], tx_octet_expect[p]));
    for (int kind = 1; kind < DROP_CODES; kind++) begin
      regs.port_counter(p, kind, count, octets);
      check(count == drop_base[p][kind], $sformatf("port %0d: drop kind %0d rose by %0d", p, kind,
                                                   count - drop_base[p][kind]));
    end
  end
endtask

// Broadcasts from the four 10 Gb/s network ports and the host port at line
// rate into egress queues limited to 4 cells plus 1/32 of the free cells, so
// most copies are refused, many of them in one replication cycle.
task automatic test_refused_copies_count();
  /*verilator no_inline_task*/
  int sources[5] = '{NUM_PORTS - 5, NUM_PORTS - 4, NUM_PORTS - 3, NUM_PORTS - 2, NUM_PORTS - 1};
  int frames = 250;
  int copies[int];
  longint sent[16], offered, refused, octets, transmitted, nobuf;
  longint tx_base[16], refused_base[16], refused_octet_base[16];
  int multi_refused = 0;
  bring_up();
  learn_stations();
  for (int p = 0; p < NUM_PORTS; p++) begin
    regs.table_write(TBL_QM_ADMIT, p, queue_limit_entry(4, 5, 32, 1));
    set_tolerant(p, 1);
    sent[p] = 0;
  end
  tolerate_nobuf = 1'b1;
  capture_on = 1'b1;
  regs.snapshot();
  for (int p = 0; p < NUM_PORTS; p++) begin
    regs.port_counter(p, CNT_TX, tx_base[p], octets);
    regs.port_counter(p, CNT_REFUSED, refused_base[p], refused_octet_base[p]);
  end

  for (int n = 0; n < frames; n++)
    foreach (sources[i]) begin
      int tag;
      gg_frame frame = tagged_frame(sources[i], 48'hff_ff_ff_ff_ff_ff, 64, -1, 0, tag);
      send(sources[i], frame);
      sent[sources[i]]++;
    end
  drain();

  // copies per frame on the wire
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < tx_seen[p].size(); i++) begin
      int tag = tx_seen[p][i].tag;
      copies[tag] = copies.exists(tag) ? copies[tag] + 1 : 1;
    end
  foreach (copies[tag]) if (copies[tag] <= NUM_PORTS - 3) multi_refused++;

  regs.snapshot();
  for (int p = 0; p < NUM_PORTS; p++) begin
    offered = 0;
    foreach (sources[i])
      if (sources[i] != p) offered += sent[sources[i]] - gg_model_drops(sources[i], int'(DROP_RX_NOBUF));
    regs.port_counter(p, CNT_TX, transmitted, octets);
    transmitted -= tx_base[p];
    check(transmitted == tx_seen[p].size(), $sformatf("port %0d: TX counter %0d, frames seen %0d", p, transmitted,
                                                      tx_seen[p].size()));
    regs.port_counter(p, CNT_REFUSED, refused, octets);
    refused -= refused_base[p];
    octets -= refused_octet_base[p];
    check(refused == offered - tx_seen[p].size() && octets == 64 * refused,
          $sformatf("port %0d: REFUSED %0d frames and %0d octets, offered %0d copies and %0d left", p, refused,
                    octets, offered, tx_seen[p].size()));
    $display("port %0d: %0d copies offered, %0d sent, %0d refused", p, offered, tx_seen[p].size(), refused);
  end
  nobuf = 0;
  foreach (sources[i]) nobuf += gg_model_drops(sources[i], int'(DROP_RX_NOBUF));
  $display("%0d broadcast frames had two or more copies refused; %0d frames found no buffer", multi_refused, nobuf);
  check(multi_refused > 0, "no frame had copies refused on two ports at once");
endtask

// Shaped frames whose E lies across the local time wrap from the time they
// reach the queue manager. Time runs fast to 100 us before the wrap and at the
// reset rate from there. Eight 200-byte frames on a 200 Mb/s instance with a
// 64-byte burst arrive back to back about 30 us before the wrap, so the last
// five reach the queue manager before the wrap with E after it, stored in the
// next epoch. A 1,500-byte frame from a 1 Gb/s port starts 6 us before the
// wrap on an instance with a full bucket, so its E is its arrival, before the
// wrap, and it reaches the queue manager after the wrap, E stored in the epoch
// before. No frame may start before its E, a burst frame starts within 16
// cycles of E on its idle port, and the long frame leaves as an unshaped
// frame would, within 48 cycles of its last beat.
task automatic test_ats_elig_wrap();
  /*verilator no_inline_task*/
  int burst_from = NUM_PORTS - 5, burst_to = 3, long_from = 0, long_to = 4;
  int frames = 8, len = 200, cbs = 64, long_len = 1500;
  longint tpb = 40 * NS, wrap = 64'd1 << 40;
  longint bucket, group_time, arrival, start, long_elig, elig[$];
  int tags[$], long_tag, index, previous, across = 0;
  seen_frame_t frame, sent;
  bring_up();
  shaped_queue_map();
  learn_stations(1);
  shaped_stream(8, mac_of(burst_to), 1, 27, tpb, cbs, 13, 64'd1_000_000 * NS);
  shaped_stream(9, mac_of(long_to), 1, 28, tpb, 2000, 14, 64'd1_000_000 * NS);
  capture_on = 1'b1;
  scoreboard.elig_delay_watch = 1'b1;
  scoreboard.max_elig_delay = 0;
  scoreboard.elig_delay_count = 0;

  set_local_incr(FAST_INCR);
  wait_local_time(wrap - 64'd100_000 * NS);
  set_local_incr(TIME_INCR_RESET);
  wait_local_time(wrap - 64'd30_000 * NS);
  for (int n = 0; n < frames; n++) begin
    int tag;
    send(burst_from, tagged_frame(burst_from, mac_of(burst_to), len, 1, shaped_pcp, tag));
    tags.push_back(tag);
  end
  wait_local_time(wrap - 64'd6_000 * NS);
  send(long_from, tagged_frame(long_from, mac_of(long_to), long_len, 1, shaped_pcp, long_tag));
  drain(40000);

  // E of the burst by the eligibility rule; the instance and its group were
  // idle, so the bucket is full and the group time is past
  for (int n = 0; n < frames; n++) begin
    longint frame_elig;
    index = find_seen(0, burst_from, tags[n]);
    check(index >= 0, $sformatf("burst frame %0d never received", n));
    if (index < 0) return;
    frame = rx_seen[burst_from][index];
    arrival = local_time(frame.first_cycle);
    if (n == 0) begin
      bucket = arrival - (64'd1 << 38);
      group_time = bucket;
    end
    frame_elig = arrival > group_time ? arrival : group_time;
    if (bucket + frame.len * tpb > frame_elig) frame_elig = bucket + frame.len * tpb;
    bucket = bucket + frame.len * tpb + (frame_elig > bucket + cbs * tpb ? frame_elig - bucket - cbs * tpb : 0);
    group_time = frame_elig;
    elig.push_back(frame_elig);
    if (local_time(frame.last_cycle) < wrap - 64'd1_000 * NS && frame_elig >= wrap) across++;
  end
  check(across >= 3, $sformatf("only %0d burst frames were in before the wrap with E after it", across));

  // one shaped queue, so arrival order
  previous = -1;
  for (int n = 0; n < frames; n++) begin
    index = find_seen(1, burst_to, tags[n]);
    check(index > previous, $sformatf("burst frame %0d left at position %0d, after position %0d", n, index,
                                      previous));
    if (index < 0) continue;
    previous = index;
    start = local_time(tx_seen[burst_to][index].first_cycle);
    $display("burst frame %0d: E %0d ns from the wrap, first beat %0d ns from the wrap", n, (elig[n] - wrap) / NS,
             (start - wrap) / NS);
    check(start >= elig[n], $sformatf("burst frame %0d starts %0d ns before E", n, (elig[n] - start) / NS));
  end
  $display("E to first beat on the idle port: %0d cycles at most over %0d frames (limit 16)",
           scoreboard.max_elig_delay, scoreboard.elig_delay_count);
  check(scoreboard.elig_delay_count >= frames - 1,
        $sformatf("only %0d burst frames waited for E on the idle port", scoreboard.elig_delay_count));
  check(scoreboard.max_elig_delay <= 16, $sformatf("E to first beat %0d cycles", scoreboard.max_elig_delay));

  // long frame in before the wrap and out after it
  index = find_seen(0, long_from, long_tag);
  check(index >= 0, "long frame never received");
  if (index < 0) return;
  frame = rx_seen[long_from][index];
  arrival = local_time(frame.first_cycle);
  bucket = arrival - (64'd1 << 38);
  long_elig = bucket + frame.len * tpb > arrival ? bucket + frame.len * tpb : arrival;
  check(long_elig < wrap && local_time(frame.last_cycle) >= wrap,
        $sformatf("long frame has E %0d ns and its last beat in %0d ns from the wrap, not across it",
                  (long_elig - wrap) / NS, (local_time(frame.last_cycle) - wrap) / NS));
  index = find_seen(1, long_to, long_tag);
  check(index >= 0, "long frame never sent");
  if (index < 0) return;
  sent = tx_seen[long_to][index];
  $display("long frame: first beat %0d cycles after its last beat in", sent.first_cycle - frame.last_cycle);
  check(sent.first_cycle - frame.last_cycle <= 48,
        $sformatf("long frame starts %0d cycles after its last beat in", sent.first_cycle - frame.last_cycle));
endtask
