// Read grant waits of the buffer under its worst-case load

// Bound on the wait of a continuing read in the buffer section (Read grant
// bound), D <= 2N + F2 + 1 + D/8 + D x n10 / 21.5, solved for D. Every other
// source makes two first reads (F2), and n10 counts the other 10 Gb/s wires
// plus the partner of a reader on a preemption port.
function automatic int rd_grant_bound();
  int sources = NUM_PORTS + pmac_count(), wires = 0;
  real bound;
  for (int p = 0; p < NUM_PORTS; p++) if (port_gbps(p) == 10) wires++;
  if (pmac_count() == 0) wires--;
  bound = (2.0 * sources + 2.0 * (sources - 1) + 1.0) / (1.0 - 1.0 / 8.0 - real'(wires) / 21.5);
  return int'($ceil(bound));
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
  int rounds = 4, release_delay = 420, bound = rd_grant_bound(), sources = NUM_PORTS + pmac_count();
  int express_from = NUM_PORTS - 4, pmac_from = NUM_PORTS - 3, aside = NUM_PORTS - 5;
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

  $display("continuing reads: %0d granted, longest wait %0d cycles (source %0d, cycle %0d), bound %0d",
           rd_grants[RD_NEXT], rd_wait_most[RD_NEXT], rd_wait_source[RD_NEXT], rd_wait_cycle[RD_NEXT], bound);
  $display("first reads: %0d granted, longest wait %0d cycles (source %0d, cycle %0d)", rd_grants[RD_FIRST],
           rd_wait_most[RD_FIRST], rd_wait_source[RD_FIRST], rd_wait_cycle[RD_FIRST]);
  $display("requesting together: %0d of %0d readers (%05h up to cycle %0d), %0d first reads, %0d writers; %0d write grants, %0d discards walked",
           rd_most_readers, sources, rd_most_mask, rd_most_cycle, rd_most_first, rd_most_writers, rd_write_grants, rd_walks);
  check(rd_grants[RD_NEXT] > 0, "no continuing read granted");
  check(rd_wait_most[RD_NEXT] <= bound,
        $sformatf("continuing read of source %0d waited %0d cycles, above the bound of %0d", rd_wait_source[RD_NEXT],
                  rd_wait_most[RD_NEXT], bound));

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
