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
  localparam longint PS_PER_CYCLE = 3125;
  localparam longint SWAP_AHEAD_PS = 512_000;
  localparam int WALK_LIMIT = 100_000;

  localparam logic [15:0] ADDR_STAGE0 = 16'h0060;
  localparam logic [15:0] ADDR_CMD = 16'h0080;
  localparam logic [15:0] ADDR_PTP_INCR = 16'h002C;
  localparam logic [15:0] ADDR_PTP_STEP2 = 16'h0038;

  // One oper list of one port, in force from its start until the next one
  class gg_tas_list;
    longint from_ps;
    bit running;
    longint base_ps;
    longint cycle_ps;
    int length;
    bit [7:0] gates[ENTRIES];
    longint interval_ps[ENTRIES];
  endclass

  gg_tas_list lists[NUM_PORTS][$];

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

  longint zero_cycle;
  bit ptp_changed;
  int frames_judged[NUM_PORTS];
  int over_entry_edge[NUM_PORTS][8];
  int over_cycle_edge[NUM_PORTS][8];
  int over_list_change[NUM_PORTS];
  longint wire_free_ps[NUM_PORTS];
  int violations;

  function automatic void clear();
    for (int p = 0; p < NUM_PORTS; p++) begin
      lists[p].delete();
      wire_free_ps[p] = 0;
      rate_mbps[p] = 10_000;
      default_prio[p] = 0;
      for (int prio = 0; prio < 8; prio++) prio_to_class[p][prio] = prio;
      for (int e = 0; e < ENTRIES; e++) begin
        admin_gates[p][e] = '0;
        admin_interval_ns[p][e] = 0;
      end
    end
    rx_info.delete();
    ptp_changed = 1'b0;
  endfunction

  function automatic void name_class(int tag, int tclass);
    test_class[tag] = tclass;
  endfunction

  function automatic longint ptp_ps(longint at_cycle);
    return (at_cycle - zero_cycle) * PS_PER_CYCLE;
  endfunction

  function automatic bit list_running(int port, longint at_ps);
    gg_tas_list list = list_at(port, at_ps);
    return list != null && list.running;
  endfunction

  // Latest list that has started by the given time
  function automatic gg_tas_list list_at(int port, longint at_ps);
    gg_tas_list found = null;
    for (int i = 0; i < lists[port].size(); i++)
    if (lists[port][i].from_ps <= at_ps) found = lists[port][i];
    return found;
  endfunction

  function automatic longint next_list_change(int port, longint at_ps);
    for (int i = 0; i < lists[port].size(); i++)
    if (lists[port][i].from_ps > at_ps) return lists[port][i].from_ps;
    return -1;
  endfunction

  // Entry that holds a time, with the bounds of that entry
  function automatic void entry_at(gg_tas_list list, longint at_ps, output int entry,
                                   output longint entry_start, output longint entry_end,
                                   output longint cycle_start);
    longint offset;
    entry = 0;
    if (at_ps < list.base_ps) begin
      // a list whose base is past its start runs from the previous cycle boundary
      cycle_start = list.base_ps - ((list.base_ps - at_ps + list.cycle_ps - 1) / list.cycle_ps) * list.cycle_ps;
    end else begin
      cycle_start = list.base_ps + ((at_ps - list.base_ps) / list.cycle_ps) * list.cycle_ps;
    end
    offset = at_ps - cycle_start;
    entry_start = 0;
    while (entry < list.length - 1 && offset >= entry_start + list.interval_ps[entry]) begin
      entry_start += list.interval_ps[entry];
      entry++;
    end
    if (entry == list.length - 1 || entry_start + list.interval_ps[entry] > list.cycle_ps)
      entry_end = list.cycle_ps;
    else entry_end = entry_start + list.interval_ps[entry];
    entry_start += cycle_start;
    entry_end += cycle_start;
  endfunction

  // First time before an end at which a list closes the gate of a class
  function automatic longint close_after(gg_tas_list list, int tclass, longint at_ps,
                                         longint until_ps, output bit crossed_entry,
                                         output bit crossed_cycle);
    int steps = 0;
    crossed_entry = 1'b0;
    crossed_cycle = 1'b0;
    while (at_ps < until_ps && steps < WALK_LIMIT) begin
      int entry;
      longint entry_start, entry_end, cycle_start;
      entry_at(list, at_ps, entry, entry_start, entry_end, cycle_start);
      if (!list.gates[entry][tclass]) return at_ps;
      if (entry_end < until_ps) begin
        if (entry_end == cycle_start + list.cycle_ps) crossed_cycle = 1'b1;
        else crossed_entry = 1'b1;
      end
      at_ps = entry_end;
      steps++;
    end
    if (steps >= WALK_LIMIT) fail("gate monitor: walk of a list did not end");
    return -1;
  endfunction

  // A frame runs through the lists in the order they become oper, so it must
  // not run past a swap into a gate that the new list closes.
  function automatic void judge(int port, int tclass, longint start_ps, longint end_ps, int len);
    longint at_ps = start_ps, close = -1;
    bit crossed_entry = 1'b0, crossed_cycle = 1'b0, entry_edge, cycle_edge;
    while (at_ps < end_ps && close < 0) begin
      gg_tas_list list = list_at(port, at_ps);
      longint change = next_list_change(port, at_ps);
      longint until_ps = (change >= 0 && change < end_ps) ? change : end_ps;
      if (list != null && list.running) begin
        close = close_after(list, tclass, at_ps, until_ps, entry_edge, cycle_edge);
        crossed_entry |= entry_edge;
        crossed_cycle |= cycle_edge;
      end
      if (until_ps < end_ps) over_list_change[port]++;
      at_ps = until_ps;
    end
    if (close >= 0) begin
      violations++;
      fail($sformatf(
           "port %0d: class %0d frame of %0d bytes on the wire from gPTP %0d ps to %0d ps, its gate closes at %0d ps",
           port,
           tclass,
           len,
           start_ps,
           end_ps,
           close
           ));
      return;
    end
    if (crossed_entry) over_entry_edge[port][tclass]++;
    if (crossed_cycle) over_cycle_edge[port][tclass]++;
  endfunction

  // Register writes
  logic [15:0] write_addr;
  logic [31:0] write_data;
  longint write_cycle;
  bit aw_seen, w_seen;
  bit [255:0] staged;

  function automatic void take_write(logic [15:0] addr, logic [31:0] data, longint at_cycle);
    if (addr >= ADDR_STAGE0 && addr < ADDR_STAGE0 + 32)
      staged[32*((addr-ADDR_STAGE0)>>2)+:32] = data;
    if (addr >= ADDR_PTP_INCR && addr <= ADDR_PTP_STEP2) ptp_changed = 1'b1;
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
      int'(TBL_TAS): if (index < NUM_PORTS && staged[112]) take_change(index, at_cycle);
      default: ;
    endcase
  endfunction

  // A change makes the admin list oper at its base time, or at the first cycle
  // boundary at least 512 ns ahead. One written while another is pending is
  // taken over a cycle after that one becomes oper. A stop acts at once and
  // cancels a pending change.
  function automatic void take_change(int port, longint at_cycle);
    gg_tas_list list = new();
    longint now_ps = ptp_ps(at_cycle);
    // a build without the gate keeps every gate open
    list.running  = EN_TAS && staged[111];
    list.base_ps  = longint'(staged[63:0]) * 1000;
    list.cycle_ps = longint'(staged[95:64]) * 1000;
    list.length   = int'(staged[102:96]);
    if (!list.running) begin
      list.from_ps = now_ps;
      while (lists[port].size() > 0 && lists[port][$].from_ps > now_ps)
      void'(lists[port].pop_back());
    end else begin
      if (lists[port].size() > 0 && lists[port][$].from_ps > now_ps)
        now_ps = lists[port][$].from_ps + PS_PER_CYCLE;
      if (list.cycle_ps == 0 || list.length < 1 || list.length > ENTRIES) begin
        fail($sformatf(
             "port %0d: gate list written with cycle %0d ps and %0d entries",
             port,
             list.cycle_ps,
             list.length
             ));
        return;
      end
      list.from_ps = list.base_ps;
      if (list.base_ps < now_ps + SWAP_AHEAD_PS)
        list.from_ps = list.base_ps + ((now_ps + SWAP_AHEAD_PS - list.base_ps + list.cycle_ps - 1) / list.cycle_ps) *
            list.cycle_ps;
      for (int e = 0; e < ENTRIES; e++) begin
        list.gates[e] = admin_gates[port][e];
        list.interval_ps[e] = admin_interval_ns[port][e] * 1000;
      end
    end
    lists[port].push_back(list);
    $display("gate monitor: port %0d list %0s from gPTP %0d ns, written at %0d ns", port,
             list.running ? "runs" : "stops", list.from_ps / 1000, now_ps / 1000);
  endfunction

  // Beats of the frames in progress
  byte unsigned rx_head[NUM_PORTS][24];
  int rx_len[NUM_PORTS];
  byte unsigned tx_head[NUM_PORTS][24];
  int tx_len[NUM_PORTS];
  longint tx_first_cycle[NUM_PORTS];

  function automatic int beat_bytes(logic [KEEP_W-1:0] keep, logic last);
    int count = 0;
    if (!last) return 8;
    for (int i = 0; i < 8; i++) if (keep[i]) count = i + 1;
    return count;
  endfunction

  function automatic int payload_tag(byte unsigned head[24], output bit vlan_tagged,
                                     output int pcp);
    int at, tag = 0;
    vlan_tagged = head[12] == 8'h81 && head[13] == 8'h00;
    pcp = vlan_tagged ? int'(head[14] >> 5) : 0;
    at = vlan_tagged ? 18 : 14;
    for (int i = 0; i < 4; i++) tag = (tag << 8) | int'(head[at+i]);
    return tag;
  endfunction

  // The frame goes on the wire at its first accepted beat, or once the frame
  // before it has left at line rate if that is later, and lasts its frame time
  // at the port rate, however fast the MAC model takes the beats. The test may
  // name the class by payload tag, else it follows from the received priority.
  function automatic void frame_sent(int port, longint first_cycle, int len,
                                     byte unsigned head[24]);
    bit vlan_tagged;
    int pcp, tag, tclass = -1;
    longint start_ps, end_ps;
    tag = payload_tag(head, vlan_tagged, pcp);
    start_ps = ptp_ps(first_cycle);
    if (start_ps < wire_free_ps[port]) start_ps = wire_free_ps[port];
    end_ps = start_ps + longint'((len < 60 ? 60 : len) + 24) * 8_000_000 / rate_mbps[port];
    wire_free_ps[port] = end_ps;
    if (!list_running(port, start_ps)) return;
    if (test_class.exists(tag)) begin
      tclass = test_class[tag];
    end else if (rx_info.exists(tag)) begin
      int info = rx_info[tag];
      int prio = (info & 8) != 0 ? info & 7 : default_prio[info>>4];
      tclass = prio_to_class[port][prio];
    end
    if (tclass < 0) begin
      fail($sformatf(
           "port %0d: frame with payload tag %08h under a gate list, but its class is unknown",
           port,
           tag
           ));
      return;
    end
    if (ptp_changed) begin
      fail($sformatf(
           "port %0d: gPTP time was stepped or retrimmed, so the gate monitor cannot judge frames",
           port
           ));
      return;
    end
    frames_judged[port]++;
    judge(port, tclass, start_ps, end_ps, len);
  endfunction

  bit rst_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      rst_seen = 1'b1;
      aw_seen  = 1'b0;
      w_seen   = 1'b0;
      clear();
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx_len[p] = 0;
        tx_len[p] = 0;
      end
    end else if (rst_seen) begin
      // the first edge with reset released is the one the testbench counts from
      rst_seen   = 1'b0;
      zero_cycle = cycle + TIME_ZERO_DELAY;
    end
    if (rst_n && !in_reset) begin
      // A write is performed in the cycle of its later handshake
      if (axil_awvalid && axil_awready === 1'b1) begin
        write_addr = axil_awaddr;
        write_cycle = cycle;
        aw_seen = 1'b1;
      end
      if (axil_wvalid && axil_wready === 1'b1) begin
        write_data = axil_wdata;
        write_cycle = cycle;
        w_seen = 1'b1;
      end
      if (axil_bvalid === 1'b1 && axil_bready && aw_seen && w_seen) begin
        take_write(write_addr, write_data, write_cycle);
        aw_seen = 1'b0;
        w_seen  = 1'b0;
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rx_tvalid[p] && rx_tready[p] === 1'b1) begin
          automatic int count = beat_bytes(rx_tkeep[p], rx_tlast[p]);
          for (int i = 0; i < count; i++)
          if (rx_len[p] + i < 24) rx_head[p][rx_len[p]+i] = rx_tdata[p][8*i+:8];
          rx_len[p] += count;
          if (rx_tlast[p]) begin
            bit vlan_tagged;
            int pcp, tag;
            tag = payload_tag(rx_head[p], vlan_tagged, pcp);
            rx_info[tag] = p * 16 + (vlan_tagged ? 8 : 0) + pcp;
            rx_len[p] = 0;
          end
        end
        if (tx_tvalid[p] === 1'b1 && tx_tready[p]) begin
          automatic int count = beat_bytes(tx_tkeep[p], tx_tlast[p]);
          if (tx_len[p] == 0) tx_first_cycle[p] = cycle;
          for (int i = 0; i < count; i++)
          if (tx_len[p] + i < 24) tx_head[p][tx_len[p]+i] = tx_tdata[p][8*i+:8];
          tx_len[p] += count;
          if (tx_tlast[p]) begin
            frame_sent(p, tx_first_cycle[p], tx_len[p], tx_head[p]);
            tx_len[p] = 0;
          end
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx_len[p] = 0;
        tx_len[p] = 0;
      end
    end
  end

endmodule
