// Shaper credit of waiting classes on a preemption port

localparam int CBS_IDLE_MBPS = 2000;
localparam int CBS_HI_CREDIT = 100000;
localparam int CBS_LO_CREDIT = -100000;

// The class of a frame on the wire, from its sent length
localparam int CBS_CODES = 4;

// Two classes shaped to 2 Gb/s on preemption port 8 under active preemption,
// each offered 3 Gb/s of long frames, so both always wait. An unshaped class
// of each channel keeps dequeuing beside them: class 4 with 64-byte frames at
// 4 Gb/s on the express channel, so that an express dequeue comes every
// 170 ns or so, and class 0 with long frames at 5 Gb/s on the
// preemptable one, behind which a shaped class waits with positive credit.
// Every express dequeue hides the port's heads for a while, and a shaped
// class that waits with positive credit through that gap must keep its
// credit. Each shaped class must send its idle slope's share of the wire over
// the run. +shaped=split shapes class 6 (express) and class 2 (preemptable),
// +shaped=express classes 6 and 5, and +shaped=pmac classes 3 and 2.
task automatic test_preempt_cbs_hidden();
  /*verilator no_inline_task*/
  int port = pmac_port(0), run_us = 150, rate = port_gbps(port) * 1000;
  int shaped[2], tclass_of[CBS_CODES], counts[CBS_CODES];
  real bits[CBS_CODES], first_ns[CBS_CODES], last_ns[CBS_CODES];
  string mode = "split";
  void'($value$plusargs("run_us=%d", run_us));
  void'($value$plusargs("shaped=%s", mode));
  case (mode)
    "express": shaped = '{6, 5};
    "pmac": shaped = '{3, 2};
    default: shaped = '{6, 2};
  endcase
  tclass_of = '{shaped[0], shaped[1], 4, 0};
  if (!EN_CBS || pmac_count() == 0) begin
    fail("the test needs the credit-based shaper and a preemption port");
    return;
  end

  bring_up();
  learn_stations(1);
  set_preempt(port, 8'h0f);
  merge_on(port);
  merge[port].keep_frames = 1'b1;
  foreach (shaped[i])
    regs.table_write(TBL_CBS, port * 8 + shaped[i],
                     cbs_entry(CBS_IDLE_MBPS * 2048 / 10, (CBS_IDLE_MBPS - rate) * 2048 / 10, CBS_HI_CREDIT,
                               CBS_LO_CREDIT));

  // The shaped classes come from ports 9 and 10 at 3 Gb/s, class 4 from
  // port 11 at 4 Gb/s and class 0 from ports 0 to 4 at 1 Gb/s each. The sent
  // length (the tag is stripped) tells the class on the wire.
  rx_drv[NUM_PORTS - 4].byte_mcycles = 256 * 10 / 3;
  rx_drv[NUM_PORTS - 3].byte_mcycles = 256 * 10 / 3;
  rx_drv[NUM_PORTS - 2].byte_mcycles = 256 * 10 / 4;
  for (int code = 0; code < CBS_CODES; code++) begin
    int sources = code == 3 ? 5 : 1;
    for (int k = 0; k < sources; k++) begin
      int from = code == 3 ? k : NUM_PORTS - 4 + code;
      real offered_ns = 0.0;
      while (offered_ns < run_us * 1000.0) begin
        int sent;
        if (code == 2) sent = 62;
        else sent = $urandom_range(1496, code == 3 ? 1200 : 800) / CBS_CODES * CBS_CODES + code;
        send(from, class_frame(from, port, tclass_of[code], sent + 4));
        offered_ns += real'(sent + 4 + 20) * real'(rx_drv[from].byte_mcycles) * 3.125 / 1000.0;
      end
    end
  end
  watchdog_cycles = 200000 + run_us * 1000;
  drain(watchdog_cycles);

  // frame time of each class on the wire, cuts left out
  bits = '{default: 0.0};
  counts = '{default: 0};
  foreach (merge[port].sent_frames[k]) begin
    gg_merge_frame frame = merge[port].sent_frames[k];
    int code = frame.data.size() % CBS_CODES, len = frame.data.size();
    if (counts[code] == 0) first_ns[code] = frame.segment_start[0];
    last_ns[code] = frame.segment_end[frame.segment_end.size()-1];
    bits[code] += real'((len < 60 ? 60 : len) + 24) * 8.0;
    counts[code]++;
  end

  // A class that waits all along sends its idle slope's share of the time.
  // It may fall short by one cycle of sending per frame (whole cycles), the
  // four cycles of slope the model tolerates per start, and the hold of its
  // own credit after each of its dequeues, and it may run ahead by the lead of
  // 24 cycles of idle slope per start. One longest frame covers the ends.
  for (int i = 0; i < 2; i++) begin
    real window = last_ns[i] - first_ns[i], share, expected = real'(CBS_IDLE_MBPS) / 1000.0;
    real idle_part = real'(CBS_IDLE_MBPS) / real'(rate), frame_ns = 1542.0 * 8.0 / port_gbps(port);
    real low, high;
    int hold_cycles = QM_HEAD_LAT + NUM_PORTS + pmac_count() - 1;
    if (counts[i] < 2 || window <= 0.0) begin
      fail($sformatf("class %0d: only %0d frames on the wire", tclass_of[i], counts[i]));
      continue;
    end
    share = bits[i] / window;
    low = expected - (counts[i] * 3.125 * (1.0 + 4.0 + hold_cycles * idle_part) + frame_ns) / window * port_gbps(port);
    high = expected + (counts[i] * 3.125 * (24.0 * idle_part + 4.0) + frame_ns) / window * port_gbps(port);
    $display("class %0d (%0s): %0d frames, %.4f Gb/s over %.1f us, idle slope %.3f Gb/s, allowed %.4f to %.4f",
             tclass_of[i], is_preemptable(port, tclass_of[i]) ? "preemptable" : "express", counts[i], share,
             window / 1000.0, expected, low, high);
    check(share >= low, $sformatf("class %0d sends %.4f Gb/s, below its idle slope of %.3f Gb/s", tclass_of[i],
                                  share, expected));
    check(share <= high, $sformatf("class %0d sends %.4f Gb/s, above its idle slope of %.3f Gb/s", tclass_of[i],
                                   share, expected));
  end
  for (int i = 2; i < CBS_CODES; i++)
    $display("class %0d (unshaped): %0d frames, %.4f Gb/s over %.1f us", tclass_of[i], counts[i],
             counts[i] > 1 ? bits[i] / (last_ns[i] - first_ns[i]) : 0.0, (last_ns[i] - first_ns[i]) / 1000.0);
  check(merge[port].cuts > 0, "no preemptable frame was cut");
  finish_preempt_test();
endtask

function automatic bit is_preemptable(int port, int tclass);
  return is_pmac_port(port) && tclass < 4;
endfunction

task automatic run_cbs_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "preempt_cbs_hidden": test_preempt_cbs_hidden();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

function automatic bit is_cbs_test(string name);
  return name inside {"preempt_cbs_hidden"};
endfunction
