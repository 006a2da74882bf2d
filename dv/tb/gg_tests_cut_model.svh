// Cut-through against the model: commits, errors and receive MACs that stall

// Waits until the frame in progress on a receive port has had the given
// number of beats taken
task automatic wait_rx_beats(int port, int beats);
  /*verilator no_inline_task*/
  int waited = 0;
  while (!(rx_in_frame[port] && rx_beats[port] >= beats) && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(waited < 20000, $sformatf("port %0d: beat %0d of the frame never taken", port, beats));
endtask

function automatic bit [255:0] gate_filter_entry(int gate);
  bit [255:0] data = '0;
  data[16] = 1'b1;
  data[21:17] = gate[4:0];
  return data;
endfunction

// A commit of the filter of a stream between a frame's header item and its
// EOF record changes nothing for that frame: it is sent whole as decided at
// its header item. The next frame of the stream is decided with the new
// filter: shaped by an ATS instance, dropped red by a meter, or dropped by a
// closed stream gate.
task automatic test_cut_commit_filter();
  /*verilator no_inline_task*/
  int from = 0, to = 1, handle = 70, inst = 80, group = 40, meter = 71, gate = 3;
  longint da = mac_of(to);
  bring_up();
  set_cut_through(1'b1);
  learn_stations(1);
  for (int step = 0; step < 3; step++) begin
    longint cut_before = gg_model_cut_frames();
    longint commit_cycle;
    if (step == 2 && !EN_SGATE) continue;

    // plain filter, so the stream is cut through at its header item
    regs.table_write(TBL_FILTER, handle, filter_entry(-1));
    regs.table_write(TBL_STREAM_TCAM, 6, stream_entry(da, 1, 2, handle));
    send(from, frame_to(from, da, 1500, 1, 2));
    wait_rx_beats(from, 40);
    case (step)
      0: begin
        regs.table_write(TBL_ATS_GROUP, group, ats_group_entry(64'd1_000_000 * NS));
        regs.table_write(TBL_ATS_INST, inst, ats_inst_entry(int'(80 * NS), 1600, group));
        regs.table_write(TBL_FILTER, handle, filter_entry(inst));
      end
      1: begin
        regs.table_write(TBL_METER, meter, meter_entry(1, 0, 0, 0, 1'b0, 1'b0));
        regs.table_write(TBL_FILTER, handle, filter_entry(-1, 0, 1'b0, meter));
      end
      default: begin
        regs.table_write(TBL_SGATE, gate, sgate_entry(0));
        regs.table_write(TBL_FILTER, handle, gate_filter_entry(gate));
      end
    endcase
    commit_cycle = regs.bus.last_write_cycle;
    check(rx_in_frame[from], $sformatf("step %0d: the frame ended before the filter commit in cycle %0d", step,
                                       commit_cycle));
    drain();
    check(gg_model_cut_frames() == cut_before + 1,
          $sformatf("step %0d: %0d frames cut through, expected one", step, gg_model_cut_frames() - cut_before));

    // the next frame takes the new filter on the store-and-forward path
    send(from, frame_to(from, da, 1500, 1, 2));
    drain();
    check(gg_model_cut_frames() == cut_before + 1, $sformatf("step %0d: a frame with a filter was cut through", step));
  end
  check(gg_model_drops(from, int'(DROP_RED)) > 0, "no frame was dropped red");
  if (EN_SGATE) check(gg_model_drops(from, int'(DROP_GATE)) > 0, "no frame was dropped by the gate");
endtask

// Every network port sends to the next port of its own rate a frame that ends
// with tuser, one that turns oversize, a runt, and one whose MAC pauses past
// the gap limit and then past the reception bound. Each of the three long
// frames is cut through and must end in CUT_ERROR or CUT_FLUSH at its egress,
// the paused one as an underrun, and a closing frame must be sent whole. The
// host port sends a runt and an oversize frame, which are stored and dropped.
localparam int EVERY_OVERSIZE_LEN = 1600;
localparam int EVERY_PAUSE_AT = 704;
// past the reception bound of 14.19 us at 1 Gb/s and 3.26 us at 10 Gb/s
localparam int EVERY_PAUSE[2] = '{6000, 1500};

task automatic cut_errors_every_port();
  /*verilator no_inline_task*/
  int to[16], ring[2][$];
  longint start_count[16][CUT_KINDS], end_count[16][CUT_KINDS], rx_start[16][2], rx_end[16][2], octets;
  int rx_kinds[2] = '{int'(DROP_RX_RUNT), int'(DROP_RX_OVERSIZE)};

  for (int p = 0; p < NUM_PORTS - 1; p++) ring[port_gbps(p) == 10].push_back(p);
  foreach (ring[r])
    foreach (ring[r][i]) to[ring[r][i]] = ring[r][(i + 1) % ring[r].size()];

  regs.snapshot();
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int kind = 0; kind < CUT_KINDS; kind++) regs.cut_counter(p, kind, start_count[p][kind], octets);
    foreach (rx_kinds[k]) regs.port_counter(p, rx_kinds[k], rx_start[p][k], octets);
  end

  for (int p = 0; p < NUM_PORTS - 1; p++) begin
    gg_frame frame = frame_to(p, mac_of(to[p]), 900, 1, 0);
    frame.tuser = 1'b1;
    send(p, frame);
    send(p, frame_to(p, mac_of(to[p]), EVERY_OVERSIZE_LEN, 1, 0));
    send(p, frame_to(p, mac_of(to[p]), 12));
    frame = frame_to(p, mac_of(to[p]), 1000, 1, 0);
    frame.pause_at = EVERY_PAUSE_AT;
    frame.pause_cycles = EVERY_PAUSE[port_gbps(p) == 10];
    send(p, frame);
    send(p, frame_to(p, mac_of(to[p]), 200, 1, 0));
    gg_model_set_underrun_allowed(to[p], 1);
  end
  send(HOST, frame_to(HOST, mac_of(1), 12));
  send(HOST, frame_to(HOST, mac_of(1), EVERY_OVERSIZE_LEN, 1, 0));
  drain();

  regs.snapshot();
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int kind = 0; kind < CUT_KINDS; kind++) regs.cut_counter(p, kind, end_count[p][kind], octets);
    foreach (rx_kinds[k]) regs.port_counter(p, rx_kinds[k], rx_end[p][k], octets);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint ended = end_count[p][CNT_CUT_ERROR] - start_count[p][CNT_CUT_ERROR];
    longint flushed = end_count[p][CNT_CUT_FLUSH] - start_count[p][CNT_CUT_FLUSH];
    longint underruns = end_count[p][CNT_UNDERRUN] - start_count[p][CNT_UNDERRUN];
    longint bounded = end_count[p][CNT_RX_BOUND] - start_count[p][CNT_RX_BOUND];
    longint whole = end_count[p][CNT_CUT_TX] - start_count[p][CNT_CUT_TX];
    bit network = p != HOST;
    check(rx_end[p][0] - rx_start[p][0] == 1 && rx_end[p][1] - rx_start[p][1] == 1,
          $sformatf("port %0d: %0d runts and %0d oversize frames dropped, one each expected", p,
                    rx_end[p][0] - rx_start[p][0], rx_end[p][1] - rx_start[p][1]));
    check(bounded == longint'(network),
          $sformatf("port %0d: the reception bound ended %0d frames", p, bounded));
    check(ended + flushed == (network ? 3 : 0) && underruns == longint'(network) && whole == longint'(network),
          $sformatf("port %0d: copies %0d ended early, %0d flushed, %0d underran, %0d sent whole", p, ended,
                    flushed, underruns, whole));
  end
endtask

// Errored cut-through broadcasts in a VLAN of the 1 Gb/s ports. Two of their
// destinations are busy with a long frame, so the copies there have not
// started when the error is known and are flushed, while the copies on idle
// ports have started and end with tuser. Frames end errored by tuser and by
// oversize. Every cell must be free again at the end.
task automatic test_cut_errored_copies();
  /*verilator no_inline_task*/
  int from = 0, busy[2] = '{2, 3}, feeders[2] = '{4, 5}, vlan = 3, members = 0;
  longint errors_seen = 0, flushes = 0;
  bring_up();
  set_cut_through(1'b1);
  for (int p = 0; p < 8 && p < NUM_PORTS - 1; p++) members |= 1 << p;
  regs.table_write(TBL_VLAN, vlan, vlan_entry(members, members));
  learn_stations(1);
  check_cell_capacity("after bring-up");

  for (int round = 0; round < 6; round++) begin
    gg_frame frame;
    foreach (busy[i]) send(feeders[i], frame_to(feeders[i], mac_of(busy[i]), 1518, 1, 0));
    wait_rx_beats(feeders[0], 20);
    frame = frame_to(from, 48'hff_ff_ff_ff_ff_ff, (round % 2) ? 1600 : 900 + 50 * round, vlan, round % 4);
    frame.tuser = round % 2 == 0;
    send(from, frame);
    send(from, frame_to(from, mac_of(1), 600 + 100 * round, 1, 1));
    drain();
  end
  check_counters();
  for (int p = 0; p < NUM_PORTS; p++) begin
    errors_seen += gg_model_cut_count(p, CNT_CUT_ERROR);
    flushes += gg_model_cut_count(p, CNT_CUT_FLUSH);
  end
  $display("errored cut-through copies: %0d ended early, %0d flushed", errors_seen, flushes);
  check(errors_seen > 0, "no copy of an errored frame had started");
  check(flushes > 0, "every copy of an errored frame had started");
  check_cell_capacity("after errored cut-through frames");

  cut_errors_every_port();
  check_counters();
  check_cell_capacity("after errored frames on every port");
endtask

// Discards of every kind at line rate on the ports not in the cut-through
// pairs: errored, oversize and runt broadcasts, VLAN and destination drops,
// a maximum SDU, a red meter, residence discards and egress refusals
int discard_round;

task automatic cut_discard_load(int from, int rounds);
  /*verilator no_inline_task*/
  for (int round = 0; round < rounds; round++) begin
    gg_frame frame = frame_to(from, 48'hff_ff_ff_ff_ff_ff, 1400, 1, 0);
    frame.tuser = 1'b1;
    send(from, frame);
    send(from, frame_to(from, 48'hff_ff_ff_ff_ff_ff, 1600 + round));
    send(from, frame_to(from, mac_of(1), 12));
    send(from, frame_to(from, mac_of(1), 300, 5, 0));
    send(from, frame_to(from, mac_of(900 + round), 200, 7, 0));
    send(from, frame_to(from, 48'hff_ff_ff_ff_ff_ff, 700, 1, 3));
    send(from, frame_to(from, 48'hff_ff_ff_ff_ff_ff, 500, 1, 4));
    send(from, shaped_frame(from, 48'hff_ff_ff_ff_ff_ff, 1000));

    // slower than the refusing port, so never cut through and never placed
    // in its queue at a header item that admission may refuse
    if (port_gbps(from) < port_gbps(NUM_PORTS - 3)) send(from, frame_to(from, mac_of(NUM_PORTS - 3), 1200, 1, 0));
  end
endtask

// Receive MACs that pause inside a cut-through frame, within the gap limit
// and beyond it, one that stops for good, one that pauses past the reception
// bound and then finishes, and one that sends beats far past it. Discards of every kind run alongside.
// No cell may leak, every port must go on forwarding, and the counters must
// be exact.
task automatic test_cut_mac_stall();
  /*verilator no_inline_task*/
  int pause_from = 0, pause_to = 1, hang_from = 2, hang_to = 3, load_ports[$], refuse_port = NUM_PORTS - 3;
  int endless_from = NUM_PORTS - 2, endless_to = NUM_PORTS - 4;
  int sdu_handle = 40, red_handle = 41, red_meter = 41, shaped_handle = 9, sent_before;
  gg_frame frame;
  bring_up();
  set_cut_through(1'b1);
  learn_stations(1);
  check_cell_capacity("after bring-up");

  // discard setup
  regs.table_write(TBL_VLAN, 7, vlan_entry(1 << 4, 1 << 4));
  regs.table_write(TBL_FILTER, sdu_handle, filter_entry(-1, 300));
  regs.table_write(TBL_STREAM_TCAM, 5, stream_entry(48'hff_ff_ff_ff_ff_ff, 1, 3, sdu_handle));
  regs.table_write(TBL_METER, red_meter, meter_entry(1, 0, 0, 0, 1'b0, 1'b0));
  regs.table_write(TBL_FILTER, red_handle, filter_entry(-1, 0, 1'b0, red_meter));
  regs.table_write(TBL_STREAM_TCAM, 7, stream_entry(48'hff_ff_ff_ff_ff_ff, 1, 4, red_handle));
  shaped_queue_map();
  shaped_stream(shaped_handle, 48'hff_ff_ff_ff_ff_ff, 1, 60, 80 * NS, 1600, 30, 64'd20_000 * NS);
  regs.table_write(TBL_QM_ADMIT, refuse_port, qm_admit_entry(2, 15, 1, 15));
  set_tolerant(refuse_port, 1'b1);
  load_ports = '{4, 5, 6, 7};
  if (NUM_PORTS > 12) begin
    load_ports.push_back(NUM_PORTS - 5);
    load_ports.push_back(NUM_PORTS - 4);
  end
  foreach (load_ports[i]) cut_discard_load(load_ports[i], 6);

  // 1 Gb/s to 1 Gb/s. A pause of 100 cycles is within the gap limit of 252,
  // one of 1,000 cycles is not and may end the copy early.
  frame = frame_to(pause_from, mac_of(pause_to), 1500, 1, 0);
  frame.pause_at = 600;
  frame.pause_cycles = 100;
  send(pause_from, frame);
  frame = frame_to(pause_from, mac_of(pause_to), 700, 1, 0);
  frame.pause_at = 300;
  frame.pause_cycles = 1000;
  send(pause_from, frame);
  sent_before = rx_drv[pause_from].sent;
  while (rx_drv[pause_from].sent == sent_before) @(posedge clk);
  gg_model_set_underrun_allowed(pause_to, 1);

  // a MAC that stops inside its frame, and one that pauses past the bound
  frame = frame_to(hang_from, mac_of(hang_to), 800, 1, 0);
  frame.hang_at = 400;
  send(hang_from, frame);
  frame = frame_to(pause_from, mac_of(pause_to), 1200, 1, 0);
  frame.pause_at = 200;
  frame.pause_cycles = 6000;
  send(pause_from, frame);
  gg_model_set_underrun_allowed(hang_to, 1);

  // a 10 Gb/s MAC that sends beats far past the maximum length and the bound
  if (NUM_PORTS > 12) begin
    send(endless_from, frame_to(endless_from, mac_of(endless_to), 9000, 1, 0));
    gg_model_set_underrun_allowed(endless_to, 1);
  end

  // the stopped MAC is let go after its bound, and a short frame closes the
  // one the receive unit has already ended
  repeat (7000) @(posedge clk);
  check(rx_drv[hang_from].hung, $sformatf("port %0d: the receive MAC is not stopped", hang_from));
  rx_drv[hang_from].abort = 1'b1;
  while (rx_drv[hang_from].abort) @(posedge clk);
  send(hang_from, frame_to(hang_from, mac_of(hang_to), 64, 1, 0));
  drain();
  check(gg_model_cut_count(pause_from, CNT_RX_BOUND) == 1 && gg_model_cut_count(hang_from, CNT_RX_BOUND) == 1 &&
        gg_model_cut_count(endless_from, CNT_RX_BOUND) == longint'(NUM_PORTS > 12),
        $sformatf("reception bound reached %0d, %0d and %0d times on ports %0d, %0d and %0d",
                  gg_model_cut_count(pause_from, CNT_RX_BOUND), gg_model_cut_count(hang_from, CNT_RX_BOUND),
                  gg_model_cut_count(endless_from, CNT_RX_BOUND), pause_from, hang_from, endless_from));

  // every port still forwards, cut through and stored
  for (int p = 0; p < NUM_PORTS - 1; p++) begin
    send(p, frame_to(p, mac_of((p + 1) % (NUM_PORTS - 1)), 1000, 1, 0));
    send(p, frame_to(p, mac_of((p + 2) % (NUM_PORTS - 1)), 100, 1, 0));
  end
  drain();
  regs.table_write(TBL_QM_ADMIT, refuse_port, qm_admit_entry(16, 1, 32, 1));
  check_counters();
  check_cell_capacity("after the stalled receive MACs");
endtask

// Admission at C_max and its return. Port 1 may hold no more than 12 cells
// in class 0, so a cut-through frame fits only while the class is empty, and
// every frame of the list below must find it empty again after the one
// before. A share of C_max - cells not given back at an EOF record refuses
// the next maximum-length frame, which this port does not tolerate.
task automatic test_cut_admission_return();
  /*verilator no_inline_task*/
  int from = 0, to = 1;
  int lengths[] = '{1518, 129, 1518, 200, 1518, 900, 1518, 1100, 1518, 1400, 1518};
  bring_up();
  set_cut_through(1'b1);
  learn_stations(1);
  regs.table_write(TBL_QM_ADMIT, to, qm_admit_entry(12, 15, 32, 1));
  for (int round = 0; round < 2; round++)
    foreach (lengths[i]) begin
      gg_frame frame = frame_to(from, mac_of(to), lengths[i], 1, 0);

      // an errored frame still gives back its share
      frame.tuser = round == 1 && lengths[i] != 1518;
      send(from, frame);
      drain();
    end
  check(gg_model_cut_frames() == 2 * lengths.size(),
        $sformatf("%0d of %0d frames cut through", gg_model_cut_frames(), 2 * lengths.size()));
  regs.table_write(TBL_QM_ADMIT, to, qm_admit_entry(16, 1, 32, 1));
endtask

task automatic run_cut_model_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "cut_commit_filter": test_cut_commit_filter();
    "cut_errored_copies": test_cut_errored_copies();
    "cut_mac_stall": test_cut_mac_stall();
    "cut_admission_return": test_cut_admission_return();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

function automatic bit is_cut_model_test(string name);
  return name inside {"cut_commit_filter", "cut_errored_copies", "cut_mac_stall", "cut_admission_return"};
endfunction
