// Read grant waits of the buffer under its worst-case load

// Longest wait of an urgent read in the buffer section (Read grant bound).
// Every other source goes ahead once and a due walker takes one slot in 8, so
// D <= N - 1 + ceil(D / 8), which gives B = floor((8N - 1) / 7).
function automatic int urgent_read_bound();
  int sources = NUM_PORTS + pmac_count();
  return (8 * sources - 1) / 7;
endfunction

function automatic gg_frame broadcast_frame(int from, int tclass, int len);
  int tag;
  return tagged_frame(from, 48'hff_ff_ff_ff_ff_ff, len, 1, tclass, tag);
endfunction

// Every transmit interface held, or let go in one cycle
task automatic hold_transmit(bit on);
  /*verilator no_inline_task*/
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (merge[p].enabled) merge[p].stall = on;
    else tx_mon[p].backpressure = on ? 100 : 0;
  end
endtask

// Frames at line rate into one receive interface for about the given cycles,
// to the 10 Gb/s ports. A 10 Gb/s interface starts with a long errored frame,
// which the discard walker takes once it ends.
task automatic buffer_background(int from, bit pmac_side, int cycles);
  /*verilator no_inline_task*/
  int spent = 0, n = 0;
  while (spent < cycles) begin
    int to = NUM_PORTS - 5 + (from + n) % 5;
    int len = $urandom_range(1518, 64), tclass = (n + from) % 8;
    bit errored = port_gbps(from) == 10 && n == 0;
    gg_frame frame;
    if (to == from) to = NUM_PORTS - 5 + (to + 1) % 5;
    if (pmac_side) tclass = n % 4;
    if (errored) len = 1518;
    frame = class_frame(from, to, tclass, len);
    frame.tuser = errored;
    if (pmac_side) pmac_rx_drv[from].pending.push_back(frame);
    else send(from, frame);
    spent += int'(wire_cycles(from, len)) * (is_pmac_port(from) ? 2 : 1);
    n++;
  end
endtask

// Every reader of the buffer at once. The transmit interfaces are held while
// long broadcasts of an express and a preemptable class are queued for every
// port, so each transmit unit holds a broadcast copy it has begun. Then every
// receive interface takes frames at line rate, and once the long errored ones
// among them have ended and gone to the discard walker, the transmit
// interfaces are let go in one cycle. Every MAC takes beats at the 10 Gb/s
// rate, so the continuing reads of all readers come due together, and the
// copies end together on the 10 Gb/s ports, where the first reads of the
// next frames then meet.
task automatic test_bm_read_wait();
  /*verilator no_inline_task*/
  int rounds = 4, release_delay = 420, bound = urgent_read_bound(), sources = NUM_PORTS + pmac_count();
  int express_from = NUM_PORTS - 4, pmac_from = NUM_PORTS - 3, aside = NUM_PORTS - 5, fast_gaps = 0;
  longint line_urgent_most;
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("release_delay=%d", release_delay));
  bring_up();
  learn_stations(1);
  for (int index = 0; index < pmac_count(); index++) begin
    int port = pmac_port(index);
    set_preempt(port, 8'h0f);
    merge_on(port);
    merge[port].pmac_fifo_limit = 4096;
    merge[port].pmac_beat_mcycles = 2048;
    rx_drv[port].byte_mcycles *= 2;
    pmac_rx_drv[port].byte_mcycles *= 2;
  end
  for (int p = 0; p < NUM_PORTS; p++) tx_mon[p].beat_mcycles = 2048;
  rd_probe_clear();

  for (int round = 0; round < rounds; round++) begin
    int ends_express = rx_end_cycles[express_from].size(), ends_pmac = rx_end_cycles[pmac_from].size();
    int ends_aside = rx_end_cycles[aside].size();
    hold_transmit(1'b1);

    // a long copy of each channel for every interface
    send(express_from, broadcast_frame(express_from, 7, 1518));
    send(pmac_from, broadcast_frame(pmac_from, 1, 1518));
    send(aside, class_frame(aside, express_from, 7, 1518));
    send(aside, class_frame(aside, pmac_from, 1, 1518));

    // the broadcasts are in, their copies dequeued and the FIFOs full
    while (rx_end_cycles[express_from].size() == ends_express || rx_end_cycles[pmac_from].size() == ends_pmac ||
           rx_end_cycles[aside].size() < ends_aside + 2)
      @(posedge clk);
    repeat (100) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      buffer_background(p, 1'b0, 2500);
      if (is_pmac_port(p)) buffer_background(p, 1'b1, 2500);
    end
    repeat (release_delay) @(posedge clk);
    hold_transmit(1'b0);
    drain();
  end

  // Copies of two broadcasts that end in one cycle start together on idle
  // ports. Each transmit unit reads a copy's first cell and then its second
  // one as urgent, so the urgent reads of the readers meet each other and
  // the first reads, while errored frames that end just before keep the
  // walker due and the 1 Gb/s ports write.
  rx_drv[express_from].byte_mcycles = 256;
  for (int round = 0; round < 2 * rounds; round++) begin
    send(HOST, broadcast_frame(HOST, 7, 1518));
    send(express_from, broadcast_frame(express_from, 1, 1518));
    for (int index = 0; index < pmac_count(); index++) begin
      int port = pmac_port(index);
      gg_frame frame;
      if (port == express_from) continue;
      frame = class_frame(port, HOST, 4, 700);
      frame.tuser = 1'b1;
      send(port, frame);
      frame = class_frame(port, HOST, 0, 700);
      frame.tuser = 1'b1;
      pmac_rx_drv[port].pending.push_back(frame);
    end
    for (int p = 0; p < NUM_PORTS; p++) if (port_gbps(p) == 1) buffer_background(p, 1'b0, 500);
    drain();
  end
  rx_drv[express_from].byte_mcycles = 512;
  line_urgent_most = rd_wait_most[RD_URGENT];

  // The rounds of the first part again, with every MAC but the express side
  // of the merge taking a beat in every cycle once let go. The readers then
  // need more read ops than the banks have, so their FIFOs run low and their
  // reads turn urgent together. A frame may have a gap at this rate
  // (transmit section), so gaps are counted here, not failed.
  for (int p = 0; p < NUM_PORTS; p++) begin
    tx_mon[p].gaps_allowed = 1'b1;
    merge[p].gaps_allowed = 1'b1;
  end
  for (int round = 0; round < rounds; round++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      tx_mon[p].beat_mcycles = 2048;
      merge[p].pmac_beat_mcycles = 2048;
    end
    hold_transmit(1'b1);
    send(express_from, broadcast_frame(express_from, 7, 1518));
    send(pmac_from, broadcast_frame(pmac_from, 1, 1518));
    repeat (900) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      buffer_background(p, 1'b0, 2500);
      if (is_pmac_port(p)) buffer_background(p, 1'b1, 2500);
    end
    repeat (release_delay) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      tx_mon[p].beat_mcycles = 0;
      merge[p].pmac_beat_mcycles = 0;
    end
    hold_transmit(1'b0);
    drain();
  end
  foreach (tx_mon[p]) fast_gaps += tx_mon[p].gap_cycles + merge[p].gap_cycles;

  $display("urgent reads: %0d granted, longest wait %0d cycles (source %0d, cycle %0d), bound %0d",
           rd_grants[RD_URGENT], rd_wait_most[RD_URGENT], rd_wait_source[RD_URGENT], rd_wait_cycle[RD_URGENT], bound);
  $display("urgent reads with every MAC at the line rate: longest wait %0d cycles", line_urgent_most);
  $display("gaps inside frames with the MACs at one beat per cycle: %0d cycles", fast_gaps);
  $display("continuing reads: %0d granted, longest wait %0d cycles (source %0d, cycle %0d), no bound of their own",
           rd_grants[RD_NEXT], rd_wait_most[RD_NEXT], rd_wait_source[RD_NEXT], rd_wait_cycle[RD_NEXT]);
  $display("first reads: %0d granted, longest wait %0d cycles (source %0d, cycle %0d)", rd_grants[RD_FIRST],
           rd_wait_most[RD_FIRST], rd_wait_source[RD_FIRST], rd_wait_cycle[RD_FIRST]);
  $display("requesting together: %0d of %0d readers (%05h up to cycle %0d), %0d urgent, %0d first reads",
           rd_most_readers, sources, rd_most_mask, rd_most_cycle, rd_most_urgent, rd_most_first);
  $display("writes: %0d requesting together, %0d granted; %0d discards walked", rd_most_writers, rd_write_grants,
           rd_walks);
  check(rd_grants[RD_URGENT] > 0, "no urgent read granted");
  check(rd_wait_most[RD_URGENT] <= bound,
        $sformatf("urgent read of source %0d waited %0d cycles, above the bound of %0d", rd_wait_source[RD_URGENT],
                  rd_wait_most[RD_URGENT], bound));

  // the load must reach the case the bound is built on
  check(rd_most_readers == sources, $sformatf("at most %0d of %0d readers requested together", rd_most_readers,
                                              sources));
  check(rd_walks > 0, "no discard reached the walker");
  preempt_report();
  check_preempt_counters();
endtask

task automatic run_buffer_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "bm_read_wait": test_bm_read_wait();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

function automatic bit is_buffer_test(string name);
  return name inside {"bm_read_wait"};
endfunction
