// Top-level tests of gPTP time, event timestamps, FDB aging and the gates on gPTP time

`include "gg_axil_rand.svh"

localparam logic [15:0] ADDR_PTP_INCR = 16'h002C;
localparam logic [15:0] ADDR_PTP_STEP0 = 16'h0030;
localparam logic [15:0] ADDR_PTP_STEP1 = 16'h0034;
localparam logic [15:0] ADDR_PTP_STEP2 = 16'h0038;
localparam logic [15:0] ADDR_PTP_NOW0 = 16'h0048;
localparam logic [15:0] ADDR_PTP_NOW1 = 16'h004C;
localparam logic [15:0] ADDR_PTP_NOW2 = 16'h0050;
localparam logic [15:0] ADDR_TS_IN_INFO = 16'h0140;
localparam logic [15:0] ADDR_TS_OUT_INFO = 16'h0150;

localparam int IRQ_CMD_DONE = 0;
localparam int IRQ_TS_IN_AVAIL = 2;
localparam int IRQ_TS_OUT_AVAIL = 3;
localparam int IRQ_TS_IN_OVF = 4;
localparam int IRQ_TS_OUT_OVF = 5;

// gPTP accumulator in 2^-24 ns, one segment per increment or step
longint ptp_seg_start[$];
longint ptp_seg_incr[$];
longint ptp_seg_base[$];

function automatic longint ptp_acc(longint at_cycle);
  longint start = reset_release_cycle + TIME_ZERO_DELAY, incr = TIME_INCR_RESET, base = 0;
  if (at_cycle < start) return 0;
  foreach (ptp_seg_start[i])
    if (ptp_seg_start[i] <= at_cycle) begin
      start = ptp_seg_start[i];
      incr = ptp_seg_incr[i];
      base = ptp_seg_base[i];
    end
  return base + (at_cycle - start) * incr;
endfunction

// tb_ptp_now of a cycle, in 2^-16 ns
function automatic longint ptp_units(longint at_cycle);
  return ptp_acc(at_cycle) >>> 8;
endfunction

// Whole ns of gPTP time, as the gate lists see it
function automatic longint ptp_whole_ns(longint at_cycle);
  return ptp_acc(at_cycle) >>> 24;
endfunction

// First cycle at or after from_cycle whose whole gPTP ns reach target_ns
function automatic longint ptp_cycle_reaching(longint target_ns, longint from_cycle);
  longint at = from_cycle;
  while (ptp_whole_ns(at) < target_ns) at++;
  return at;
endfunction

function automatic longint ptp_incr_at(longint at_cycle);
  longint incr = TIME_INCR_RESET;
  foreach (ptp_seg_start[i]) if (ptp_seg_start[i] <= at_cycle) incr = ptp_seg_incr[i];
  return incr;
endfunction

function automatic void ptp_tracker_reset();
  ptp_seg_start.delete();
  ptp_seg_incr.delete();
  ptp_seg_base.delete();
endfunction

// The new increment first counts in the sum that ends cycle H + 1. The
// gate monitor takes the write at the same edge as the bus master returns,
// so we wait for it before anyone reads gPTP time back from the monitor.
task automatic set_ptp_incr(int incr);
  /*verilator no_inline_task*/
  longint start;
  regs.write(ADDR_PTP_INCR, incr);
  start = axil.last_write_cycle + 1;
  ptp_seg_base.push_back(ptp_acc(start));
  ptp_seg_start.push_back(start);
  ptp_seg_incr.push_back(longint'(unsigned'(incr)));
  wait (u_tas_mon.rate_cycle == start - 1);
endtask

// Signed step in 2^-16 ns, first seen in tb_ptp_now of cycle H + 2
task automatic ptp_step(longint step);
  /*verilator no_inline_task*/
  longint start;
  regs.write(ADDR_PTP_STEP0, step[31:0]);
  regs.write(ADDR_PTP_STEP1, step[63:32]);
  regs.write(ADDR_PTP_STEP2, step < 0 ? 32'h0000_ffff : 32'h0);
  start = axil.last_write_cycle + 2;
  ptp_seg_base.push_back(ptp_acc(start) + (step <<< 8));
  ptp_seg_incr.push_back(ptp_incr_at(start));
  ptp_seg_start.push_back(start);
  wait (u_tas_mon.step_cycle == start - 2);
endtask

// PTP_NOW0 returns the time of the cycle after its AR handshake
task automatic check_ptp_now(string where);
  /*verilator no_inline_task*/
  logic [31:0] low, middle, high;
  longint expected;
  regs.read(ADDR_PTP_NOW0, low);
  expected = ptp_units(axil.last_read_cycle + 1);
  regs.read(ADDR_PTP_NOW1, middle);
  regs.read(ADDR_PTP_NOW2, high);
  check({middle, low} == expected && high == 32'(expected < 0 ? 16'hffff : 16'h0),
        $sformatf("%s: PTP_NOW reads %04h_%08h_%08h, expected %016h", where, high, middle, low, expected));
endtask

task automatic check_local_now(string where);
  /*verilator no_inline_task*/
  logic [31:0] low, high;
  longint expected;
  regs.read(REG_NOW0, low);
  expected = gg_model_time_at(axil.last_read_cycle + 1);
  regs.read(REG_NOW1, high);
  check({high[7:0], low} == expected[39:0] && high[15:8] == expected[47:40],
        $sformatf("%s: NOW reads %02h_%02h_%08h, expected %012h", where, high[15:8], high[7:0], low,
                  expected[47:0]));
endtask

// First bytes of every frame at the ports
typedef struct {
  longint first_cycle;
  longint last_cycle;
  int port;
  int len;
  bit tuser;
  byte unsigned head[64];
} port_frame_t;

bit frame_capture_on;
port_frame_t captured[2][16][$];
port_frame_t capture_open[2][16];
int capture_len[2][16];
int capture_checked[2][16];

function automatic void capture_port_beat(int side, int port, logic [63:0] data, logic [7:0] keep, logic last,
                                          logic user);
  int count = 8;
  if (capture_len[side][port] == 0) begin
    capture_open[side][port].first_cycle = cycle;
    capture_open[side][port].port = port;
  end
  if (last) begin
    count = 0;
    for (int i = 0; i < 8; i++) if (keep[i]) count = i + 1;
  end
  for (int i = 0; i < count; i++)
    if (capture_len[side][port] + i < 64) capture_open[side][port].head[capture_len[side][port]+i] = data[8*i+:8];
  capture_len[side][port] += count;
  if (last) begin
    capture_open[side][port].last_cycle = cycle;
    capture_open[side][port].len = capture_len[side][port];
    capture_open[side][port].tuser = user;
    captured[side][port].push_back(capture_open[side][port]);
    capture_len[side][port] = 0;
  end
endfunction

always @(posedge clk) begin
  if (!rst_n || in_reset || !frame_capture_on) begin
    for (int p = 0; p < 16; p++) begin
      capture_len[0][p] = 0;
      capture_len[1][p] = 0;
    end
  end else begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rx_tvalid[p] && rx_tready[p] === 1'b1)
        capture_port_beat(0, p, rx_tdata[p], rx_tkeep[p], rx_tlast[p], rx_tuser[p]);
      if (tx_tvalid[p] === 1'b1 && tx_tready[p])
        capture_port_beat(1, p, tx_tdata[p], tx_tkeep[p], tx_tlast[p], tx_tuser[p]);
    end
  end
end

// irq of every cycle while logging is on
bit irq_log_on;
logic irq_log[longint];

always @(posedge clk) if (irq_log_on) irq_log[cycle] = irq;

// PTP event frames and their timestamp entries
typedef struct {
  int port;
  int msg_type;
  int seq_id;
  bit seq_known;
  longint stamp;
  longint last_cycle;
} ts_entry_t;

function automatic gg_frame ptp_frame(int from, longint da, int len, int vid, int msg_type, int seq_id);
  gg_frame frame = make_frame(da, mac_of(from), vid, 0, len, next_tag, 16'h88f7);
  int at = (vid >= 0) ? 18 : 14;
  next_tag++;

  // transportSpecific in the high nibble must not matter
  if (frame.len() > at) frame.data[at] = byte'(8'h10 | msg_type[3:0]);
  if (frame.len() > at + 31) begin
    frame.data[at+30] = byte'(seq_id >> 8);
    frame.data[at+31] = byte'(seq_id);
  end
  return frame;
endfunction

// Offset of the EtherType: behind a VLAN tag at bytes 12 and 13, and behind
// an R-TAG that directly follows the SA or the VLAN tag
function automatic int etype_offset(port_frame_t frame);
  int at = (frame.head[12] == 8'h81 && frame.head[13] == 8'h00) ? 16 : 12;
  if (frame.head[at] == 8'hf1 && frame.head[at+1] == 8'hc1) at += 6;
  return at;
endfunction

// An ingress event is a good PTP frame with messageType below 8. Its
// sequenceId is undefined when the frame is too short to hold it.
function automatic bit ingress_event(port_frame_t frame, output ts_entry_t entry);
  int at = etype_offset(frame);
  entry.port = frame.port;
  entry.msg_type = frame.head[at+2] & 15;
  entry.seq_id = (int'(frame.head[at+32]) << 8) | frame.head[at+33];
  entry.seq_known = frame.len >= at + 34;
  entry.stamp = ptp_units(frame.first_cycle);
  entry.last_cycle = frame.last_cycle;
  return frame.len >= at + 3 && {frame.head[at], frame.head[at+1]} == 16'h88f7 && entry.msg_type < 8 &&
         !frame.tuser && frame.len >= at + 2 && frame.len <= 1518;
endfunction

// An egress event needs the sent EtherType, a messageType below 8 and six beats
function automatic bit egress_event(port_frame_t frame, output ts_entry_t entry);
  int at = etype_offset(frame);
  entry.port = frame.port;
  entry.msg_type = frame.head[at+2] & 15;
  entry.seq_id = (int'(frame.head[at+32]) << 8) | frame.head[at+33];
  entry.seq_known = frame.len >= at + 34;
  entry.stamp = ptp_units(frame.first_cycle);
  entry.last_cycle = frame.last_cycle;
  return frame.len > 40 && {frame.head[at], frame.head[at+1]} == 16'h88f7 && entry.msg_type < 8;
endfunction

// Reports of one cycle enter in ascending port order
function automatic void sort_entries(ref ts_entry_t entries[$]);
  for (int i = 1; i < entries.size(); i++)
    for (int j = i; j > 0; j--) begin
      ts_entry_t a = entries[j-1], b = entries[j];
      if (a.last_cycle > b.last_cycle || (a.last_cycle == b.last_cycle && a.port > b.port)) begin
        entries[j-1] = b;
        entries[j] = a;
      end
    end
endfunction

// Events of the frames captured since the last call
function automatic void new_events(int side, ref ts_entry_t entries[$]);
  entries.delete();
  for (int p = 0; p < NUM_PORTS; p++) begin
    while (capture_checked[side][p] < captured[side][p].size()) begin
      ts_entry_t entry;
      bit is_event;
      if (side == 0) is_event = ingress_event(captured[side][p][capture_checked[side][p]], entry);
      else is_event = egress_event(captured[side][p][capture_checked[side][p]], entry);
      if (is_event) entries.push_back(entry);
      capture_checked[side][p]++;
    end
  end
  sort_entries(entries);
endfunction

task automatic pop_timestamp(int side, output logic [31:0] info, output logic [95:0] stamp);
  /*verilator no_inline_task*/
  logic [15:0] base = side ? ADDR_TS_OUT_INFO : ADDR_TS_IN_INFO;
  regs.read(base, info);
  for (int word = 0; word < 3; word++) regs.read(base + 16'(4 * (word + 1)), stamp[32*word+:32]);
endtask

// Pop and compare one FIFO
task automatic check_fifo(int side, ts_entry_t expected[$], int keep, string where);
  /*verilator no_inline_task*/
  string name = side ? "egress" : "ingress";
  logic [31:0] info;
  logic [95:0] stamp, last_stamp;
  for (int i = 0; i < keep && i < expected.size(); i++) begin
    ts_entry_t entry = expected[i];
    pop_timestamp(side, info, stamp);
    check(info[31] && info[27:24] == 4'(entry.port) && info[19:16] == 4'(entry.msg_type) &&
          (!entry.seq_known || info[15:0] == 16'(entry.seq_id)),
          $sformatf("%s %s entry %0d: INFO %08h, expected port %0d messageType %0d sequenceId %04h", where, name, i,
                    info, entry.port, entry.msg_type, entry.seq_id));
    check(stamp == 96'(entry.stamp),
          $sformatf("%s %s entry %0d (port %0d sequenceId %04h): time %04h_%016h, expected %016h", where, name, i,
                    entry.port, entry.seq_id, stamp[79:64], stamp[63:0], entry.stamp));
    last_stamp = stamp;
  end

  // an empty FIFO reads zero and keeps the TIME words
  pop_timestamp(side, info, stamp);
  check(info == 32'h0, $sformatf("%s %s FIFO: INFO %08h after the expected entries", where, name, info));
  if (expected.size() > 0)
    check(stamp == last_stamp, $sformatf("%s %s FIFO: TIME words changed by a read of the empty FIFO", where, name));
endtask

// gPTP event frames stamped at ingress and egress under a trimmed gPTP rate
task automatic test_ptp_timestamps();
  /*verilator no_inline_task*/
  int fast_ports[5] = '{NUM_PORTS - 5, NUM_PORTS - 4, NUM_PORTS - 3, NUM_PORTS - 2, NUM_PORTS - 1};
  ts_entry_t rx_events[$], tx_events[$];
  logic [31:0] status;
  int seq = 16'h1230;
  bring_up();
  learn_stations(1);
  frame_capture_on = 1'b1;
  set_ptp_incr(32'h0320_0123);
  check_ptp_now("trimmed rate");
  regs.write(REG_IRQ_STATUS, 32'h7f);

  // event and general messages, tagged and untagged, one port at a time
  for (int n = 0; n < 12; n++) begin
    int from = (3 * n) % NUM_PORTS, to = (from + 1 + n % 3) % NUM_PORTS;
    int vid = (n % 2) ? 1 : -1;
    int msg_type = (n % 4 == 3) ? 8 + n % 8 : n % 8;
    send(from, ptp_frame(from, mac_of(to), 60 + 37 * n, vid, msg_type, seq++));
    if (n % 4 == 1) send(from, frame_to(from, mac_of(to), 90, vid));
  end

  // errored and 40-byte event frames
  begin
    gg_frame frame = ptp_frame(0, mac_of(1), 100, -1, 2, seq++);
    frame.tuser = 1'b1;
    send(0, frame);
    send(2, ptp_frame(2, mac_of(3), 40, -1, 1, seq++));
  end
  drain();
  new_events(0, rx_events);
  new_events(1, tx_events);
  $display("round 1: %0d ingress and %0d egress events", rx_events.size(), tx_events.size());
  check(rx_events.size() >= 8 && tx_events.size() >= 7, "too few event frames in round 1");
  regs.read(REG_IRQ_STATUS, status);
  check(status[IRQ_TS_IN_AVAIL] && status[IRQ_TS_OUT_AVAIL],
        $sformatf("IRQ_STATUS %08h with both FIFOs holding entries", status));
  check_fifo(0, rx_events, 16, "round 1");
  check_fifo(1, tx_events, 16, "round 1");

  // AVAIL comes back while a FIFO holds an entry and stays clear once empty
  regs.write(REG_IRQ_STATUS, 32'h0c);
  regs.read(REG_IRQ_STATUS, status);
  check(!status[IRQ_TS_IN_AVAIL] && !status[IRQ_TS_OUT_AVAIL],
        $sformatf("IRQ_STATUS %08h after both FIFOs were emptied and cleared", status));

  // stamps follow a step back of 20 us
  ptp_step(-64'd20_000 * NS + 64'h1_2345);
  check_ptp_now("after a step");

  // equal frames on the fast ports, queued in one cycle, end in one cycle
  for (int round = 0; round < 3; round++) begin
    @(negedge clk);
    foreach (fast_ports[i]) begin
      int from = fast_ports[i], to = fast_ports[(i + 1 + round) % 5];
      send(from, ptp_frame(from, mac_of(to), 64 + 8 * round, round == 1 ? 1 : -1, i, seq++));
    end
    drain();
    new_events(0, rx_events);
    new_events(1, tx_events);
    begin
      int same = 0;
      for (int i = 1; i < rx_events.size(); i++) if (rx_events[i].last_cycle == rx_events[i-1].last_cycle) same++;
      check(same > 0, $sformatf("round %0d: no two event frames ended in one cycle", round + 2));
    end
    check_fifo(0, rx_events, 16, $sformatf("round %0d", round + 2));
    check_fifo(1, tx_events, 16, $sformatf("round %0d", round + 2));
  end

  // a tag inserted or rewritten on egress moves the sent EtherType and the
  // sequenceId by four bytes, and a 40-byte frame grows to six beats
  regs.table_write(TBL_VLAN, 1, vlan_entry(all_ports_mask, all_ports_mask & ~32'h30));
  send(0, ptp_frame(0, mac_of(4), 80, -1, 0, seq++));
  send(1, ptp_frame(1, mac_of(5), 40, -1, 1, seq++));
  send(2, ptp_frame(2, mac_of(4), 100, 1, 2, seq++));
  send(3, ptp_frame(3, mac_of(6), 90, 1, 3, seq++));
  drain();
  new_events(0, rx_events);
  new_events(1, tx_events);
  check(tx_events.size() == 4, $sformatf("%0d of 4 egress events with tags inserted and rewritten",
                                         tx_events.size()));
  check_fifo(0, rx_events, 16, "egress tags");
  check_fifo(1, tx_events, 16, "egress tags");
  check_ptp_now("end");
endtask

// Overflow of both FIFOs
task automatic test_ptp_ts_overflow();
  /*verilator no_inline_task*/
  int fast_ports[5] = '{NUM_PORTS - 5, NUM_PORTS - 4, NUM_PORTS - 3, NUM_PORTS - 2, NUM_PORTS - 1};
  ts_entry_t rx_events[$], tx_events[$];
  logic [31:0] status;
  int seq = 16'h4000;
  bring_up();
  learn_stations(1);
  frame_capture_on = 1'b1;
  regs.write(REG_IRQ_ENABLE, (1 << IRQ_TS_IN_OVF) | (1 << IRQ_TS_OUT_OVF));
  regs.write(REG_IRQ_STATUS, 32'h7f);
  repeat (2) @(posedge clk);
  check(irq === 1'b0, "irq high with every cause cleared");

  // events in VLAN 50, which has no members, are stamped at ingress only
  send(fast_ports[0], ptp_frame(fast_ports[0], mac_of(0), 80, 50, 0, seq++));
  drain();
  regs.read(REG_IRQ_STATUS, status);
  check(status[6:0] == 7'(1 << IRQ_TS_IN_AVAIL), $sformatf("IRQ_STATUS %08h with one ingress entry", status));
  check(irq === 1'b0, "irq high for a cause that is not enabled");

  for (int n = 0; n < 19; n++) begin
    int from = fast_ports[n % 5];
    send(from, ptp_frame(from, mac_of(0), 64 + 16 * (n % 3), 50, n % 8, seq++));
  end
  drain();
  new_events(0, rx_events);
  new_events(1, tx_events);
  check(rx_events.size() == 20 && tx_events.size() == 0,
        $sformatf("%0d ingress and %0d egress events, expected 20 and 0", rx_events.size(), tx_events.size()));
  regs.read(REG_IRQ_STATUS, status);
  check(status[IRQ_TS_IN_OVF] && status[IRQ_TS_IN_AVAIL] && !status[IRQ_TS_OUT_OVF] && !status[IRQ_TS_OUT_AVAIL],
        $sformatf("IRQ_STATUS %08h after 20 ingress events", status));
  check(irq === 1'b1, "irq low with TS_IN_OVF set and enabled");
  check_fifo(0, rx_events, 16, "ingress overflow");

  // the overflow clears, AVAIL stays clear on the empty FIFO, and irq
  // falls in cycle H + 2 after the clear is written in cycle H
  begin
    longint write_cycle, read_cycle;
    irq_log_on = 1'b1;
    write_then_read(REG_IRQ_STATUS, (1 << IRQ_TS_IN_OVF) | (1 << IRQ_TS_IN_AVAIL), REG_IRQ_STATUS, 0, write_cycle,
                    read_cycle, status);
    repeat (4) @(posedge clk);
    irq_log_on = 1'b0;
    check(status[6:0] == 7'h0, $sformatf("IRQ_STATUS %08h after the ingress causes were cleared", status));
    check(irq_log[write_cycle+1] === 1'b1 && irq_log[write_cycle+2] === 1'b0,
          $sformatf("irq %b %b in the two cycles after the clear", irq_log[write_cycle+1], irq_log[write_cycle+2]));
  end

  // two broadcast events give an egress report on every other port
  send(fast_ports[1], ptp_frame(fast_ports[1], 48'hff_ff_ff_ff_ff_ff, 70, -1, 3, seq++));
  send(fast_ports[1], ptp_frame(fast_ports[1], 48'hff_ff_ff_ff_ff_ff, 90, 1, 1, seq++));
  drain();
  new_events(0, rx_events);
  new_events(1, tx_events);
  check(tx_events.size() == 2 * (NUM_PORTS - 1), $sformatf("%0d egress events", tx_events.size()));
  regs.read(REG_IRQ_STATUS, status);
  check(status[IRQ_TS_OUT_OVF] == (tx_events.size() > 16) && !status[IRQ_TS_IN_OVF] && status[IRQ_TS_IN_AVAIL],
        $sformatf("IRQ_STATUS %08h after %0d egress events", status, tx_events.size()));
  check(irq === (tx_events.size() > 16), $sformatf("irq %b after the egress burst", irq));

  // AVAIL is set again at once while entries remain
  regs.write(REG_IRQ_STATUS, 1 << IRQ_TS_OUT_AVAIL);
  regs.read(REG_IRQ_STATUS, status);
  check(status[IRQ_TS_OUT_AVAIL], "TS_OUT_AVAIL stayed clear with entries in the egress FIFO");
  check_fifo(1, tx_events, 16, "egress overflow");
  check_fifo(0, rx_events, 16, "after the egress burst");
  regs.write(REG_IRQ_STATUS, 32'h7f);
  repeat (2) @(posedge clk);
  check(irq === 1'b0, "irq still high after every cause was cleared");
endtask

// FDB aging against our own copy of the visit order. Each tick visits the
// next set, and a learned entry goes at the second visit of its set after its
// last refresh. The reference model does not age, so every removal we predict
// is handed to it as a write of an empty entry in the cycle of the visit.
typedef struct {
  longint mac;
  int port;
  int set;
  bit valid;
  bit hit;
  longint removed_cycle;
} aged_station_t;

aged_station_t aged_stations[$];
longint aging_start;
longint aging_period;
localparam int AGING_MARGIN = 150;

function automatic int aged_index(longint mac);
  foreach (aged_stations[i]) if (aged_stations[i].mac == mac) return i;
  return -1;
endfunction

function automatic void track_station(longint mac, int port, bit hit);
  aged_station_t station;
  station.mac = mac;
  station.port = port;
  station.set = gg_model_fdb_set(mac, 1);
  station.valid = 1'b1;
  station.hit = hit;
  station.removed_cycle = -1;
  foreach (aged_stations[i])
    check(aged_stations[i].set != station.set, $sformatf("stations %012h and %012h share FDB set %0d",
                                                        aged_stations[i].mac, mac, station.set));
  aged_stations.push_back(station);
endfunction

function automatic longint visit_cycle(int set, int round);
  return aging_start + (longint'(set) + longint'(FDB_SETS) * round) * aging_period;
endfunction

task automatic aging_shadow();
  /*verilator no_inline_task*/
  for (longint tick = 0;; tick++) begin
    int set = int'(tick % FDB_SETS);
    longint at = aging_start + tick * aging_period;
    int found = -1;
    foreach (aged_stations[i]) if (aged_stations[i].set == set) found = i;
    if (found < 0) continue;
    while (cycle < at) @(posedge clk);
    if (!aged_stations[found].valid) continue;
    if (aged_stations[found].hit) begin
      aged_stations[found].hit = 1'b0;
    end else begin
      commit_t commit;
      aged_stations[found].valid = 1'b0;
      aged_stations[found].removed_cycle = at;
      commit.due = cycle;
      commit.table_id = TBL_FDB;
      commit.index = set * FDB_WAYS;
      commit.data = '0;
      commit_queue.push_back(commit);
    end
  end
endtask

// No tracked set visited around this window
function automatic bit aging_clear(longint at, int room);
  longint round = longint'(FDB_SETS) * aging_period;
  foreach (aged_stations[i]) begin
    longint offset = (at - visit_cycle(aged_stations[i].set, 0)) % round;
    if (offset < 0) offset += round;
    if (offset < AGING_MARGIN || offset > round - room - AGING_MARGIN) return 0;
  end
  return 1;
endfunction

task automatic wait_aging_clear(int room);
  /*verilator no_inline_task*/
  while (!aging_clear(cycle, room)) @(posedge clk);
endtask

// Frame from a tracked station, clear of visits
task automatic send_clear(int from, longint da);
  /*verilator no_inline_task*/
  int index = aged_index(mac_of(from));
  wait_aging_clear(400);
  send(from, frame_to(from, da, 64 + 4 * (next_tag % 9)));
  while (!rx_drv[from].idle()) @(posedge clk);
  repeat (60) @(posedge clk);
  if (index >= 0) begin
    aged_stations[index].valid = 1'b1;
    aged_stations[index].hit = 1'b1;
  end
endtask

task automatic check_fdb_entry(longint mac, string where);
  /*verilator no_inline_task*/
  int index = aged_index(mac);
  aged_station_t station = aged_stations[index];
  bit [255:0] entry;
  wait_aging_clear(200);
  regs.table_read(TBL_FDB, station.set * FDB_WAYS, entry);
  if (station.valid)
    check(entry[60] && entry[47:0] == mac[47:0] && entry[59:48] == 12'd1 && !entry[61] && entry[62] == station.hit &&
          entry[79:64] == 16'(1 << station.port) && entry[83:80] == 4'(station.port),
          $sformatf("%s: FDB entry of %012h reads %021h, expected hit %0d port %0d", where, mac, entry[83:0],
                    station.hit, station.port));
  else
    check(!entry[60], $sformatf("%s: FDB entry of %012h still valid (%021h)", where, mac, entry[83:0]));
endtask

task automatic test_fdb_aging();
  /*verilator no_inline_task*/
  int sender = NUM_PORTS - 5, passive = 0, active = 1, soft_port = 3;
  longint soft_mac = mac_of(20);
  longint round;
  bit [255:0] entry;
  bring_up();
  learn_stations();
  for (int p = 0; p < NUM_PORTS; p++) track_station(mac_of(p), p, 1'b1);

  // a learned-kind entry written by software with its hit bit clear
  entry = fdb_entry(soft_mac, 1, 1 << soft_port, 1'b0, soft_port);
  entry[62] = 1'b0;
  regs.table_write(TBL_FDB, gg_model_fdb_set(soft_mac, 1) * FDB_WAYS, entry);
  track_station(soft_mac, soft_port, 1'b0);

  aging_period = 4;
  round = longint'(FDB_SETS) * aging_period;
  regs.write(REG_AGE_PERIOD, 32'(aging_period));
  aging_start = axil.last_write_cycle + 1;
  fork
    aging_shadow();
  join_none

  // before the first visits every entry forwards
  send_clear(sender, soft_mac);
  send_clear(sender, mac_of(passive));
  check_fdb_entry(soft_mac, "before the first visit");

  // first visit
  wait_aging_clear(round / 2);
  while (cycle < visit_cycle(aged_stations[aged_index(soft_mac)].set, 0) + AGING_MARGIN) @(posedge clk);
  wait_aging_clear(400);
  check_fdb_entry(soft_mac, "after the first visit");
  check_fdb_entry(mac_of(passive), "after the first visit");
  send_clear(sender, soft_mac);
  send_clear(active, mac_of(passive));

  // second visit of the passive station
  begin
    int set = aged_stations[aged_index(mac_of(passive))].set;
    longint second = visit_cycle(set, 1);
    while (cycle < second - 3 * AGING_MARGIN) @(posedge clk);
    regs.table_read(TBL_FDB, set * FDB_WAYS, entry);
    check(entry[60] && axil.last_write_cycle < second - AGING_MARGIN,
          $sformatf("passive station's entry %021h, read in cycle %0d, its second visit is due in %0d", entry[83:0],
                    axil.last_write_cycle, second));
    while (cycle < second + AGING_MARGIN) @(posedge clk);
    regs.table_read(TBL_FDB, set * FDB_WAYS, entry);
    check(!entry[60], $sformatf("passive station's entry %021h still valid after its second visit", entry[83:0]));
  end
  check_fdb_entry(mac_of(active), "after the passive station aged");
  send_clear(sender, mac_of(passive));
  send_clear(sender, mac_of(active));

  // active station over three rounds
  send_clear(passive, mac_of(sender));
  send_clear(sender, mac_of(passive));
  for (int n = 0; n < 6; n++) begin
    repeat (round / 2) @(posedge clk);
    send_clear(active, mac_of(sender));
  end
  check_fdb_entry(mac_of(active), "after three rounds");
  send_clear(sender, mac_of(active));
  send_clear(sender, mac_of(soft_port));
  begin
    int removed = 0;
    foreach (aged_stations[i]) if (aged_stations[i].removed_cycle >= 0) removed++;
    $display("aging: %0d of %0d tracked entries removed, passive station at cycle %0d", removed,
             aged_stations.size(), aged_stations[aged_index(mac_of(passive))].removed_cycle);
    check(aged_stations[aged_index(mac_of(active))].removed_cycle < 0, "the active station was aged out");
    check(removed >= NUM_PORTS - 2, $sformatf("only %0d entries aged out", removed));
  end
endtask

// A write and a read of the random master, the read offered lag cycles after
// the write. Returns the write cycle H, one before BVALID rises, and the cycle
// before the read is performed, three before RVALID rises.
gg_axil_rand time_bus;

task automatic write_then_read(logic [15:0] write_addr, logic [31:0] data, logic [15:0] read_addr, int lag,
                               output longint write_cycle, output longint read_cycle, output logic [31:0] value);
  /*verilator no_inline_task*/
  int first_write, first_read;
  if (time_bus == null) begin
    time_bus = new(axil_if);
    fork
      time_bus.run();
    join_none
  end
  time_bus.aw_delay = 0;
  time_bus.w_delay = 0;
  time_bus.ar_delay = 0;
  time_bus.bready_percent = 100;
  time_bus.rready_percent = 100;
  first_write = time_bus.writes.size();
  first_read = time_bus.reads.size();
  @(posedge clk);
  time_bus.active = 1'b1;
  time_bus.write(write_addr, data);
  time_bus.offer_now();
  repeat (lag) @(posedge clk);
  time_bus.read(read_addr);
  time_bus.offer_now();
  while (!time_bus.done()) @(posedge clk);
  time_bus.release_bus();
  @(posedge clk);
  write_cycle = time_bus.writes[first_write].valid_cycle - 1;
  read_cycle = time_bus.reads[first_read].valid_cycle - 3;
  value = time_bus.reads[first_read].rdata;
  check(time_bus.writes[first_write].resp == 2'b00 && time_bus.reads[first_read].resp == 2'b00,
        $sformatf("write of %04h or read of %04h failed", write_addr, read_addr));
endtask

// Frames whose last beat lands in a chosen cycle. A frame queued at the
// falling edge of an idle fast port ends a fixed number of cycles later.
int end_delay[16];

task automatic measure_end_delay(int port, longint da, int len, int vid, int pcp);
  /*verilator no_inline_task*/
  longint queued;
  int ends = rx_end_cycles[port].size();
  @(negedge clk);
  queued = cycle;
  send(port, frame_to(port, da, len, vid, pcp));
  while (rx_end_cycles[port].size() == ends) @(posedge clk);
  end_delay[port] = int'(rx_end_cycles[port][ends] - queued);
endtask

task automatic send_frame_ending_at(int port, longint end_cycle, gg_frame frame);
  /*verilator no_inline_task*/
  while (cycle < end_cycle - end_delay[port]) @(negedge clk);
  check(cycle == end_cycle - end_delay[port], $sformatf("port %0d: too late to end a frame in cycle %0d", port,
                                                        end_cycle));
  send(port, frame);
endtask

task automatic send_ending_at(int port, longint end_cycle, longint da, int len, int vid, int pcp);
  /*verilator no_inline_task*/
  send_frame_ending_at(port, end_cycle, frame_to(port, da, len, vid, pcp));
endtask

// The state the reference model applies to a stream gate, handed over after
// the frames that end in the cycle before the gate shows it
task automatic model_gate_state_at(int gate, longint shown_cycle, int state);
  /*verilator no_inline_task*/
  commit_t commit;
  while (cycle < shown_cycle - 8) @(posedge clk);
  commit.due = shown_cycle - 1;
  commit.table_id = TBL_SGATE;
  commit.index = gate;
  commit.data = sgate_entry(state);
  commit_queue.push_back(commit);
endtask

// Rate trims, steps and gates on gPTP time
task automatic test_ptp_gates();
  /*verilator no_inline_task*/
  int fast[4] = '{NUM_PORTS - 5, NUM_PORTS - 4, NUM_PORTS - 3, NUM_PORTS - 2};
  int to = 2, tas_port = 3, gate = 7, handle = 9, pcp = 3;
  longint write_cycle, read_cycle, expected;
  logic [31:0] value;
  int local_incrs[3] = '{32'h0320_0abc, 32'h031f_f000, 32'h0320_0000};
  int ptp_incrs[2] = '{32'h0328_0000, 32'h0320_4321};
  bring_up();
  learn_stations(1);
  frame_capture_on = 1'b1;

  // local time: a read performed in H + 1 still grows by the old increment
  for (int n = 0; n < 3; n++) begin
    write_then_read(REG_TIME_INCR, local_incrs[n], REG_NOW0, n % 2, write_cycle, read_cycle, value);
    gg_model_set_incr(write_cycle + 1, local_incrs[n], TIME_INCR_FRAC);
    regs.time_incr = local_incrs[n];
    expected = gg_model_time_at(read_cycle + 1);
    check(value == expected[31:0], $sformatf("NOW0 %08h with AR %0d cycles after TIME_INCR, expected %08h", value,
                                             read_cycle - write_cycle, expected[31:0]));
    check_local_now("after a local time trim");
  end

  // gPTP rate
  foreach (ptp_incrs[n]) begin
    write_then_read(ADDR_PTP_INCR, ptp_incrs[n], ADDR_PTP_NOW0, n, write_cycle, read_cycle, value);
    ptp_seg_base.push_back(ptp_acc(write_cycle + 1));
    ptp_seg_start.push_back(write_cycle + 1);
    ptp_seg_incr.push_back(longint'(unsigned'(ptp_incrs[n])));
    expected = ptp_units(read_cycle + 1);
    check(value == expected[31:0], $sformatf("PTP_NOW0 %08h with AR %0d cycles after PTP_INCR, expected %08h",
                                             value, read_cycle - write_cycle, expected[31:0]));
    check_ptp_now("after a gPTP rate trim");
  end

  // gPTP steps: forward 1.5 ms, back 1.25 us, forward 0.75 ms; tb_ptp_now
  // first includes a step in cycle H + 2
  begin
    longint steps[3] = '{64'd1_500_000 * NS + 64'h1234, -64'd1_250 * NS, 64'd750_000 * NS};
    foreach (steps[n]) begin
      longint start;
      regs.write(ADDR_PTP_STEP0, steps[n][31:0]);
      regs.write(ADDR_PTP_STEP1, steps[n][63:32]);
      write_then_read(ADDR_PTP_STEP2, steps[n] < 0 ? 32'h0000_ffff : 32'h0, ADDR_PTP_NOW0, n % 2, write_cycle,
                      read_cycle, value);
      start = write_cycle + 2;
      ptp_seg_base.push_back(ptp_acc(start) + (steps[n] <<< 8));
      ptp_seg_incr.push_back(ptp_incr_at(start));
      ptp_seg_start.push_back(start);
      expected = ptp_units(read_cycle + 1);
      check(value == expected[31:0], $sformatf("PTP_NOW0 %08h with AR %0d cycles after a step, expected %08h", value,
                                               read_cycle - write_cycle, expected[31:0]));
      check_ptp_now("after a gPTP step");
    end
  end

  // stream gate on the stepped time: closed 3 us, open 4 us, 7 us cycle
  begin
    longint base_ns, boundary_ns[4], shown[4];
    int states[4] = '{0, 1, 0, 1};
    int hits[4][4];
    // stopped and open first, so that the gate shows the same state to the
    // reference model until the list starts
    regs.table_write(TBL_SGATE, gate, sgate_entry(1));
    regs.table_write(TBL_SGATE_GCL, gate * 16, sgate_gcl_entry(0, 3000));
    regs.table_write(TBL_SGATE_GCL, gate * 16 + 1, sgate_gcl_entry(1, 4000));
    regs.table_write(TBL_FILTER, handle, filter_entry(-1) | (256'(1) << 16) | (256'(gate) << 17));
    regs.table_write(TBL_STREAM_TCAM, 0, stream_entry(mac_of(to), 1, pcp, handle));
    foreach (fast[i]) measure_end_delay(fast[i], mac_of(to), 64, 1, pcp);
    drain(20000);
    base_ns = (ptp_whole_ns(cycle) / 1000) * 1000 + 20_000;
    regs.table_write(TBL_SGATE, gate, sgate_list_entry(1, 2, 7000, base_ns));

    // the list starts at the base, and each entry shows two cycles after
    // gPTP time reaches its start
    foreach (boundary_ns[k]) begin
      boundary_ns[k] = base_ns + (k == 0 ? 0 : (k == 1 ? 3000 : (k == 2 ? 7000 : 10000)));
      shown[k] = ptp_cycle_reaching(boundary_ns[k], cycle) + 2;
    end
    $display("stream gate boundaries shown in cycles %0d, %0d, %0d, %0d", shown[0], shown[1], shown[2], shown[3]);
    fork
      foreach (shown[k]) model_gate_state_at(gate, shown[k], states[k]);
    join_none

    // frames around each boundary
    foreach (shown[k]) begin
      foreach (fast[i]) begin
        automatic int port = fast[i];
        automatic longint at = shown[k] - 2 + i;
        fork
          send_ending_at(port, at, mac_of(to), 64, 1, pcp);
        join_none
      end
      while (cycle < shown[k] + 8) @(posedge clk);
    end
    drain(20000);
    foreach (shown[k])
      foreach (fast[i])
        foreach (rx_end_cycles[fast[i]][j]) if (rx_end_cycles[fast[i]][j] - shown[k] == i - 2) hits[k][i]++;
    for (int k = 0; k < 4; k++)
      check(hits[k][1] > 0 && hits[k][2] > 0,
            $sformatf("boundary %0d: no frame ended right before or right at cycle %0d", k, shown[k]));
  end

  // time-aware gate on the stepped time: every class closed for 4 us, then
  // class 2 open for 6 us, 10 us cycle
  begin
    longint base_ns, open_cycle, close_ns;
    int tags[$];
    regs.table_write(TBL_TAS, tas_port, tas_entry(0, 10_000, 2, 8'h00, 1'b0));
    regs.table_write(TBL_TAS_GCL, tas_port * 64, tas_gcl_entry(8'h00, 4000));
    regs.table_write(TBL_TAS_GCL, tas_port * 64 + 1, tas_gcl_entry(8'h04, 6000));
    for (int n = 0; n < 6; n++) begin
      int tag;
      send(fast[n % 4], tagged_frame(fast[n % 4], mac_of(tas_port), 200 + 20 * n, 1, 2, tag));
      tags.push_back(tag);
    end
    repeat (600) @(posedge clk);
    check(captured[1][tas_port].size() == 0, "frames left the time-aware gate port while every gate was closed");
    base_ns = (ptp_whole_ns(cycle) / 1000) * 1000 + 20_000;
    regs.table_write(TBL_TAS, tas_port, tas_entry(base_ns, 10_000, 2, 8'h00, 1'b1));
    open_cycle = ptp_cycle_reaching(base_ns + 4000, cycle);
    close_ns = base_ns + 10_000;
    drain(40000);
    check(captured[1][tas_port].size() == 6, $sformatf("%0d of 6 frames through the time-aware gate",
                                                       captured[1][tas_port].size()));
    foreach (captured[1][tas_port][i]) begin
      port_frame_t frame = captured[1][tas_port][i];
      longint start_ns = ptp_whole_ns(frame.first_cycle);
      longint offset = (start_ns - base_ns) % 10_000;
      check(start_ns >= base_ns + 4000 && offset >= 4000,
            $sformatf("frame %0d starts %0d ns into the gate cycle, in the closed entry", i, offset));
      if (i == 0) begin
        $display("time-aware gate: opens in cycle %0d, first frame starts %0d cycles later", open_cycle,
                 frame.first_cycle - open_cycle);
        // the new entry is judged from 5 cycles after gPTP time reaches its
        // start, and an idle port starts within 16 cycles of the commit
        check(frame.first_cycle >= open_cycle && frame.first_cycle <= open_cycle + 21,
              $sformatf("first frame starts %0d cycles after the gate opens", frame.first_cycle - open_cycle));
      end
    end
  end
endtask

// A pop of a full ingress FIFO in the cycle a report is written does not
// make room for it, and a pop one cycle earlier does
task automatic test_ptp_ts_full_pop();
  /*verilator no_inline_task*/
  int port = NUM_PORTS - 5;
  int seq = 16'h6000;
  ts_entry_t events[$];
  logic [31:0] status;
  bring_up();
  learn_stations(1);
  frame_capture_on = 1'b1;
  measure_end_delay(port, mac_of(0), 64, 50, 0);
  drain(20000);
  new_events(0, events);
  if (time_bus == null) begin
    time_bus = new(axil_if);
    fork
      time_bus.run();
    join_none
  end
  time_bus.ar_delay = 0;
  time_bus.rready_percent = 100;

  for (int round = 0; round < 2; round++) begin
    bit room = (round == 1);
    longint last_cycle;
    int first_read;
    logic [31:0] info;
    ts_entry_t kept[$];
    regs.write(REG_IRQ_STATUS, 32'h7f);

    // sixteen events fill the FIFO
    for (int n = 0; n < 16; n++) send(port, ptp_frame(port, mac_of(0), 64, 50, n % 8, seq++));
    drain(20000);

    // the seventeenth is reported in cycle L + 1 and written in L + 2, and
    // the pop is performed in L + 2 or, to make room, in L + 1
    last_cycle = cycle + 200;
    fork
      send_frame_ending_at(port, last_cycle, ptp_frame(port, mac_of(0), 64, 50, 5, seq++));
    join_none
    while (cycle < last_cycle - (room ? 1 : 0)) @(posedge clk);
    first_read = time_bus.reads.size();
    time_bus.active = 1'b1;
    time_bus.read(ADDR_TS_IN_INFO);
    time_bus.offer_now();
    while (!time_bus.done()) @(posedge clk);
    time_bus.release_bus();
    drain(20000);
    new_events(0, events);
    check(events.size() == 17 && events[16].last_cycle == last_cycle,
          $sformatf("round %0d: %0d events, the last one ending %0d cycles off", round, events.size(),
                    events[events.size()-1].last_cycle - last_cycle));
    check(time_bus.reads[first_read].valid_cycle - 2 == last_cycle + (room ? 1 : 2),
          $sformatf("round %0d: pop performed in cycle L + %0d", round,
                    time_bus.reads[first_read].valid_cycle - 2 - last_cycle));
    info = time_bus.reads[first_read].rdata;
    check(info[31] && info[15:0] == 16'(events[0].seq_id),
          $sformatf("round %0d: timed pop returned %08h, expected sequenceId %04h", round, info, events[0].seq_id));

    // the first entry was popped, the seventeenth is kept only with room
    for (int i = 1; i < (room ? 17 : 16); i++) kept.push_back(events[i]);
    regs.read(REG_IRQ_STATUS, status);
    check(status[IRQ_TS_IN_OVF] == !room, $sformatf("round %0d: IRQ_STATUS %08h", round, status));
    check_fifo(0, kept, 16, $sformatf("round %0d", round));
  end
endtask

function automatic bit is_feature_test(string name);
  return name == "ptp_timestamps" || name == "ptp_ts_overflow" || name == "fdb_aging" ||
         name == "ptp_gates" || name == "ptp_ts_full_pop";
endfunction

task automatic run_feature_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "ptp_timestamps": test_ptp_timestamps();
    "ptp_ts_overflow": test_ptp_ts_overflow();
    "fdb_aging": test_fdb_aging();
    "ptp_gates": test_ptp_gates();
    "ptp_ts_full_pop": test_ptp_ts_full_pop();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
