// Top-level tests of the shortest PTP event frames and of every receive interface at full load

localparam logic [47:0] PTP_EVENT_DA = 48'h01_1b_19_00_00_00;

// PTP event frame with an optional VLAN tag and R-TAG. The messageType goes
// in the first PTP byte and the sequenceId in PTP bytes 30 and 31, and the
// frame's tag number in PTP bytes 2 to 5 keeps short frames apart.
function automatic gg_frame ptp_event_frame(int from, longint da, int len, int vid, bit rtag, int msg_type,
                                            int seq_id);
  gg_frame frame = new();
  int at;
  for (int i = 5; i >= 0; i--) frame.data.push_back(byte'(da >> (8 * i)));
  for (int i = 5; i >= 0; i--) frame.data.push_back(byte'(mac_of(from) >> (8 * i)));
  if (vid >= 0) begin
    frame.data.push_back(8'h81);
    frame.data.push_back(8'h00);
    frame.data.push_back(byte'(vid >> 8));
    frame.data.push_back(byte'(vid));
  end
  if (rtag) begin
    frame.data.push_back(8'hf1);
    frame.data.push_back(8'hc1);
    frame.data.push_back(8'h00);
    frame.data.push_back(8'h00);
    frame.data.push_back(byte'(next_tag >> 8));
    frame.data.push_back(byte'(next_tag));
  end
  frame.data.push_back(8'h88);
  frame.data.push_back(8'hf7);
  at = frame.data.size();
  frame.data.push_back(byte'(8'h10 | msg_type[3:0]));
  frame.data.push_back(8'h02);
  for (int i = 3; i >= 0; i--) frame.data.push_back(byte'(next_tag >> (8 * i)));
  while (frame.data.size() < at + 30) frame.data.push_back(byte'(next_tag + frame.data.size()));
  frame.data.push_back(byte'(seq_id >> 8));
  frame.data.push_back(byte'(seq_id));
  while (frame.data.size() < len) frame.data.push_back(byte'(next_tag + frame.data.size()));
  while (frame.data.size() > len) void'(frame.data.pop_back());
  next_tag++;
  frame.tdest = 0;
  return frame;
endfunction

// One tag edit of the sweep: the ingress port, DA and received tags, the
// bytes the edit adds and the sent EtherType offset P
typedef struct {
  string name;
  int from;
  longint da;
  int vid;
  bit rtag;
  int grow;
  int sent_at;
} ptp_edit_t;

// Events of one batch against both FIFOs, which hold 16 entries each
task automatic check_event_batch(string where, int frames, int sent_events);
  /*verilator no_inline_task*/
  ts_entry_t rx_events[$], tx_events[$];
  drain();
  new_events(0, rx_events);
  new_events(1, tx_events);
  check(rx_events.size() == frames && tx_events.size() == sent_events,
        $sformatf("%s: %0d ingress and %0d egress events captured, expected %0d and %0d", where, rx_events.size(),
                  tx_events.size(), frames, sent_events));
  check_fifo(0, rx_events, 16, where);
  check_fifo(1, tx_events, 16, where);
endtask

// Egress timestamps of event frames whose sequenceId ends in the last beat.
// A 64-byte and then a 46-byte untagged frame leave port 0 with the
// sequenceId in bytes 44 and 45, the second one in its last beat. Then
// sent lengths of 40 to 58 bytes go through every tag edit of the build,
// which covers every length where bytes P + 32 and P + 33 end the frame,
// the frames too short to hold them and the first ones past them.
task automatic test_ptp_short_event();
  /*verilator no_inline_task*/
  int from_plain = first_fast_port(), from_pvid3 = first_fast_port() + 1, to = first_fast_port() + 2;
  int seq = 16'h4d21, tail_cases = 0, short_cases = 0, silent_cases = 0;
  ptp_edit_t edits[$];
  ts_entry_t rx_events[$], tx_events[$];
  bring_up();
  frame_capture_on = 1'b1;

  // the reported case
  static_fdb(PTP_EVENT_DA, 1, 1 << 0);
  send(1, ptp_event_frame(1, PTP_EVENT_DA, 64, -1, 1'b0, 1, 16'h9955));
  begin
    gg_frame frame = ptp_event_frame(1, PTP_EVENT_DA, 46, -1, 1'b0, 1, 16'h3308);
    frame.gap = 200;
    send(1, frame);
  end
  drain();
  new_events(0, rx_events);
  new_events(1, tx_events);
  check(rx_events.size() == 2 && tx_events.size() == 2 && tx_events[1].seq_known,
        $sformatf("reported case: %0d ingress and %0d egress events, expected 2 and 2", rx_events.size(),
                  tx_events.size()));
  check_fifo(0, rx_events, 16, "reported case");
  check_fifo(1, tx_events, 16, "reported case");

  // VLAN 1 leaves untagged and VLAN 3 tagged, and the second source has PVID 3
  regs.table_write(TBL_VLAN, 3, vlan_entry(all_ports_mask, 0));
  regs.table_write(TBL_PORT_IN, from_pvid3, port_in_entry(3, 0, 1'b1, 1'b1));
  static_fdb(PTP_EVENT_DA, 1, 1 << to);
  static_fdb(PTP_EVENT_DA, 3, 1 << to);
  edits.push_back('{"untagged", from_plain, PTP_EVENT_DA, -1, 1'b0, 0, 12});
  edits.push_back('{"VLAN tag inserted", from_pvid3, PTP_EVENT_DA, -1, 1'b0, 4, 16});
  edits.push_back('{"VLAN tag kept", from_plain, PTP_EVENT_DA, 3, 1'b0, 0, 16});
  edits.push_back('{"VLAN tag stripped", from_plain, PTP_EVENT_DA, 1, 1'b0, -4, 12});
  edits.push_back('{"R-TAG kept", from_plain, PTP_EVENT_DA, -1, 1'b1, 0, 18});
  edits.push_back('{"R-TAG kept, VLAN tag inserted", from_pvid3, PTP_EVENT_DA, -1, 1'b1, 4, 22});
  edits.push_back('{"R-TAG and VLAN tag kept", from_plain, PTP_EVENT_DA, 3, 1'b1, 0, 22});
  edits.push_back('{"R-TAG kept, VLAN tag stripped", from_plain, PTP_EVENT_DA, 1, 1'b1, -4, 18});

  // R-TAGs inserted, rewritten and removed by sequence generation
  if (EN_FRER) begin
    frer_stream(40, mac_of(77), 1, 0, 1 << to, -1, 4, 1 << to);
    frer_stream(41, mac_of(77), 3, 0, 1 << to, -1, 5, 1 << to);
    frer_stream(42, mac_of(78), 1, 0, 1 << to, -1, 6, 0);
    edits.push_back('{"R-TAG inserted", from_plain, mac_of(77), -1, 1'b0, 6, 18});
    edits.push_back('{"R-TAG and VLAN tag inserted", from_pvid3, mac_of(77), -1, 1'b0, 10, 22});
    edits.push_back('{"R-TAG inserted, VLAN tag kept", from_plain, mac_of(77), 3, 1'b0, 6, 22});
    edits.push_back('{"R-TAG inserted, VLAN tag stripped", from_plain, mac_of(77), 1, 1'b0, 2, 18});
    edits.push_back('{"R-TAG rewritten", from_plain, mac_of(77), -1, 1'b1, 0, 18});
    edits.push_back('{"R-TAG removed", from_plain, mac_of(78), -1, 1'b1, -6, 12});
  end

  foreach (edits[kind]) begin
    ptp_edit_t edit = edits[kind];
    for (int half = 0; half < 2; half++) begin
      int frames = 0, sent_events = 0;
      for (int len = 40 + 10 * half; len <= 49 + 9 * half; len++) begin
        send(edit.from, ptp_event_frame(edit.from, edit.da, len - edit.grow, edit.vid, edit.rtag, kind % 8, seq));
        seq = (seq + 16'h0107) & 16'hffff;
        frames++;
        if (len <= 40) begin
          silent_cases++;
        end else begin
          sent_events++;
          if (len < edit.sent_at + 34) short_cases++;
          else if ((edit.sent_at + 33) / 8 == (len - 1) / 8) tail_cases++;
        end
      end
      check_event_batch($sformatf("%s, sent lengths from %0d", edit.name, 40 + 10 * half), frames, sent_events);
    end
  end
  $display("sweep: %0d copies with the sequenceId in the last beat, %0d too short to hold it, %0d of five beats",
           tail_cases, short_cases, silent_cases);
endtask

// Beats offered on every receive interface while a full-load phase runs,
// eMAC in side 0 and pMAC in side 1
bit load_watch;
longint load_first[2][16];
longint load_last[2][16];
longint load_valid[2][16];

function automatic void load_note(int side, int port);
  if (load_first[side][port] < 0) load_first[side][port] = cycle;
  load_last[side][port] = cycle;
  load_valid[side][port]++;
endfunction

always @(posedge clk) begin
  if (load_watch)
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rx_tvalid[p] === 1'b1) load_note(0, p);
      if (is_pmac_port(p) && pmac_rx_tvalid[p] === 1'b1) load_note(1, p);
    end
end

function automatic gg_rx_driver load_driver(int side, int port);
  return side ? pmac_rx_drv[port] : rx_drv[port];
endfunction

function automatic bit load_interface(int side, int port);
  return side ? is_pmac_port(port) : 1'b1;
endfunction

// Every receive interface offers its frames back to back at one beat per
// cycle, to random other ports, while software rewrites a VLAN entry that no
// frame uses, one command at a time, from 300 cycles after the start. All
// interfaces must have kept tvalid high from their first beat to their last.
// One-beat frames come far faster than the merge issues frames, so there
// every interface must have been held back by tready.
task automatic full_load_phase(string what, int frames, bit one_beat);
  /*verilator no_inline_task*/
  int writes = 0;
  for (int side = 0; side < 2; side++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      gg_rx_driver driver = load_driver(side, p);
      load_first[side][p] = -1;
      load_last[side][p] = -1;
      load_valid[side][p] = 0;
      if (!load_interface(side, p)) continue;
      driver.stalls = 0;
      for (int n = 0; n < frames; n++) begin
        int to = $urandom_range(NUM_PORTS - 2);
        if (to >= p) to++;
        driver.pending.push_back(frame_to(p, mac_of(to), one_beat ? $urandom_range(8, 1) : $urandom_range(64, 60)));
      end
    end
  load_watch = 1'b1;
  repeat (300) @(posedge clk);
  while (!drivers_idle()) begin
    regs.table_write(TBL_VLAN, 9, vlan_entry(all_ports_mask, writes % 2 ? all_ports_mask : 0));
    writes++;
  end
  drain();
  load_watch = 1'b0;

  $display("%s: %0d VLAN writes during the load", what, writes);
  check(writes >= 2, $sformatf("%s: only %0d VLAN writes during the load", what, writes));
  for (int side = 0; side < 2; side++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      gg_rx_driver driver = load_driver(side, p);
      string name = $sformatf("%s: port %0d %s", what, p, side ? "pMAC" : "eMAC");
      longint span = load_last[side][p] - load_first[side][p] + 1;
      if (!load_interface(side, p)) continue;
      $display("%s: %0d beats in %0d cycles, held by tready for %0d cycles", name, load_valid[side][p], span,
               driver.stalls);
      check(load_first[side][p] >= 0 && load_valid[side][p] == span,
            $sformatf("%s: tvalid high in %0d of the %0d cycles from the first beat to the last", name,
                      load_valid[side][p], span));
      if (one_beat) check(driver.stalls > 0, $sformatf("%s: one-beat frames never held by tready", name));
    end
endtask

// The merge under every receive interface at one beat per cycle: frames of
// 60 to 64 bytes, then one-beat runts, with VLAN commits in between. Every
// frame must be forwarded as the model says or counted as the drop it is.
// The egress ports run at 10 Gb/s and admission is opened up, so no copy may
// be refused.
task automatic test_merge_full_load();
  /*verilator no_inline_task*/
  int frames = 150, runts = 500;
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("runts=%d", runts));
  bring_up();

  // The buffer answers one allocation per cycle, so before tready holds the
  // sources back a frame may find no spare cell. The model cannot tell which,
  // and takes the drop from the record, where the counters must show it.
  tolerate_nobuf = 1'b1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    config_port_out(p, class_identity, class_identity, 10000);
    regs.table_write(TBL_QM_ADMIT, p, qm_admit_entry(16'hffff, 0, 16'hffff, 0));
  end
  learn_stations();
  for (int p = 0; p < NUM_PORTS; p++)
    for (int side = 0; side < 2; side++) begin
      gg_rx_driver driver = load_driver(side, p);
      driver.byte_mcycles = 0;
      driver.overhead_bytes = 0;
      driver.back_to_back = 1'b1;
    end
  full_load_phase("frames of 60 to 64 bytes", frames, 1'b0);
  full_load_phase("one-beat frames", runts, 1'b1);
  if (pmac_count() > 0) check_preempt_counters();
endtask

task automatic run_limits_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "ptp_short_event": test_ptp_short_event();
    "merge_full_load": test_merge_full_load();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

function automatic bit is_limits_test(string name);
  return name inside {"ptp_short_event", "merge_full_load"};
endfunction
