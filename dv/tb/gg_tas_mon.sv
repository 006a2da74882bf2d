// Time-aware gate monitor of the transmit ports
module gg_tas_mon
  import gg_pkg::*;
  import gg_tb_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter bit EN_TAS = 1'b1,
    parameter int TIME_ZERO_DELAY = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [NUM_PORTS-1:0]             rx_tvalid,
    input logic [NUM_PORTS-1:0]             rx_tready,
    input logic [NUM_PORTS-1:0][BEAT_W-1:0] rx_tdata,
    input logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep,
    input logic [NUM_PORTS-1:0]             rx_tlast,
    input logic [NUM_PORTS-1:0]             tx_tvalid,
    input logic [NUM_PORTS-1:0]             tx_tready,
    input logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_tdata,
    input logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep,
    input logic [NUM_PORTS-1:0]             tx_tlast,
    input logic                             axil_awvalid,
    input logic                             axil_awready,
    input logic [         15:0]             axil_awaddr,
    input logic                             axil_wvalid,
    input logic                             axil_wready,
    input logic [         31:0]             axil_wdata,
    input logic                             axil_bvalid,
    input logic                             axil_bready
);

  localparam int ENTRIES = 64;
  // DA, SA, VLAN tag and R-TAG ahead of the payload tag
  localparam int HEAD_BYTES = 32;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;
  localparam longint INCR_RESET = 64'h0320_0000;
  localparam real UNITS_PER_NS = 16777216.0;
  localparam longint SWAP_AHEAD_NS = 512;
  localparam longint CUT_RANGE_NS = 64'd1 << 30;

  // Selector and transmit path bounds of the transmit specification
  localparam int ENTRY_SHOW_CYCLES = 5;
  localparam int CATCH_UP_CYCLES = 5;
  localparam int CUT_FROM_CYCLES = 3;
  localparam int COMMIT_TO_BEAT = 8;
  localparam int COMMIT_AFTER_START = 3;
  localparam int COMMIT_LEAD_CYCLES = 25;
  localparam real FIRST_BEAT_HOLD_NS = 50.0;

  // On an idle port J is at most 24 cycles ahead of the commit, and the first
  // beat follows within 16 cycles of the commit or E while the buffer grants
  // promptly. We allow twice that before an offer that did not wait for the
  // frame before.
  localparam int IDLE_COMMIT_CYCLES = 80;

  // The design converts close times with gPTP time in whole ns, so we allow
  // one ns on the frame end.
  localparam real END_TOL_NS = 1.0;

  localparam logic [15:0] ADDR_STAGE0 = 16'h0060;
  localparam logic [15:0] ADDR_CMD = 16'h0080;
  localparam logic [15:0] ADDR_TIME_INCR = 16'h0028;
  localparam logic [15:0] ADDR_PTP_INCR = 16'h002C;
  localparam logic [15:0] ADDR_PTP_STEP0 = 16'h0030;
  localparam logic [15:0] ADDR_PTP_STEP1 = 16'h0034;
  localparam logic [15:0] ADDR_PTP_STEP2 = 16'h0038;

  // Accumulator of local or gPTP time in 2^-24 ns, one segment per increment
  // write or step
  class gg_time_line;
    longint zero_cycle;
    longint seg_start[$];
    longint seg_incr[$];
    longint seg_base[$];

    function void clear(longint zero);
      zero_cycle = zero;
      seg_start.delete();
      seg_incr.delete();
      seg_base.delete();
    endfunction

    function longint acc(longint at_cycle);
      longint start = zero_cycle, incr = INCR_RESET, base = 0;
      if (at_cycle < zero_cycle) return 0;
      for (int i = 0; i < seg_start.size(); i++)
      if (seg_start[i] <= at_cycle) begin
        start = seg_start[i];
        incr  = seg_incr[i];
        base  = seg_base[i];
      end
      return base + (at_cycle - start) * incr;
    endfunction

    function longint incr_at(longint at_cycle);
      longint incr = INCR_RESET;
      for (int i = 0; i < seg_start.size(); i++) if (seg_start[i] <= at_cycle) incr = seg_incr[i];
      return incr;
    endfunction

    function longint whole_ns(longint at_cycle);
      return acc(at_cycle) >>> 24;
    endfunction

    function real ns(longint at_cycle);
      return real'(acc(at_cycle)) / UNITS_PER_NS;
    endfunction

    // A new increment first counts in the sum that ends cycle H + 1
    function void set_incr(longint write_cycle, longint incr);
      longint start = write_cycle + 1;
      longint base = acc(start);
      seg_start.push_back(start);
      seg_incr.push_back(incr);
      seg_base.push_back(base);
    endfunction

    // A step is added once, in the sum that ends cycle H + 1
    function void step(longint write_cycle, longint step_units);
      longint start = write_cycle + 2;
      longint base = acc(start) + step_units;
      seg_incr.push_back(incr_at(start));
      seg_start.push_back(start);
      seg_base.push_back(base);
    endfunction

    function bit changes_in(longint from_cycle, longint to_cycle);
      foreach (seg_start[i]) if (seg_start[i] > from_cycle && seg_start[i] <= to_cycle) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  gg_time_line ptp_line = new();
  gg_time_line local_line = new();
  longint zero_cycle;
  bit rst_seen;
  longint step_cycle = -1;
  longint rate_cycle = -1;

  // A gate list as handed to the engine, or the disabled state of a stop
  class gg_tas_list;
    int port;
    bit running;
    bit [7:0] disabled;
    longint base_ns;
    longint cycle_ns;
    int length;
    bit [7:0] gates[ENTRIES];
    longint interval_ns[ENTRIES];
    longint handed_cycle;
    bit placed;
    longint swap_ns;
    longint done_cycle;

    function longint entry_start(int entry);
      longint start = 0;
      for (int i = 0; i < entry; i++) start += interval_ns[i];
      return start;
    endfunction

    // An entry that runs past the cycle end is cut there, and the last one is
    // stretched to it
    function longint entry_length(int entry);
      longint start = entry_start(entry), stop;
      if (start >= cycle_ns) return 0;
      stop = start + interval_ns[entry];
      if (entry == length - 1 || stop > cycle_ns) stop = cycle_ns;
      return stop - start;
    endfunction

    function int next_entry(int entry);
      if (entry + 1 >= length || entry_start(entry + 1) >= cycle_ns) return 0;
      return entry + 1;
    endfunction
  endclass

  // Entry of a list that the engine shows, from the cycle gPTP time reaches it
  class gg_tas_shown;
    longint from_cycle;
    longint judged_from;
    gg_tas_list list;
    int entry;
    longint end_ns;
  endclass

  gg_tas_shown shown[NUM_PORTS][$];
  gg_tas_list waiting[NUM_PORTS][$];
  gg_tas_list changes[NUM_PORTS][$];
  longint last_advance[NUM_PORTS];

  // Admin state, as written
  bit [7:0] admin_gates[NUM_PORTS][ENTRIES];
  longint admin_interval_ns[NUM_PORTS][ENTRIES];

  // Port tables that the judgement needs
  int rate_mbps[NUM_PORTS];
  int prio_to_class[NUM_PORTS][8];
  int default_prio[NUM_PORTS];

  // Classes named by the test, by payload tag
  int test_class[int];

  // Received frames, by payload tag: in_port * 16 + vlan_tagged * 8 + pcp
  int rx_info[int];

  // Results the tests read
  int frames_judged[NUM_PORTS];
  int frames_disabled[NUM_PORTS];
  int frames_after_step[NUM_PORTS];
  int frames_after_rate[NUM_PORTS];
  int over_entry_edge[NUM_PORTS][8];
  int over_cycle_edge[NUM_PORTS][8];
  int over_list_change[NUM_PORTS];
  int early_starts[NUM_PORTS];
  int wire_behind[NUM_PORTS];
  real least_slack_ns[NUM_PORTS];
  int violations;
  bit trace;

  // The frame before, by the first accepted beat and its estimated end
  longint prev_first[NUM_PORTS];
  longint prev_last[NUM_PORTS];
  real prev_est_end[NUM_PORTS];
  real wire_free[NUM_PORTS];

  initial trace = $test$plusargs("tas_trace");

  function automatic gg_tas_list disabled_list(bit [7:0] gates);
    gg_tas_list list = new();
    list.running  = 1'b0;
    list.disabled = gates;
    return list;
  endfunction

  // An entry is judged from five cycles after it is shown, while the disabled
  // gates of a stop or change are judged from D + 3 itself. The entry before
  // stays allowed for the five cycles, because D is seen here on the bus.
  function automatic void show(int port, longint from_cycle, gg_tas_list list, int entry,
                               longint end_ns, bit at_once = 1'b0);
    gg_tas_shown record = new();
    record.from_cycle = from_cycle;
    record.judged_from = at_once ? from_cycle : from_cycle + ENTRY_SHOW_CYCLES;
    record.list = list;
    record.entry = entry;
    record.end_ns = end_ns;
    shown[port].push_back(record);
  endfunction

  function automatic void clear(longint zero);
    ptp_line.clear(zero);
    local_line.clear(zero);
    for (int p = 0; p < NUM_PORTS; p++) begin
      shown[p].delete();
      waiting[p].delete();
      changes[p].delete();
      show(p, 0, disabled_list(8'hff), 0, NEVER);
      last_advance[p] = 0;
      prev_first[p] = -1;
      prev_last[p] = -1;
      rate_mbps[p] = 10_000;
      default_prio[p] = 0;
      for (int prio = 0; prio < 8; prio++) prio_to_class[p][prio] = prio;
      for (int e = 0; e < ENTRIES; e++) begin
        admin_gates[p][e] = '0;
        admin_interval_ns[p][e] = 0;
      end
    end
    rx_info.delete();
  endfunction

  function automatic void name_class(int tag, int tclass);
    test_class[tag] = tclass;
  endfunction

  // gPTP time in ns of a cycle, for the tests
  function automatic real ptp_ns_at(longint at_cycle);
    return ptp_line.ns(at_cycle);
  endfunction

  function automatic longint ptp_whole_ns_at(longint at_cycle);
    return ptp_line.whole_ns(at_cycle);
  endfunction

  // Frame time in local ns, from the time per byte the selector derives
  function automatic real frame_ns(int port, int len);
    longint tpb = rate_mbps[port] < 2 ? 64'h0fff_ffff :
        ((64'd8000 << 16) + rate_mbps[port] - 1) / rate_mbps[port];
    return real'(longint'((len < 60 ? 60 : len) + 24) * tpb) / 65536.0;
  endfunction

  // Gate engine

  // A change takes effect at the first cycle boundary of its schedule later
  // than t + 512 ns, t being gPTP time one cycle before it is handed over
  function automatic void place(gg_tas_list list, longint at_cycle);
    longint t = ptp_line.whole_ns(at_cycle - 1) + SWAP_AHEAD_NS;
    list.handed_cycle = at_cycle;
    list.placed = 1'b1;
    list.swap_ns = list.base_ns;
    if (list.base_ns <= t)
      list.swap_ns = list.base_ns + ((t - list.base_ns) / list.cycle_ns + 1) * list.cycle_ns;
    changes[list.port].push_back(list);
    if (trace)
      $display(
          "gate monitor: cycle %0d: list handed over, swap at gPTP %0d ns", at_cycle, list.swap_ns
      );
  endfunction

  // The engine moves to the next entry once gPTP time reaches the end of the
  // current one. It does not notice a step, so after a forward step it
  // catches up one entry every five cycles, and after a backward step it holds
  // the current entry until its end comes again.
  function automatic void engine_cycle(int port, longint at_cycle, longint now_ns);
    gg_tas_shown current = shown[port][$];

    if (waiting[port].size() > 0 && !waiting[port][0].placed) place(waiting[port][0], at_cycle);
    if (waiting[port].size() > 0 && now_ns >= waiting[port][0].swap_ns) begin
      gg_tas_list list = waiting[port].pop_front();
      list.done_cycle = at_cycle;
      show(port, at_cycle, list, 0, list.swap_ns + list.entry_length(0));
      last_advance[port] = at_cycle;
      if (trace)
        $display(
            "gate monitor: cycle %0d: port %0d list swapped in at %0d ns", at_cycle, port, now_ns
        );
      return;
    end

    if (current.list.running && now_ns >= current.end_ns && at_cycle - last_advance[port] >= CATCH_UP_CYCLES)
    begin
      int entry = current.list.next_entry(current.entry);
      show(port, at_cycle, current.list, entry, current.end_ns + current.list.entry_length(entry));
      last_advance[port] = at_cycle;
    end
  endfunction

  // Change whose cut applies to a commit in a cycle
  function automatic gg_tas_list cut_at(int port, longint at_cycle);
    foreach (changes[port][i]) begin
      gg_tas_list list = changes[port][i];
      if (list.handed_cycle + CUT_FROM_CYCLES <= at_cycle && at_cycle < list.done_cycle)
        return list;
    end
    return null;
  endfunction

  // Close time in gPTP ns of a class under a shown entry, NEVER for a gate
  // that never closes, -1 for a closed gate
  function automatic longint close_of(int port, gg_tas_shown record, int tclass, longint at_cycle);
    gg_tas_list list = record.list;
    gg_tas_list change = cut_at(port, at_cycle);
    longint close = NEVER;
    if (!list.running) begin
      if (!list.disabled[tclass]) return -1;
    end else begin
      longint walked = 0;
      int entry = record.entry;
      if (!list.gates[entry][tclass]) return -1;
      close = record.end_ns;
      forever begin
        entry = list.next_entry(entry);
        if (!list.gates[entry][tclass]) break;
        close += list.entry_length(entry);
        walked += list.entry_length(entry);
        if (walked >= list.cycle_ns) begin
          close = NEVER;
          break;
        end
      end
    end
    if (change != null && change.swap_ns - ptp_line.whole_ns(
            at_cycle
        ) <= CUT_RANGE_NS && close >= change.swap_ns)
      close = change.gates[0][tclass] ? change.swap_ns + change.entry_length(0) : change.swap_ns;
    return close;
  endfunction

  // Register writes. A write is performed in the cycle before its response,
  // and the reference model learns gPTP trims and steps from here.
  logic [15:0] aw_queue[$];
  logic [31:0] w_queue[$];
  bit b_held;
  bit [255:0] staged;
  logic [31:0] step_low, step_high;

  function automatic void take_write(logic [15:0] addr, logic [31:0] data, longint at_cycle);
    if (addr >= ADDR_STAGE0 && addr < ADDR_STAGE0 + 32)
      staged[32*((addr-ADDR_STAGE0)>>2)+:32] = data;
    case (addr)
      ADDR_TIME_INCR: local_line.set_incr(at_cycle, longint'(data));
      ADDR_PTP_INCR: begin
        ptp_line.set_incr(at_cycle, longint'(data));
        gg_model_ptp_incr(at_cycle, int'(data));
        rate_cycle = at_cycle;
      end
      ADDR_PTP_STEP0: step_low = data;
      ADDR_PTP_STEP1: step_high = data;
      ADDR_PTP_STEP2: begin
        ptp_line.step(at_cycle, longint'({step_high, step_low}) <<< 8);
        gg_model_ptp_step(at_cycle, longint'({step_high, step_low}));
        step_cycle = at_cycle;
      end
      default: ;
    endcase
    if (addr == ADDR_CMD && !data[24]) take_commit(int'(data[20:16]), int'(data[15:0]), at_cycle);
  endfunction

  function automatic void take_commit(int table_id, int index, longint at_cycle);
    case (table_id)
      int'(TBL_PORT_IN): if (index < NUM_PORTS) default_prio[index] = int'(staged[14:12]);
      int'(TBL_PORT_OUT):
      if (index < NUM_PORTS) begin
        rate_mbps[index] = int'(staged[15:0]);
        for (int prio = 0; prio < 8; prio++)
        prio_to_class[index][prio] = int'(staged[16+3*prio+:3]);
      end
      int'(TBL_TAS_GCL):
      if (index / ENTRIES < NUM_PORTS) begin
        admin_gates[index/ENTRIES][index%ENTRIES] = staged[7:0];
        admin_interval_ns[index/ENTRIES][index%ENTRIES] = longint'(staged[39:8]);
      end
      int'(TBL_TAS): if (index < NUM_PORTS && staged[112] && EN_TAS) take_change(index, at_cycle);
      default: ;
    endcase
  endfunction

  // A stop acts at once and cancels a waiting change. A change with enable
  // set is handed over at once, or a cycle after the one before it swaps in.
  function automatic void take_change(int port, longint at_cycle);
    gg_tas_list list = new();
    list.running = staged[111];
    list.disabled = staged[110:103];
    list.base_ns = longint'(staged[63:0]);
    list.cycle_ns = longint'(staged[95:64]);
    list.length = int'(staged[102:96]);
    list.done_cycle = NEVER;
    list.port = port;
    if (list.running && (list.cycle_ns == 0 || list.length < 1 || list.length > ENTRIES))
      list.running = 1'b0;
    if (!list.running) begin
      foreach (waiting[port][i]) waiting[port][i].done_cycle = at_cycle + CUT_FROM_CYCLES;
      waiting[port].delete();
      show(port, at_cycle + CUT_FROM_CYCLES, list, 0, NEVER, 1'b1);
      $display("gate monitor: port %0d list stops in cycle %0d, disabled gates %02h", port,
               at_cycle, list.disabled);
      return;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      list.gates[e] = admin_gates[port][e];
      list.interval_ns[e] = admin_interval_ns[port][e];
    end

    // until the swap, a port with no list running shows the disabled gates just written
    if (!shown[port][$].list.running)
      show(port, at_cycle + CUT_FROM_CYCLES, disabled_list(list.disabled), 0, NEVER, 1'b1);
    waiting[port].push_back(list);
    if (waiting[port].size() == 1) place(list, at_cycle);
    $display("gate monitor: port %0d list written at gPTP %0d ns, swap at %0d ns", port,
             ptp_line.whole_ns(at_cycle), list.placed ? list.swap_ns : -1);
  endfunction

  // Frame judgement

  // Beats of the frames in progress
  byte unsigned rx_head[NUM_PORTS][HEAD_BYTES];
  int rx_len[NUM_PORTS];
  byte unsigned tx_head[NUM_PORTS][HEAD_BYTES];
  int tx_len[NUM_PORTS];
  bit tx_offered[NUM_PORTS];
  longint tx_offer_cycle[NUM_PORTS];
  longint tx_first_cycle[NUM_PORTS];

  function automatic int beat_bytes(logic [KEEP_W-1:0] keep, logic last);
    int count = 0;
    if (!last) return 8;
    for (int i = 0; i < 8; i++) if (keep[i]) count = i + 1;
    return count;
  endfunction

  function automatic int payload_tag(byte unsigned head[HEAD_BYTES], output bit vlan_tagged,
                                     output int pcp);
    int at, tag = 0;
    vlan_tagged = head[12] == 8'h81 && head[13] == 8'h00;
    pcp = vlan_tagged ? int'(head[14] >> 5) : 0;
    at = vlan_tagged ? 18 : 14;
    if (head[at-2] == 8'hf1 && head[at-1] == 8'hc1) at += 6;
    for (int i = 0; i < 4; i++) tag = (tag << 8) | int'(head[at+i]);
    return tag;
  endfunction

  function automatic int class_of(int port, byte unsigned head[HEAD_BYTES]);
    bit vlan_tagged;
    int pcp, tag = payload_tag(head, vlan_tagged, pcp);
    if (test_class.exists(tag)) return test_class[tag];
    if (rx_info.exists(tag)) begin
      int info = rx_info[tag];
      int prio = (info & 8) != 0 ? info & 7 : default_prio[info>>4];
      return prio_to_class[port][prio];
    end
    return -1;
  endfunction

  // Cycles at which a commit may have judged a record, for the record's range
  // within [low, high]: its ends and every step, rate change or cut change
  // in between, where the offset between the two times or the cut moves
  function automatic void candidates(int port, longint low, longint high, ref longint at[$]);
    at.push_back(low);
    at.push_back(high);
    foreach (ptp_line.seg_start[i]) begin
      if (ptp_line.seg_start[i] > low && ptp_line.seg_start[i] <= high)
        at.push_back(ptp_line.seg_start[i]);
      if (ptp_line.seg_start[i] - 1 > low && ptp_line.seg_start[i] - 1 <= high)
        at.push_back(ptp_line.seg_start[i] - 1);
    end
    foreach (local_line.seg_start[i])
    if (local_line.seg_start[i] > low && local_line.seg_start[i] <= high)
      at.push_back(local_line.seg_start[i]);
    foreach (changes[port][i]) begin
      longint
          from = changes[port][i].handed_cycle + CUT_FROM_CYCLES, to = changes[port][i].done_cycle;
      if (from > low && from <= high) at.push_back(from);
      if (from - 1 > low && from - 1 <= high) at.push_back(from - 1);
      if (to > low && to <= high) at.push_back(to);
      if (to - 1 > low && to - 1 <= high) at.push_back(to - 1);
    end
  endfunction

  // Every frame that a commit judged against its gate must end on the wire
  // by the close time that the commit saw. The wire start is the later of the
  // accepted first beat and the wire end of the frames before, which chains
  // from each accepted first beat as the selector keeps it. The MAC may hold
  // tready low on a first beat for up to 50 ns from the later of the offer and
  // the estimated end of the frame before, and the guard band covers that. A
  // longer hold delays the frame in a way the gate cannot prevent, so such a
  // frame is judged as if accepted at the end of the bound. The ports do not
  // show the commit, so we accept the frame when some cycle from the earliest
  // commit after the frame before to eight cycles before the offer allows it.
  function automatic void frame_sent(int port, longint offer_cycle, longint first_cycle, int len,
                                     byte unsigned head[HEAD_BYTES]);
    int  tclass = class_of(port, head);
    real frame_time = frame_ns(port, len);
    real offer_local = local_line.ns(offer_cycle), first_local = local_line.ns(first_cycle);
    bit behind = 1'b0;
    real start_local, end_local;
    real best_end = 0, best_start = 0, best_slack = 0, wire_start, wire_end;
    longint best_close = -1, best_cycle = -1, low, high;
    gg_tas_shown best_record = null;
    bit gated = 1'b0, found = 1'b0;

    start_local = offer_local;
    if (prev_first[port] >= 0 && prev_est_end[port] > start_local) begin
      start_local = prev_est_end[port];
      behind = 1'b1;
    end
    if (first_local > start_local)
      start_local = first_local < start_local + FIRST_BEAT_HOLD_NS ?
          first_local : start_local + FIRST_BEAT_HOLD_NS;
    if (prev_first[port] >= 0 && wire_free[port] > start_local) begin
      behind = 1'b1;
      start_local = wire_free[port];
      wire_behind[port]++;
    end
    end_local = start_local + frame_time;

    // commit window
    high = offer_cycle - COMMIT_TO_BEAT;
    low = zero_cycle;
    if (prev_first[port] >= 0) begin
      longint lead_cycle = prev_first[port] + longint'($floor(
          (prev_est_end[port] - local_line.ns(
              prev_first[port]
          )) / (real'(local_line.incr_at(
              prev_first[port]
          )) / UNITS_PER_NS)
      )) - COMMIT_LEAD_CYCLES;
      low = prev_first[port] + COMMIT_AFTER_START;
      if (lead_cycle > low) low = lead_cycle;
    end
    if (!behind && offer_cycle > prev_last[port] + 1 && offer_cycle - IDLE_COMMIT_CYCLES > low)
      low = offer_cycle - IDLE_COMMIT_CYCLES;
    if (low > high) low = high;

    // every shown record that a commit in the window judged
    for (int i = shown[port].size() - 1; i >= 0; i--) begin
      gg_tas_shown record = shown[port][i];
      longint from = record.judged_from, to = high;
      longint at[$];
      if (i + 1 < shown[port].size()) to = shown[port][i+1].from_cycle + ENTRY_SHOW_CYCLES - 1;
      if (to > high) to = high;
      if (from < low) from = low;
      if (from > to) begin
        if (to < low) break;
        continue;
      end
      if (record.list.running || record.list.disabled != 8'hff || cut_at(
              port, from
          ) != null || cut_at(
              port, to
          ) != null)
        gated = 1'b1;
      if (tclass < 0) continue;
      candidates(port, from, to, at);
      foreach (at[k]) begin
        longint close = close_of(port, record, tclass, at[k]);
        real offset = real'(ptp_line.whole_ns(at[k])) - local_line.ns(at[k]);
        real slack;
        bit fits;
        if (close < 0) continue;
        slack = close == NEVER ? 1.0e15 : real'(close) - (end_local + offset);
        fits  = slack >= -END_TOL_NS;
        if ((fits && (!found || slack > best_slack)) || (!found && !fits && (best_close < 0 || slack > best_slack)))
        begin
          best_close = close;
          best_slack = slack;
          best_end = end_local + offset;
          best_start = start_local + offset;
          best_record = record;
          best_cycle = at[k];
        end
        if (fits) found = 1'b1;
      end
    end

    // estimate and wire end of this frame for the next
    if (local_line.ns(first_cycle) < prev_est_end[port] && prev_first[port] >= 0)
      early_starts[port]++;
    prev_first[port] = first_cycle;
    prev_est_end[port] = first_local + frame_time;
    wire_start = first_local > wire_free[port] ? first_local : wire_free[port];
    wire_end = wire_start + frame_time;
    wire_free[port] = wire_end;

    if (!gated) return;
    if (tclass < 0) begin
      fail($sformatf("port %0d: frame under a gate list, but its class is unknown", port));
      return;
    end
    if (step_cycle >= 0 && step_cycle < offer_cycle) frames_after_step[port]++;
    if (rate_cycle >= 0 && rate_cycle < offer_cycle) frames_after_rate[port]++;
    frames_judged[port]++;
    if (trace)
      $display(
          "gate monitor: port %0d class %0d len %0d offered %0d first %0d commit %0d..%0d judged %0d: gPTP %0.1f to %0.1f ns, close %0d, wire end %0.1f",
          port,
          tclass,
          len,
          offer_cycle,
          first_cycle,
          low,
          high,
          best_cycle,
          best_start,
          best_end,
          best_close,
          wire_end + best_end - end_local
      );
    if (!found) begin
      violations++;
      if (best_close < 0)
        fail($sformatf(
             "port %0d: class %0d frame of %0d bytes offered in cycle %0d, but its gate was closed in every cycle from %0d to %0d in which it could have been committed",
             port,
             tclass,
             len,
             offer_cycle,
             low,
             high
             ));
      else
        fail($sformatf(
             "port %0d: class %0d frame of %0d bytes offered in cycle %0d ends at gPTP %0.1f ns on the wire, its gate closes at %0d ns",
             port,
             tclass,
             len,
             offer_cycle,
             best_end,
             best_close
             ));
      return;
    end
    if (best_close != NEVER) check_rate_bound(port, tclass, len, best_cycle, end_local, best_close);
    if (!best_record.list.running) frames_disabled[port]++;
    if (best_close != NEVER) begin
      if (best_slack < least_slack_ns[port]) least_slack_ns[port] = best_slack;
    end
    count_edges(port, tclass, best_record, best_start, best_end);
  endfunction

  // The selector places the frame by the offset between the two times at the
  // judgement, as if both ran at the same rate from then on. When they do
  // not, the frame ends in gPTP time up to (J + frame time - now) x r past
  // where the judgement put it, r being the relative rate.
  function automatic void check_rate_bound(int port, int tclass, int len, longint judged_cycle,
                                           real end_local, longint close);
    real local_incr = real'(local_line.incr_at(judged_cycle)) / UNITS_PER_NS;
    real ptp_incr = real'(ptp_line.incr_at(judged_cycle)) / UNITS_PER_NS;
    real cycles = (end_local - local_line.ns(judged_cycle)) / local_incr;
    longint whole = judged_cycle + longint'($floor(cycles));
    real end_ptp = ptp_line.ns(whole) + (cycles - $floor(cycles)) * ptp_incr;
    real rate = (ptp_incr > local_incr ? ptp_incr - local_incr : local_incr - ptp_incr) / local_incr;
    real bound = real'(close) + (end_ptp - real'(ptp_line.whole_ns(
        judged_cycle
    ))) * rate + 1.0 + END_TOL_NS;
    if (ptp_line.changes_in(
            judged_cycle, whole + 1
        ) || local_line.changes_in(
            judged_cycle, whole + 1
        ))
      return;
    if (end_ptp > bound) begin
      violations++;
      fail($sformatf(
           "port %0d: class %0d frame of %0d bytes ends at gPTP %0.1f ns, past its close at %0d ns by more than the rate allows (%0.1f ns)",
           port,
           tclass,
           len,
           end_ptp,
           close,
           bound - real'(close)
           ));
    end
  endfunction

  // Entry, cycle and list boundaries that a frame ran across
  function automatic void count_edges(int port, int tclass, gg_tas_shown record, real start_ns,
                                      real end_ns);
    gg_tas_list list = record.list;
    longint boundary = record.end_ns;
    int entry = record.entry;
    bit crossed_entry = 1'b0, crossed_cycle = 1'b0;
    if (list.running)
      for (int n = 0; n < 4 * ENTRIES && real'(boundary) < end_ns; n++) begin
        int following = list.next_entry(entry);
        if (real'(boundary) > start_ns) begin
          if (following == 0) crossed_cycle = 1'b1;
          else crossed_entry = 1'b1;
        end
        entry = following;
        boundary += list.entry_length(entry);
      end
    if (crossed_entry) over_entry_edge[port][tclass]++;
    if (crossed_cycle) over_cycle_edge[port][tclass]++;
    foreach (changes[port][i])
    if (changes[port][i].placed && real'(changes[port][i].swap_ns) > start_ns &&
        real'(changes[port][i].swap_ns) < end_ns)
      over_list_change[port]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rst_seen = 1'b1;
      b_held   = 1'b0;
      aw_queue.delete();
      w_queue.delete();
      step_cycle = -1;
      rate_cycle = -1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx_len[p] = 0;
        tx_len[p] = 0;
        tx_offered[p] = 1'b0;
      end
    end else if (rst_seen) begin
      // the first edge with reset released is the one the testbench counts from
      rst_seen   = 1'b0;
      zero_cycle = cycle + TIME_ZERO_DELAY;
      clear(zero_cycle);
      for (int p = 0; p < NUM_PORTS; p++) begin
        least_slack_ns[p] = 1.0e12;
        wire_free[p] = 0;
      end
    end
    if (rst_n && !in_reset) begin
      if (axil_awvalid && axil_awready === 1'b1) aw_queue.push_back(axil_awaddr);
      if (axil_wvalid && axil_wready === 1'b1) w_queue.push_back(axil_wdata);
      if (axil_bvalid === 1'b1 && !b_held && aw_queue.size() > 0 && w_queue.size() > 0)
        take_write(aw_queue.pop_front(), w_queue.pop_front(), cycle - 1);
      b_held = axil_bvalid === 1'b1 && axil_bready !== 1'b1;

      // A port with no list waiting and none running has nothing to advance
      if (EN_TAS) begin
        bit time_known;
        longint now_ns;
        time_known = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++)
          if (waiting[p].size() > 0 || shown[p][$].list.running) begin
            if (!time_known) now_ns = ptp_line.whole_ns(cycle);
            time_known = 1'b1;
            engine_cycle(p, cycle, now_ns);
          end
      end

      if ((|(rx_tvalid & rx_tready)) === 1'b1 || (|tx_tvalid) === 1'b1)
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rx_tvalid[p] && rx_tready[p] === 1'b1) begin
          automatic int count = beat_bytes(rx_tkeep[p], rx_tlast[p]);
          for (int i = 0; i < count; i++)
          if (rx_len[p] + i < HEAD_BYTES) rx_head[p][rx_len[p]+i] = rx_tdata[p][8*i+:8];
          rx_len[p] += count;
          if (rx_tlast[p]) begin
            bit vlan_tagged;
            int pcp, tag;
            tag = payload_tag(rx_head[p], vlan_tagged, pcp);
            rx_info[tag] = p * 16 + (vlan_tagged ? 8 : 0) + pcp;
            rx_len[p] = 0;
          end
        end
        if (tx_tvalid[p] === 1'b1 && tx_len[p] == 0 && !tx_offered[p]) begin
          tx_offered[p] = 1'b1;
          tx_offer_cycle[p] = cycle;
        end
        if (tx_tvalid[p] === 1'b1 && tx_tready[p]) begin
          automatic int count = beat_bytes(tx_tkeep[p], tx_tlast[p]);
          if (tx_len[p] == 0) tx_first_cycle[p] = cycle;
          for (int i = 0; i < count; i++)
          if (tx_len[p] + i < HEAD_BYTES) tx_head[p][tx_len[p]+i] = tx_tdata[p][8*i+:8];
          tx_len[p] += count;
          if (tx_tlast[p]) begin
            if (EN_TAS) frame_sent(p, tx_offer_cycle[p], tx_first_cycle[p], tx_len[p], tx_head[p]);
            prev_last[p] = cycle;
            tx_len[p] = 0;
            tx_offered[p] = 1'b0;
          end
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx_len[p] = 0;
        tx_len[p] = 0;
        tx_offered[p] = 1'b0;
      end
    end
  end

  final
    for (int p = 0; p < NUM_PORTS; p++)
      if (frames_judged[p] > 0)
        $display(
            "gate monitor: port %0d judged %0d frames (%0d in the disabled state), least slack %0.1f ns, %0d started before the previous estimated end, %0d behind their estimate on the wire",
            p,
            frames_judged[p],
            frames_disabled[p],
            least_slack_ns[p],
            early_starts[p],
            wire_behind[p]
        );

endmodule
