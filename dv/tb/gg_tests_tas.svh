// Time-aware gate tests of tb_top

// A 1 Gb/s port under a gate list, fed from 10 Gb/s ports
localparam int TAS_PORT = 1;
localparam int TAS_ENTRIES = 64;

// A new entry is judged in commits 5 cycles after gPTP time reaches it, and
// an idle port starts the frame within 16 cycles of the commit.
localparam int TAS_OPEN_START_CYCLES = 5 + 16;

// Between frames of a class that never closes, a commit near an entry change
// can wait 29 cycles, and the first beat follows within 16.
localparam int TAS_GAP_CYCLES = 29 + 16;

function automatic int tas_source(int tclass);
  return NUM_PORTS - 5 + tclass % 4;
endfunction

// A frame of one class to the gated port, tagged in VLAN 1 with its class as
// PCP. The egress port strips the tag, so it is sent 4 bytes shorter.
task automatic tas_send(int tclass, int len, output int tag);
  /*verilator no_inline_task*/
  int from = tas_source(tclass);
  send(from, tagged_frame(from, mac_of(TAS_PORT), len, 1, tclass, tag));
  u_tas_mon.name_class(tag, tclass);
endtask

task automatic tas_program(int port, longint base_ns, longint cycle_ns, int gates[],
                           longint intervals_ns[]);
  /*verilator no_inline_task*/
  for (int n = 0; n < gates.size(); n++)
    regs.table_write(TBL_TAS_GCL, port * TAS_ENTRIES + n, tas_gcl_entry(gates[n], intervals_ns[n]));
  regs.table_write(TBL_TAS, port, tas_entry(base_ns, cycle_ns, gates.size(), 8'hff, 1'b1));
endtask

// A base time on a whole microsecond, some time ahead
function automatic longint tas_base_after(longint ahead_ns);
  return longint'($floor(ptp_ns(cycle) / 1000.0)) * 1000 + ahead_ns;
endfunction

// A paced MAC takes beats at line rate, as one without a deep FIFO must for
// the gates to hold on the wire.
task automatic tas_bring_up(bit paced);
  /*verilator no_inline_task*/
  bring_up();
  learn_stations(1);
  capture_on = 1'b1;
  if (paced) begin
    pace_on[TAS_PORT] = 1'b1;
    fork
      pace_mac(TAS_PORT);
    join_none
  end
endtask

// Start of the gate cycle that holds a gPTP time
function automatic longint tas_cycle_start(longint base_ns, longint cycle_ns, real at_ns);
  return base_ns + longint'($floor((at_ns - base_ns) / cycle_ns)) * cycle_ns;
endfunction

// The copy that the switch dropped is taken out of the model's class queue
task automatic tas_withdraw(int port, int tclass, int tag);
  /*verilator no_inline_task*/
  longint serial, elig;
  int in_port;
  gg_model_tx_head(port, tclass * 16, serial, elig, in_port);
  check(serial >= 0 && in_port == tas_source(tclass), $sformatf(
        "port %0d: the dropped class %0d frame is not at the head of its queue in the model",
        port,
        tclass
        ));
  if (serial >= 0) gg_model_tx_pop(port, tclass * 16);
  $display("class %0d frame with payload tag %08h withdrawn from the model", tclass, tag);
endtask

task automatic tas_check_gate_drops(int port, longint frames, longint octets, output longint count);
  /*verilator no_inline_task*/
  longint bytes;
  regs.snapshot();
  regs.port_counter(port, CNT_TX_GATE_DROP, count, bytes);
  check(count == frames && bytes == octets, $sformatf(
        "port %0d: TX_GATE_DROP reads %0d frames, %0d octets, expected %0d, %0d",
        port,
        count,
        bytes,
        frames,
        octets
        ));
endtask

function automatic int tas_class_of(int tag);
  return u_tas_mon.test_class.exists(tag) ? u_tas_mon.test_class[tag] : -1;
endfunction

// The first frame of a class that waited for its window starts within the bound
task automatic tas_check_open_start(int tag, real open_ns);
  /*verilator no_inline_task*/
  int index = find_seen(1, TAS_PORT, tag);
  longint open_cycle = reset_release_cycle + TIME_ZERO_DELAY + longint'($ceil(open_ns / 3.125));
  longint delay;
  check(index >= 0, "first frame of the opening window never sent");
  if (index < 0) return;
  delay = tx_seen[TAS_PORT][index].first_cycle - open_cycle;
  check(delay >= 0 && delay <= TAS_OPEN_START_CYCLES, $sformatf(
        "first frame starts %0d cycles after its window opens, bound %0d",
        delay,
        TAS_OPEN_START_CYCLES
        ));
  $display("first frame of the opening window starts %0d cycles after it opens", delay);
endtask

// Four 8 us entries. Class 0 is open in all of them, so its gate never
// closes, and 1,518-byte frames (12.3 us) run across entries and cycle
// boundaries. Class 1 closes after entry 2 and class 7 is open in entries 1
// and 3 only.
task automatic test_tas_long_open_span();
  /*verilator no_inline_task*/
  int gates[4] = '{8'h03, 8'h83, 8'h03, 8'h81};
  longint intervals[4] = '{8000, 8000, 8000, 8000};
  longint base_ns, cycle_ns = 32_000;
  int tag, last_class0 = -1;
  tas_bring_up(1'b1);
  base_ns = tas_base_after(10_000);
  tas_program(TAS_PORT, base_ns, cycle_ns, gates, intervals);
  wait_ptp(base_ns + 1000.0);

  for (int n = 0; n < 8; n++) tas_send(0, 1518, tag);
  for (int n = 0; n < 3; n++) tas_send(1, 1518, tag);
  for (int n = 0; n < 6; n++) tas_send(7, 300, tag);
  drain();

  // the port never idles while class 0 frames wait
  check(tx_seen[TAS_PORT].size() == 17, $sformatf("%0d of 17 frames sent", tx_seen[TAS_PORT].size()
        ));
  for (int i = 0; i < tx_seen[TAS_PORT].size(); i++)
    if (tas_class_of(tx_seen[TAS_PORT][i].tag) == 0) last_class0 = i;
  for (int i = 1; i <= last_class0; i++) begin
    seen_frame_t previous = tx_seen[TAS_PORT][i-1];
    real idle = tx_seen[TAS_PORT][i].first_cycle - previous.first_cycle - wire_cycles(
        TAS_PORT, previous.len
    );
    check(idle <= TAS_GAP_CYCLES, $sformatf(
          "port idle for %0.1f cycles before frame %0d with class 0 waiting", idle, i));
  end
  check(u_tas_mon.over_entry_edge[TAS_PORT][0] > 0,
        "no class 0 frame ran across an entry boundary");
  check(u_tas_mon.over_cycle_edge[TAS_PORT][0] > 0, "no class 0 frame ran across a cycle boundary");
  check(u_tas_mon.frames_judged[TAS_PORT] == 17, $sformatf(
        "gate monitor judged %0d of 17 frames", u_tas_mon.frames_judged[TAS_PORT]));
  $display("class 0 frames across an entry boundary %0d, across a cycle boundary %0d",
           u_tas_mon.over_entry_edge[TAS_PORT][0], u_tas_mon.over_cycle_edge[TAS_PORT][0]);
endtask

// Class 0 has a 20 us window, then class 7 has 20 us. Two 1,000-byte class 0
// frames wait for the window. The MAC stalls from the first beat of the
// first one until past the latest start of the second, which must then be
// dropped, counted, and leave class 7 its window.
task automatic test_tas_late_drop();
  /*verilator no_inline_task*/
  int gates[2] = '{8'h01, 8'h80};
  longint intervals[2] = '{20_000, 20_000};
  longint base_ns, cycle_ns = 40_000, window_ns;
  real latest_ns, start_ns;
  int first_tag, late_tag, tags[3];
  longint dropped;
  tas_bring_up(1'b0);
  base_ns = tas_base_after(10_000);
  tas_program(TAS_PORT, base_ns, cycle_ns, gates, intervals);

  // queue both class 0 frames while class 0 is closed
  wait_ptp(base_ns + 21_000.0);
  tas_send(0, 1000, first_tag);
  tas_send(0, 1000, late_tag);
  window_ns = base_ns + cycle_ns;
  latest_ns = window_ns + 20_000.0 - (1000 + 4 + 24) * 8.0;

  // stall from the first beat of the first frame until past the second one's latest start
  while (!(tx_tvalid[TAS_PORT] === 1'b1 && tx_tready[TAS_PORT])) @(posedge clk);
  start_ns = ptp_ns(cycle);
  tx_mon[TAS_PORT].backpressure = 100;
  check(start_ns >= window_ns && start_ns < window_ns + 1000.0, $sformatf(
        "first class 0 frame starts at %0.1f ns into the cycle", start_ns - window_ns));
  for (int n = 0; n < 3; n++) tas_send(7, 200, tags[n]);
  wait_ptp(latest_ns + 1200.0);
  tx_mon[TAS_PORT].backpressure = 0;

  // class 7 in its own window of the same cycle
  wait_ptp(window_ns + 40_000.0);
  tas_check_gate_drops(TAS_PORT, 1, 1000, dropped);
  check(find_seen(1, TAS_PORT, late_tag) < 0, "the late class 0 frame was sent");
  if (dropped == 1 && find_seen(1, TAS_PORT, late_tag) < 0) tas_withdraw(TAS_PORT, 0, late_tag);
  tas_check_open_start(tags[0], window_ns + 20_000.0);
  for (int n = 1; n < 3; n++)
    check(find_seen(1, TAS_PORT, tags[n]) >= 0, $sformatf("class 7 frame %0d not sent", n));
endtask

// Class 3 has a 20 us window, and the next entry opens only class 7 for
// 20 us. A 1,518-byte class 3 frame stalls in the MAC until just after the
// latest start of a 100-byte class 3 frame behind it, near the end of the
// window. The short frame is dropped, and class 7 starts once its window
// opens.
task automatic test_tas_protected_window();
  /*verilator no_inline_task*/
  int gates[3] = '{8'h08, 8'h80, 8'h77};
  longint intervals[3] = '{20_000, 20_000, 10_000};
  longint base_ns, cycle_ns = 50_000, window_ns;
  real latest_ns, open_ns;
  int long_tag, short_tag, tags[3];
  longint dropped;
  tas_bring_up(1'b0);
  base_ns = tas_base_after(10_000);
  tas_program(TAS_PORT, base_ns, cycle_ns, gates, intervals);

  wait_ptp(base_ns + 41_000.0);
  tas_send(3, 1518, long_tag);
  tas_send(3, 100, short_tag);
  window_ns = base_ns + cycle_ns;
  latest_ns = window_ns + 20_000.0 - (100 + 4 + 24) * 8.0;
  open_ns   = window_ns + 20_000.0;

  while (!(tx_tvalid[TAS_PORT] === 1'b1 && tx_tready[TAS_PORT])) @(posedge clk);
  check(ptp_ns(cycle) >= window_ns && ptp_ns(cycle) < window_ns + 1000.0, $sformatf(
        "long class 3 frame starts at %0.1f ns into the cycle", ptp_ns(cycle) - window_ns));
  tx_mon[TAS_PORT].backpressure = 100;
  for (int n = 0; n < 3; n++) tas_send(7, 500, tags[n]);
  wait_ptp(latest_ns + 100.0);
  tx_mon[TAS_PORT].backpressure = 0;

  wait_ptp(open_ns + 20_000.0);
  tas_check_gate_drops(TAS_PORT, 1, 100, dropped);
  check(find_seen(1, TAS_PORT, short_tag) < 0, "the late class 3 frame was sent");
  if (dropped == 1 && find_seen(1, TAS_PORT, short_tag) < 0) tas_withdraw(TAS_PORT, 3, short_tag);
  tas_check_open_start(tags[0], open_ns);
  for (int n = 1; n < 3; n++)
    check(find_seen(1, TAS_PORT, tags[n]) >= 0, $sformatf("class 7 frame %0d not sent", n));
endtask

// Every class loaded under a list of four 6 us entries. A new list is
// written into the admin bank and takes over at a cycle boundary of the
// old one, 20 to 44 us later, while frames of all eight classes wait.
task automatic test_tas_admin_swap();
  /*verilator no_inline_task*/
  int gates_old[4] = '{8'h0f, 8'hf0, 8'h55, 8'haa};
  longint intervals_old[4] = '{6000, 6000, 6000, 6000};
  int gates_new[3] = '{8'hc3, 8'h3c, 8'hff};
  longint intervals_new[3] = '{10_000, 10_000, 4000};
  longint base_ns, cycle_ns = 24_000, swap_ns, new_cycle_ns = 24_000;
  int tag, after_swap[8];
  bit [255:0] entry;
  tas_bring_up(1'b1);
  base_ns = tas_base_after(10_000);
  tas_program(TAS_PORT, base_ns, cycle_ns, gates_old, intervals_old);
  wait_ptp(base_ns + 1000.0);

  for (int n = 0; n < 12; n++)
    for (int tclass = 0; tclass < 8; tclass++) tas_send(tclass, $urandom_range(600, 64), tag);
  wait_ptp(base_ns + 30_000.0);

  // next list at a cycle boundary of the old one, at least 20 us ahead
  swap_ns = tas_cycle_start(base_ns, cycle_ns, ptp_ns(cycle) + 20_000.0) + cycle_ns;
  tas_program(TAS_PORT, swap_ns, new_cycle_ns, gates_new, intervals_new);
  regs.table_read(TBL_TAS, TAS_PORT, entry);
  check(ptp_ns(cycle) < swap_ns, "the new list was written too late for its base time");
  check(entry[112] == 1'b1, "no change pending after the new list was written");
  wait_ptp(swap_ns + 2000.0);
  regs.table_read(TBL_TAS, TAS_PORT, entry);
  check(entry[112] == 1'b0, "change still pending after the new list's base time");
  check(entry[63:0] == 64'(swap_ns) && entry[95:64] == 32'(new_cycle_ns) && entry[102:96] == 7'd3,
        $sformatf(
        "TBL_TAS reads base %0d ns, cycle %0d ns, %0d entries",
        entry[63:0],
        entry[95:64],
        entry[102:96]
        ));

  // Class 7 may use up its frames before the swap, so every class gets one
  // more under the new list
  for (int tclass = 0; tclass < 8; tclass++) tas_send(tclass, $urandom_range(600, 64), tag);
  drain(100_000);
  for (int i = 0; i < tx_seen[TAS_PORT].size(); i++) begin
    int tclass = tas_class_of(tx_seen[TAS_PORT][i].tag);
    if (tclass >= 0 && ptp_ns(tx_seen[TAS_PORT][i].first_cycle) >= swap_ns) after_swap[tclass]++;
  end
  for (int tclass = 0; tclass < 8; tclass++)
    check(after_swap[tclass] > 0, $sformatf("no class %0d frame was left for the new list", tclass
          ));
  check(u_tas_mon.frames_judged[TAS_PORT] == 104, $sformatf(
        "gate monitor judged %0d of 104 frames", u_tas_mon.frames_judged[TAS_PORT]));
  $display("frames sent under the new list, by class: %p", after_swap);
  $display("frames that ran across the list change: %0d", u_tas_mon.over_list_change[TAS_PORT]);
endtask

// gPTP time as the gate monitor follows it, through trims and steps
task automatic tas_wait_ptp(real target_ns);
  /*verilator no_inline_task*/
  while (u_tas_mon.ptp_ns_at(cycle) < target_ns) @(posedge clk);
endtask

function automatic longint tas_cycle_reaching(longint target_ns);
  longint at = cycle;
  while (u_tas_mon.ptp_whole_ns_at(at) < target_ns) at++;
  return at;
endfunction

// First frame of a class sent from a cycle on, among those that have ended
function automatic int tas_first_after(int tclass, longint from_cycle);
  foreach (tx_seen[TAS_PORT][i])
  if (tx_seen[TAS_PORT][i].first_cycle >= from_cycle && tas_class_of(
          tx_seen[TAS_PORT][i].tag
      ) == tclass)
    return i;
  return -1;
endfunction

// A class that waited starts within the bound of the cycle its entry shows.
// Behind a busy port its first beat may come up to the 24-cycle lead early.
task automatic tas_check_start_near(string what, int tclass, longint open_cycle, int bound);
  /*verilator no_inline_task*/
  int index = tas_first_after(tclass, open_cycle - 24);
  longint delay;
  check(index >= 0, $sformatf("%s: no class %0d frame sent", what, tclass));
  if (index < 0) return;
  delay = tx_seen[TAS_PORT][index].first_cycle - open_cycle;
  check(delay <= bound, $sformatf(
        "%s: class %0d starts %0d cycles after its entry, bound %0d", what, tclass, delay, bound));
  $display("%s: class %0d starts %0d cycles after its entry (bound %0d)", what, tclass, delay,
           bound);
endtask

// A MAC that takes a beat every cycle, twenty times the line rate of the
// gated port. Short class 1 frames fill a 40 us window back to back, each
// offered before the estimated end of the one before, so the wire falls
// further behind the estimates with every frame. Every frame must still end
// on the wire by the close, and the last one must come within a guard band
// of it.
task automatic test_tas_fast_mac();
  /*verilator no_inline_task*/
  int gates[2] = '{8'h02, 8'h80};
  longint intervals[2] = '{40_000, 10_000};
  longint base_ns, cycle_ns = 50_000;
  int tag, first_tag, frames = 56;
  real frame_ns = (95 + 24) * 8.0;
  tas_bring_up(1'b0);
  base_ns = tas_base_after(10_000);
  tas_program(TAS_PORT, base_ns, cycle_ns, gates, intervals);

  // queue 95-byte frames while class 1 is closed
  wait_ptp(base_ns + 41_000.0);
  for (int n = 0; n < frames; n++) begin
    tas_send(1, 99, tag);
    if (n == 0) first_tag = tag;
  end
  drain();

  check(tx_seen[TAS_PORT].size() == frames, $sformatf(
        "%0d of %0d frames sent", tx_seen[TAS_PORT].size(), frames));
  check(u_tas_mon.frames_judged[TAS_PORT] == frames, $sformatf(
        "gate monitor judged %0d of %0d frames", u_tas_mon.frames_judged[TAS_PORT], frames));
  tas_check_open_start(first_tag, base_ns + cycle_ns);
  check(u_tas_mon.early_starts[TAS_PORT] >= frames / 2, $sformatf(
        "only %0d frames started before the estimated end of the frame before",
        u_tas_mon.early_starts[TAS_PORT]
        ));
  check(u_tas_mon.wire_behind[TAS_PORT] >= frames / 2, $sformatf(
        "only %0d frames went on the wire after their estimated start, so the drift was not reached",
        u_tas_mon.wire_behind[TAS_PORT]
        ));
  check(u_tas_mon.least_slack_ns[TAS_PORT] < frame_ns + 32.0, $sformatf(
        "the last frame of the window ends %0.1f ns before the close, so the guard band held nothing back",
        u_tas_mon.least_slack_ns[TAS_PORT]
        ));
  $display("%0d frames started early, %0d behind their estimate on the wire, least slack %0.1f ns",
           u_tas_mon.early_starts[TAS_PORT], u_tas_mon.wire_behind[TAS_PORT],
           u_tas_mon.least_slack_ns[TAS_PORT]);
endtask

// The fast MAC again, with class 0 open in every entry and frames of it
// waiting behind class 1. Near the class 1 close the wire runs behind the
// estimates, so the selector must hold the next class 1 frame and send
// class 0 in its place, and the model must agree.
task automatic test_tas_fast_mac_mixed();
  /*verilator no_inline_task*/
  int gates[2] = '{8'h03, 8'h81};
  longint intervals[2] = '{40_000, 10_000};
  longint base_ns, cycle_ns = 50_000;
  real close_ns, guard_ns = (99 + 4 + 24) * 8.0;
  int tag, class1 = 56, class0 = 40, filled = 0, late = 0;
  tas_bring_up(1'b0);
  base_ns = tas_base_after(10_000);
  tas_program(TAS_PORT, base_ns, cycle_ns, gates, intervals);
  close_ns = real'(base_ns + cycle_ns + intervals[0]);

  // both classes queued while class 1 is closed
  wait_ptp(base_ns + 41_000.0);
  for (int n = 0; n < class1; n++) tas_send(1, 99, tag);
  for (int n = 0; n < class0; n++) tas_send(0, 99, tag);
  drain();

  check(tx_seen[TAS_PORT].size() == class1 + class0, $sformatf(
        "%0d of %0d frames sent", tx_seen[TAS_PORT].size(), class1 + class0));

  // class 0 in the last guard band of the class 1 window, class 1 after it
  foreach (tx_seen[TAS_PORT][i]) begin
    real start_ns = u_tas_mon.ptp_ns_at(tx_seen[TAS_PORT][i].first_cycle);
    int  tclass = tas_class_of(tx_seen[TAS_PORT][i].tag);
    if (tclass == 0 && start_ns < close_ns && start_ns >= close_ns - 2 * guard_ns) filled++;
    if (tclass == 1 && start_ns >= close_ns) late++;
  end
  check(u_tas_mon.wire_behind[TAS_PORT] >= class1 / 2, $sformatf(
        "only %0d frames went on the wire after their estimated start",
        u_tas_mon.wire_behind[TAS_PORT]
        ));
  check(late > 0, "every class 1 frame left in its first window, so none was held at the close");
  check(filled > 0, "no class 0 frame started in the last guard band before the class 1 close");
  $display(
      "%0d class 0 frames before the close, %0d class 1 frames after it, %0d behind on the wire",
      filled, late, u_tas_mon.wire_behind[TAS_PORT]);
endtask

// Class 1 has 20 us and class 7 10 us of a 30 us cycle. Frames of both
// classes wait while gPTP time runs 0.1 % fast from the middle of a class 1
// window and then 0.1 % slow from the middle of a class 7 window. The entries
// follow gPTP time exactly, so each waiting class starts within the bound of
// the cycle gPTP time reaches its entry.
task automatic test_tas_ptp_rate();
  /*verilator no_inline_task*/
  int gates[2] = '{8'h02, 8'h80};
  longint intervals[2] = '{20_000, 10_000};
  longint base_ns, cycle_ns = 30_000, open_cycle, held;
  int tag;
  tas_bring_up(1'b0);
  base_ns = tas_base_after(10_000);
  tas_program(TAS_PORT, base_ns, cycle_ns, gates, intervals);

  tas_wait_ptp(base_ns + 21_000.0);
  for (int n = 0; n < 30; n++) tas_send(1, $urandom_range(600, 200), tag);
  for (int n = 0; n < 24; n++) tas_send(7, $urandom_range(400, 100), tag);

  // fast from the middle of the class 1 window
  tas_wait_ptp(base_ns + cycle_ns + 8_000.0);
  set_ptp_incr(32'h0320_cccd);
  held = gg_model_starts(START_GATE_HELD);
  open_cycle = tas_cycle_reaching(base_ns + cycle_ns + 20_000);
  tas_wait_ptp(base_ns + cycle_ns + 25_000.0);
  tas_check_start_near("fast gPTP time", 7, open_cycle, TAS_OPEN_START_CYCLES);

  // slow from the middle of the class 7 window
  set_ptp_incr(32'h031f_3333);
  open_cycle = tas_cycle_reaching(base_ns + 2 * cycle_ns);
  tas_wait_ptp(base_ns + 2 * cycle_ns + 1_000.0);
  tas_check_start_near("slow gPTP time", 1, open_cycle, TAS_OPEN_START_CYCLES);
  open_cycle = tas_cycle_reaching(base_ns + 2 * cycle_ns + 20_000);
  tas_wait_ptp(base_ns + 2 * cycle_ns + 21_000.0);
  tas_check_start_near("slow gPTP time", 7, open_cycle, TAS_OPEN_START_CYCLES);
  drain(200_000);

  check(tx_seen[TAS_PORT].size() == 54, $sformatf("%0d of 54 frames sent", tx_seen[TAS_PORT].size()
        ));
  check(gg_model_starts(START_GATE_HELD) > held,
        "the model took no gate as surely closed after the trim");
  check(u_tas_mon.frames_after_rate[TAS_PORT] >= 20, $sformatf(
        "gate monitor judged only %0d frames after the trim", u_tas_mon.frames_after_rate[TAS_PORT]
        ));
endtask

// The same list, with frames of both classes waiting. A backward step of
// 3 us in the middle of a class 1 window makes the engine hold that entry
// until its end comes again, so class 7 opens when gPTP time reaches the old
// end. A forward step of 40 us in the class 7 window lands in a class 1
// entry two cycles on, which the engine reaches after three entries of five
// cycles each.
task automatic test_tas_ptp_step();
  /*verilator no_inline_task*/
  int gates[2] = '{8'h02, 8'h80};
  longint intervals[2] = '{20_000, 10_000};
  longint base_ns, cycle_ns = 30_000, open_cycle, step_cycle, held;
  int tag;
  tas_bring_up(1'b0);
  base_ns = tas_base_after(10_000);
  tas_program(TAS_PORT, base_ns, cycle_ns, gates, intervals);

  tas_wait_ptp(base_ns + 21_000.0);
  for (int n = 0; n < 30; n++) tas_send(1, $urandom_range(600, 200), tag);
  for (int n = 0; n < 24; n++) tas_send(7, $urandom_range(400, 100), tag);

  // back 3 us, 5 us into the class 1 window
  tas_wait_ptp(base_ns + cycle_ns + 5_000.0);
  ptp_step(-64'sd3000 * NS);
  open_cycle = tas_cycle_reaching(base_ns + cycle_ns + 20_000);
  check(open_cycle - cycle > 5400, "gPTP time did not move back");
  tas_wait_ptp(base_ns + cycle_ns + 22_000.0);
  tas_check_start_near("after the backward step", 7, open_cycle, TAS_OPEN_START_CYCLES);

  // forward 40 us, 2 us into the class 7 window, where class 1 waits for
  // the class 7 frame on the wire as well
  ptp_step(64'sd40_000 * NS);
  step_cycle = axil.last_write_cycle + 2;
  tas_wait_ptp(base_ns + 3 * cycle_ns + 8_000.0);
  open_cycle = step_cycle + 3 * 5;
  foreach (tx_seen[TAS_PORT][i])
    if (tx_seen[TAS_PORT][i].first_cycle < step_cycle + 8) begin
      longint free_cycle = tx_seen[TAS_PORT][i].first_cycle + longint'($ceil(
          wire_cycles(TAS_PORT, tx_seen[TAS_PORT][i].len)
      ));
      if (free_cycle > open_cycle) open_cycle = free_cycle;
    end
  tas_check_start_near("after the forward step", 1, open_cycle, TAS_OPEN_START_CYCLES);
  held = gg_model_starts(START_GATE_HELD);
  drain(200_000);
  check(gg_model_starts(START_GATE_HELD) > held,
        "the model took no gate as surely closed once the engine was back on the list");

  check(tx_seen[TAS_PORT].size() == 54, $sformatf("%0d of 54 frames sent", tx_seen[TAS_PORT].size()
        ));
  check(u_tas_mon.frames_after_step[TAS_PORT] >= 20, $sformatf(
        "gate monitor judged only %0d frames after the steps", u_tas_mon.frames_after_step[TAS_PORT]
        ));
endtask

// A stopped list shows its disabled gates, here classes 0 to 3 open. Class 1
// frames leave while class 7 frames wait, until a list that opens class 7
// swaps in. A change written while no list runs shows its own disabled gates
// at once, so the new list is written with the same ones.
task automatic test_tas_disabled_gates();
  /*verilator no_inline_task*/
  int gates[2] = '{8'h80, 8'h0f};
  longint intervals[2] = '{10_000, 10_000};
  longint base_ns, swap_cycle;
  int tags[8];
  tas_bring_up(1'b0);
  regs.table_write(TBL_TAS, TAS_PORT, tas_entry(0, 20_000, 2, 8'h0f, 1'b0));
  for (int n = 0; n < 4; n++) tas_send(1, 300, tags[n]);
  for (int n = 4; n < 8; n++) tas_send(7, 300, tags[n]);
  repeat (8000) @(posedge clk);
  for (int n = 0; n < 8; n++)
    check((find_seen(1, TAS_PORT, tags[n]) >= 0) == (n < 4), $sformatf(
          "class %0d frame %0d %0s while the disabled gates hold",
          n < 4 ? 1 : 7,
          n % 4,
          n < 4 ? "not sent" : "sent"
          ));

  // the new list keeps the same disabled gates until it swaps in
  base_ns = tas_base_after(10_000);
  for (int n = 0; n < 2; n++)
    regs.table_write(TBL_TAS_GCL, TAS_PORT * TAS_ENTRIES + n, tas_gcl_entry(gates[n], intervals[n]
                     ));
  regs.table_write(TBL_TAS, TAS_PORT, tas_entry(base_ns, 20_000, 2, 8'h0f, 1'b1));
  swap_cycle = tas_cycle_reaching(base_ns);
  drain();
  check(tx_seen[TAS_PORT].size() == 8, $sformatf("%0d of 8 frames sent", tx_seen[TAS_PORT].size()));
  tas_check_start_near("swap", 7, swap_cycle, list_walk_cycles(2) + TAS_OPEN_START_CYCLES);
  check(u_tas_mon.frames_disabled[TAS_PORT] == 4, $sformatf(
        "gate monitor judged %0d frames in the disabled state, expected 4",
        u_tas_mon.frames_disabled[TAS_PORT]
        ));
endtask

// The walk of a new list's first entry holds commits after the swap
function automatic int list_walk_cycles(int length);
  return length + 10;
endfunction

// Eight 4 us entries, class 1 open in the first four and class 7 in the
// last four, with frames of both waiting. A forward step of 112 us leaves
// the engine 29 entries to catch up at one entry every five cycles, which is
// less than the walk of one entry of this list takes.
task automatic test_tas_ptp_step_long();
  /*verilator no_inline_task*/
  int gates[8] = '{8'h02, 8'h02, 8'h02, 8'h02, 8'h80, 8'h80, 8'h80, 8'h80};
  longint intervals[8] = '{4000, 4000, 4000, 4000, 4000, 4000, 4000, 4000};
  longint base_ns, cycle_ns = 32_000, open_cycle, step_cycle;
  int tag;
  tas_bring_up(1'b0);
  base_ns = tas_base_after(10_000);
  tas_program(TAS_PORT, base_ns, cycle_ns, gates, intervals);

  tas_wait_ptp(base_ns + 17_000.0);
  for (int n = 0; n < 16; n++) tas_send(1, $urandom_range(300, 100), tag);
  for (int n = 0; n < 16; n++) tas_send(7, $urandom_range(300, 100), tag);

  // forward 112 us from 2 us into a class 1 window lands 2 us into a
  // class 7 window, three list cycles on
  tas_wait_ptp(base_ns + cycle_ns + 2_000.0);
  ptp_step(64'sd112_000 * NS);
  step_cycle = axil.last_write_cycle + 2;
  tas_wait_ptp(base_ns + 4 * cycle_ns + 27_000.0);
  open_cycle = step_cycle + 29 * 5;
  foreach (tx_seen[TAS_PORT][i])
    if (tx_seen[TAS_PORT][i].first_cycle < step_cycle + 8) begin
      longint free_cycle = tx_seen[TAS_PORT][i].first_cycle + longint'($ceil(
          wire_cycles(TAS_PORT, tx_seen[TAS_PORT][i].len)
      ));
      if (free_cycle > open_cycle) open_cycle = free_cycle;
    end
  tas_check_start_near("after the catch-up", 7, open_cycle, TAS_OPEN_START_CYCLES);
  drain(200_000);
  check(tx_seen[TAS_PORT].size() == 32, $sformatf("%0d of 32 frames sent", tx_seen[TAS_PORT].size()
        ));
endtask

// A MAC that takes beats at line rate and holds tready low on every first
// beat for exactly hold cycles once its line is free. tready of a cycle is
// set two edges ahead through the transmit monitor, so it stays low while the
// port is idle. Each first beat's hold is recorded.
int hold_seen[$];
longint hold_first[$];

task automatic tas_hold_mac(int port, int hold);
  /*verilator no_inline_task*/
  real wire_free = 0, projected;
  real beat_cycles = 8.0 * 8.0 / port_gbps(port) / 3.125;
  bit in_frame = 1'b0, allowed = 1'b0;
  int waited = 0;
  while (pace_on[port]) begin
    @(posedge clk);
    if (tx_tvalid[port] === 1'b1 && tx_tready[port]) begin
      int count = 0;
      for (int i = 0; i < 8; i++) if (tx_tkeep[port][i]) count = i + 1;
      if (!in_frame) begin
        hold_seen.push_back(waited);
        hold_first.push_back(cycle);
      end
      if (wire_free < cycle) wire_free = cycle;
      wire_free += count * 8.0 / port_gbps(port) / 3.125;
      if (tx_tlast[port]) wire_free += 24 * 8.0 / port_gbps(port) / 3.125;
      in_frame = !tx_tlast[port];
      waited = 0;
    end else if (tx_tvalid[port] === 1'b1 && !in_frame && wire_free <= cycle) begin
      waited++;
    end
    @(negedge clk);
    if (in_frame) begin
      projected = wire_free < cycle + 1 ? cycle + 1 : wire_free;
      if (allowed) projected += beat_cycles;
      allowed = projected <= cycle + 4;
      if (tx_tvalid[port] === 1'b1 && tx_tlast[port] && tx_tready[port]) allowed = 1'b0;
    end else begin
      allowed = waited + 1 >= hold;
    end
    tx_mon[port].backpressure = allowed ? 0 : 100;
  end
  tx_mon[port].backpressure = 0;
endtask

// Classes 1 and 2 share a 5 us window that closes at C, and the MAC holds
// every first beat for the 16 cycles that the transmit specification allows.
// Class 1 frames are untagged 64-byte frames, for which the guard band
// overstates the frame time by only 32 ns, less than the hold. In each cycle
// of the list one class 2 frame goes first, 2 bytes longer than in the cycle
// before, and class 1 frames fill the rest. The last class 1 frame of a
// window therefore ends at a distance from C that steps by 16 ns over more
// than a frame time plus the hold, so in some cycles its held first beat
// comes just before C. No frame may end past C on the wire, and every
// window must end less than a guard band plus the hold before C, or the
// selector held back more than it needs.
localparam int TAS_HOLD_CYCLES = 16;

task automatic test_tas_first_beat_hold();
  /*verilator no_inline_task*/
  int gates[2] = '{8'h06, 8'h80};
  longint intervals[2] = '{5000, 2000};
  longint base_ns, cycle_ns = 7000;
  int windows = 48, short_len = 64, from = tas_source(1), tag, held = 0, near = 0;
  real hold_ns = TAS_HOLD_CYCLES * 3.125, frame_ns = (short_len + 24) * 8.0;
  real guard_ns = (short_len + 4 + 24) * 8.0, least_ns = 1.0e9, most_ns = 0;
  tas_bring_up(1'b0);
  regs.table_write(TBL_PORT_IN, from, port_in_entry(1, 1, 1'b1, 1'b1));
  pace_on[TAS_PORT] = 1'b1;
  fork
    tas_hold_mac(TAS_PORT, TAS_HOLD_CYCLES);
  join_none
  base_ns = tas_base_after(10_000);
  tas_program(TAS_PORT, base_ns, cycle_ns, gates, intervals);

  // frames for the window of cycle k + 1 while class 7 runs in cycle k
  for (int k = 0; k < windows; k++) begin
    wait_ptp(base_ns + k * cycle_ns + intervals[0] + 200.0);
    tas_send(2, 68 + 2 * k, tag);
    for (int n = 0; n < 7; n++) begin
      send(from, frame_to(from, mac_of(TAS_PORT), short_len));
      u_tas_mon.name_class(next_tag - 1, 1);
    end
  end
  wait_ptp(base_ns + (windows + 1) * cycle_ns + intervals[0] + 200.0);

  // distance from C of the last class 1 frame of each window
  for (int k = 1; k <= windows; k++) begin
    real close_ns = base_ns + k * cycle_ns + intervals[0], last_end = -1.0;
    foreach (tx_seen[TAS_PORT][i]) begin
      real start_ns = ptp_ns(tx_seen[TAS_PORT][i].first_cycle);
      real end_ns = start_ns + wire_cycles(TAS_PORT, tx_seen[TAS_PORT][i].len) * 3.125;
      if (tas_class_of(tx_seen[TAS_PORT][i].tag) == 1 && start_ns < close_ns &&
          start_ns > close_ns - intervals[0] && end_ns > last_end)
        last_end = end_ns;
    end
    check(last_end > 0, $sformatf("no class 1 frame in window %0d", k));
    if (last_end < 0) continue;
    if (close_ns - last_end < least_ns) least_ns = close_ns - last_end;
    if (close_ns - last_end > most_ns) most_ns = close_ns - last_end;
    if (close_ns - last_end < hold_ns) near++;
  end
  foreach (hold_seen[i]) if (hold_seen[i] == TAS_HOLD_CYCLES) held++;
  check(held == hold_seen.size() && held > 0, $sformatf(
        "%0d of %0d first beats held for exactly %0d cycles", held, hold_seen.size(),
        TAS_HOLD_CYCLES));
  check(near > 0, $sformatf(
        "no window ends within the hold of its close, the nearest ends %0.1f ns before it",
        least_ns));
  check(most_ns < guard_ns + hold_ns + 8.0, $sformatf(
        "a window ends %0.1f ns before its close, more than a guard band and the hold",
        most_ns));
  check(u_tas_mon.violations == 0, "the gate monitor saw a frame past its close");
  $display("%0d first beats held %0d cycles, windows end %0.1f to %0.1f ns before the close, %0d within the hold",
           held, TAS_HOLD_CYCLES, least_ns, most_ns, near);
  pace_on[TAS_PORT] = 1'b0;
  drain(200_000);
endtask

// A TBL_TAS write whose command is on the bus in cycle D is judged in
// commits from D + 3 on
localparam int TAS_SHOW_CYCLES = 3;

// Write TBL_TAS of a port and check the state that commits are judged with,
// sampled mid-cycle: the state of cycle D - 1 up to D + 2, then the expected
// state from D + 3 up to until_cycle and for at least 64 cycles
task automatic tas_write_shown(string what, int port, bit [255:0] entry, tas_judged_t expected,
                               longint until_cycle);
  /*verilator no_inline_task*/
  tas_judged_t prior, seen;
  longint d_cycle = -1, first_new = -1;
  int wrong = 0, checked = 0;
  fork
    regs.table_write(TBL_TAS, port, entry);
    begin
      @(negedge clk);
      while (!tas_write_seen[port]) begin
        prior = tas_judged[port];
        @(negedge clk);
      end
      d_cycle = cycle;
      do begin
        bit is_new = cycle - d_cycle >= TAS_SHOW_CYCLES;
        seen = tas_judged[port];
        if (first_new < 0 && seen == expected) first_new = cycle - d_cycle;
        if (seen != (is_new ? expected : prior)) begin
          if (wrong == 0)
            $display(
                "%s: D + %0d judged with gates %02h never %02h bounded %0d",
                what,
                cycle - d_cycle,
                seen.gates,
                seen.never,
                seen.bounded
            );
          wrong++;
        end
        if (is_new) checked++;
        @(negedge clk);
      end while (cycle < until_cycle || cycle - d_cycle < TAS_SHOW_CYCLES + 64);
    end
  join
  check(prior != expected, $sformatf(
        "%s: the state before the write is the one expected after", what));
  check(wrong == 0, $sformatf(
        "%s: %0d cycles from D on judged with the wrong gate state", what, wrong));
  $display("%s: port %0d shows gates %02h never %02h from D + %0d, %0d cycles checked", what, port,
           expected.gates, expected.never, first_new, checked);
endtask

// While no list runs, a TBL_TAS change with enable set brings its own
// disabled gates along with the list that waits for its swap. Classes 1 and
// 7 flow under the all-open gates of reset, and the change closes class 7
// until the swap. Every commit up to D + 2 must see the gates of before, and
// every commit from D + 3 to the swap the disabled gates of the change and a
// close at the cut. No class 7 frame may be dequeued in that time. After the
// swap the same exact cycle holds for a change written while the list runs,
// which cuts class 0, for a stop of the running list, for a stop while no
// list runs, and for a stop at every other port.
task automatic test_tas_disabled_change();
  /*verilator no_inline_task*/
  int gates[2] = '{8'h81, 8'h03};
  longint intervals[2] = '{10_000, 10_000};
  longint base_ns, later_ns, swap_cycle;
  int tag, late7 = 0;
  bit done = 1'b0;
  tas_bring_up(1'b0);
  for (int n = 0; n < 30; n++) begin
    tas_send(7, 300, tag);
    tas_send(1, 300, tag);
  end
  while (tx_seen[TAS_PORT].size() < 4) @(posedge clk);
  for (int n = 0; n < 2; n++)
    regs.table_write(TBL_TAS_GCL, TAS_PORT * TAS_ENTRIES + n, tas_gcl_entry(gates[n], intervals[n]
                     ));
  base_ns = tas_base_after(40_000);
  swap_cycle = tas_cycle_reaching(base_ns);

  // no class 7 dequeue from D + 4 to the swap
`ifndef GG_GATE_LEVEL
  fork
    begin
      longint d_cycle;
      @(negedge clk iff tas_write_seen[TAS_PORT]);
      d_cycle = cycle;
      while (cycle < swap_cycle - 8) begin
        @(negedge clk);
        if (cycle - d_cycle > TAS_SHOW_CYCLES && u_dut.g_tx[TAS_PORT].u_txsel.txsel_qm_deq_valid &&
            u_dut.g_tx[TAS_PORT].u_txsel.txsel_qm_deq.tclass == gg_class_t'(7))
          late7++;
      end
      done = 1'b1;
    end
  join_none
`else
  fail("dequeues are probed inside gg_txsel, which only the RTL has");
`endif
  tas_write_shown("change while no list runs", TAS_PORT, tas_entry(base_ns, 20_000, 2, 8'h7f, 1'b1),
                  '{gates: 8'h7f, never: 8'h00, bounded: 1'b1}, swap_cycle - 8);
  while (cycle < swap_cycle) @(posedge clk);
  check(done, "the check of class 7 dequeues did not reach the swap");
  check(late7 == 0, $sformatf("%0d class 7 frames dequeued from D + 4 on, before the swap", late7));

  // a change 5 us into entry 0 of the second list cycle cuts class 0, which
  // the running list keeps open
  tas_wait_ptp(base_ns + 20_000 + 5_000);
  later_ns = tas_base_after(200_000);
  tas_write_shown("change while the list runs", TAS_PORT, tas_entry(later_ns, 20_000, 2, 8'hff, 1'b1
                  ), '{gates: 8'h81, never: 8'h00, bounded: 1'b1}, cycle + 300);

  // the stop cancels that change and shows its disabled gates
  tas_write_shown("stop while the list runs", TAS_PORT, tas_entry(0, 20_000, 2, 8'hff, 1'b0),
                  '{gates: 8'hff, never: 8'hff, bounded: 1'b0}, cycle + 300);
  tas_write_shown("stop while no list runs", TAS_PORT, tas_entry(0, 20_000, 2, 8'hfe, 1'b0),
                  '{gates: 8'hfe, never: 8'hff, bounded: 1'b0}, cycle + 300);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (p == TAS_PORT) continue;
    tas_write_shown($sformatf("stop at port %0d", p), p, tas_entry(0, 20_000, 2, 8'hfe, 1'b0),
                    '{gates: 8'hfe, never: 8'hff, bounded: 1'b0}, 0);
    tas_write_shown($sformatf("reopen port %0d", p), p, tas_entry(0, 20_000, 2, 8'hff, 1'b0),
                    '{gates: 8'hff, never: 8'hff, bounded: 1'b0}, 0);
  end
  drain();
  check(tx_seen[TAS_PORT].size() == 60, $sformatf("%0d of 60 frames sent", tx_seen[TAS_PORT].size()
        ));
endtask

// Every port runs a list whose base time lies in the past, so each gate
// engine places the change by the remainder of its distance to the base, on
// the first cycle boundary at least 512 ns after the change. Class 7 closes
// in the second entry. Each port then takes a rate below 2 Mb/s, which
// saturates its time per byte, and gets its own rate back before frames of
// classes 0 and 7 reach every port under the lists.
task automatic test_tas_past_base_all();
  /*verilator no_inline_task*/
  int gates[2] = '{8'hff, 8'h7f};
  longint intervals[2] = '{3_000, 2_000};
  longint base_ns = 777, cycle_ns = 5_000;
  int tag;
  tas_bring_up(1'b0);
  wait_ptp(100_000.0);

  for (int p = 0; p < NUM_PORTS; p++) begin
    bit [255:0] back;
    longint boundary_ns;
    real write_ns, oper_ns;
    int polls = 0;
    for (int n = 0; n < 2; n++)
      regs.table_write(TBL_TAS_GCL, p * TAS_ENTRIES + n, tas_gcl_entry(gates[n], intervals[n]));
    regs.table_write(TBL_TAS, p, tas_entry(base_ns, cycle_ns, 2, 8'hff, 1'b1), 1'b0);
    write_ns = ptp_ns(regs.bus.last_write_cycle);
    regs.wait_cmd();
    boundary_ns = base_ns + longint'($ceil((write_ns + 512.0 - base_ns) / cycle_ns)) * cycle_ns;
    do begin
      regs.table_read(TBL_TAS, p, back);
      polls++;
    end while (back[112] && polls < 200);
    oper_ns = ptp_ns(cycle);
    check(!back[112] && oper_ns >= boundary_ns && oper_ns < boundary_ns + cycle_ns + 2_000.0,
          $sformatf("port %0d: change written at %0.1f ns seen oper at %0.1f ns, first boundary %0d ns", p,
                    write_ns, oper_ns, boundary_ns));
  end

  // a saturated rate and back, with no frame in flight
  for (int p = 0; p < NUM_PORTS; p++) begin
    config_port_out(p, class_identity, class_identity, 1);
    repeat (40) @(posedge clk);
    config_port_out(p);
    repeat (40) @(posedge clk);
  end

  for (int to = 0; to < NUM_PORTS; to++)
    for (int n = 0; n < 4; n++) begin
      int from = (to + 1 + n) % NUM_PORTS;
      int tclass = (n % 2) ? 7 : 0;
      int len = (tclass == 7) ? 100 + 50 * n : 300 + 300 * n;
      send(from, tagged_frame(from, mac_of(to), len, 1, tclass, tag));
      u_tas_mon.name_class(tag, tclass);
    end
  drain();
  for (int p = 0; p < NUM_PORTS; p++)
    check(tx_seen[p].size() == 4 && u_tas_mon.frames_judged[p] == 4, $sformatf(
          "port %0d: %0d of 4 frames sent, %0d judged under the list", p, tx_seen[p].size(),
          u_tas_mon.frames_judged[p]));
  for (int p = 0; p < NUM_PORTS; p++)
    regs.table_write(TBL_TAS, p, tas_entry(0, cycle_ns, 2, 8'hff, 1'b0));
endtask

function automatic bit is_tas_test(string name);
  return name inside {"tas_long_open_span", "tas_late_drop", "tas_protected_window", "tas_admin_swap",
                      "tas_fast_mac", "tas_fast_mac_mixed", "tas_ptp_rate", "tas_ptp_step", "tas_disabled_gates",
                      "tas_ptp_step_long", "tas_first_beat_hold", "tas_disabled_change", "tas_past_base_all"};
endfunction

task automatic run_tas_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tas_long_open_span": test_tas_long_open_span();
    "tas_late_drop": test_tas_late_drop();
    "tas_protected_window": test_tas_protected_window();
    "tas_admin_swap": test_tas_admin_swap();
    "tas_fast_mac": test_tas_fast_mac();
    "tas_fast_mac_mixed": test_tas_fast_mac_mixed();
    "tas_ptp_rate": test_tas_ptp_rate();
    "tas_ptp_step": test_tas_ptp_step();
    "tas_disabled_gates": test_tas_disabled_gates();
    "tas_ptp_step_long": test_tas_ptp_step_long();
    "tas_first_beat_hold": test_tas_first_beat_hold();
    "tas_disabled_change": test_tas_disabled_change();
    "tas_past_base_all": test_tas_past_base_all();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
