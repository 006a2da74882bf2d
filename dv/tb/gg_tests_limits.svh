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

task automatic run_limits_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "ptp_short_event": test_ptp_short_event();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

function automatic bit is_limits_test(string name);
  return name inside {"ptp_short_event"};
endfunction
