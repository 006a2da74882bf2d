// Top-level tests of the register bus timing and of table command range checks

gg_axil_rand bus;

// Cycle in which init_done rises after the last reset
function automatic longint init_cycle();
  return reset_release_cycle + TIME_ZERO_DELAY + gg_init_cycles(NUM_CELLS);
endfunction

// Bus rules, checked on every cycle while bus_watch_on is set. We keep the
// slave's state as the registers section defines it: up to two unpaired
// addresses and data words, one write performed per cycle in order, and a
// read performed once the writes it must see are done.
bit bus_watch_on;
int bus_rule_errors;
int addr_waiting, data_waiting;
longint addr_handshakes, data_handshakes, writes_performed;
bit response_pending;
logic [1:0] response_held;
bit read_busy, read_done;
longint read_cycle_t, read_cycle_r, writes_needed;
logic [31:0] rdata_held;
logic [1:0] rresp_held;
bit rvalid_before, rready_before, bvalid_before, bready_before;
logic [15:0] waiting_addr[$];
longint staging_hold_until;
int held_writes;

function automatic void bus_rule(bit ok, string message);
  if (!ok) bus_rule_errors++;
  check(ok, message);
endfunction

always @(posedge clk) begin
  if (!rst_n || !bus_watch_on) begin
    addr_waiting = 0;
    data_waiting = 0;
    addr_handshakes = 0;
    data_handshakes = 0;
    writes_performed = 0;
    waiting_addr.delete();
    staging_hold_until = 0;
    response_pending = 1'b0;
    read_busy = 1'b0;
    bvalid_before = 1'b0;
    rvalid_before = 1'b0;
  end else begin
    automatic bit ready_time = cycle >= init_cycle();
    automatic bit aw_handshake = axil_if.awvalid && axil_if.awready === 1'b1;
    automatic bit w_handshake = axil_if.wvalid && axil_if.wready === 1'b1;
    automatic bit ar_handshake = axil_if.arvalid && axil_if.arready === 1'b1;
    automatic bit performed;

    // readies from the state at the start of the cycle
    bus_rule(axil_if.awready === (ready_time && addr_waiting < 2),
             $sformatf("AWREADY %b with %0d addresses waiting", axil_if.awready, addr_waiting));
    bus_rule(axil_if.wready === (ready_time && data_waiting < 2),
             $sformatf("WREADY %b with %0d data words waiting", axil_if.wready, data_waiting));
    bus_rule(axil_if.arready === (ready_time && !read_busy),
             $sformatf("ARREADY %b with a read in progress %b", axil_if.arready, read_busy));

    // a response is valid from the cycle after its write and held until taken
    bus_rule(axil_if.bvalid === response_pending,
             $sformatf("BVALID %b, a response is %0s", axil_if.bvalid, response_pending ? "owed" : "not owed"));
    if (bvalid_before && !bready_before && response_pending)
      bus_rule(axil_if.bresp === response_held, "BRESP changed before BREADY");
    response_held = axil_if.bresp;
    if (aw_handshake) begin
      addr_waiting++;
      addr_handshakes++;
      waiting_addr.push_back({axil_if.awaddr[15:2], 2'b00});
    end
    if (w_handshake) begin
      data_waiting++;
      data_handshakes++;
    end

    // the read is performed in cycle R, once the writes paired by cycle T
    // are performed, and RVALID follows in R + 2
    if (read_busy && !read_done && cycle > read_cycle_t && writes_performed >= writes_needed) begin
      read_done = 1'b1;
      read_cycle_r = cycle;
    end
    if (read_busy) begin
      automatic bit due = read_done && cycle >= read_cycle_r + 2;
      bus_rule(axil_if.rvalid === due, $sformatf("RVALID %b %0d cycles after the AR handshake, read performed %0s",
                                                 axil_if.rvalid, cycle - read_cycle_t,
                                                 read_done ? $sformatf("in cycle T + %0d", read_cycle_r - read_cycle_t) :
                                                 "not yet"));
      if (rvalid_before && !rready_before)
        bus_rule(axil_if.rdata === rdata_held && axil_if.rresp === rresp_held, "read response changed before RREADY");
      if (axil_if.rvalid === 1'b1 && axil_if.rready) read_busy = 1'b0;
    end else begin
      bus_rule(axil_if.rvalid !== 1'b1, "RVALID without a read");
    end
    rdata_held = axil_if.rdata;
    rresp_held = axil_if.rresp;
    if (ar_handshake) begin
      read_busy = 1'b1;
      read_done = 1'b0;
      read_cycle_t = cycle;
      writes_needed = (addr_handshakes < data_handshakes) ? addr_handshakes : data_handshakes;
    end

    // one write per cycle, in order, when both halves are in and the last
    // response is gone or being taken. The only commands here are direct
    // WRITEs, which complete in H + 1, so staging and CMD writes are held
    // until H + 2.
    performed = addr_waiting > 0 && data_waiting > 0 && (axil_if.bvalid !== 1'b1 || axil_if.bready);
    if (performed && waiting_addr[0] inside {[REG_STAGE0 : REG_CMD]} && cycle < staging_hold_until) begin
      performed = 1'b0;
      held_writes++;
    end
    if (axil_if.bvalid === 1'b1 && axil_if.bready) response_pending = 1'b0;
    if (performed) begin
      if (waiting_addr[0] == REG_CMD) staging_hold_until = cycle + 2;
      void'(waiting_addr.pop_front());
      addr_waiting--;
      data_waiting--;
      writes_performed++;
      response_pending = 1'b1;
    end

    bvalid_before = axil_if.bvalid === 1'b1;
    bready_before = axil_if.bready;
    rvalid_before = axil_if.rvalid === 1'b1;
    rready_before = axil_if.rready;
  end
end

// Registers the random accesses use
typedef enum {
  REG_KIND_RW,
  REG_KIND_CONST,
  REG_KIND_NOW,
  REG_KIND_NOW_HIGH,
  REG_KIND_PTP_NOW,
  REG_KIND_PTP_HIGH,
  REG_KIND_UNLISTED
} reg_kind_e;

typedef struct {
  logic [15:0] addr;
  reg_kind_e kind;
  logic [31:0] mask;
  logic [31:0] value;
} reg_desc_t;

reg_desc_t reg_table[$];
logic [15:0] unlisted_addr[] = '{16'h0018, 16'h001C, 16'h003C, 16'h0054, 16'h005C, 16'h0084, 16'h008C, 16'h0098,
                                16'h00FC, 16'h0160, 16'h0200, 16'h1000, 16'hFFFC};

function automatic void add_reg(logic [15:0] addr, reg_kind_e kind, logic [31:0] mask, logic [31:0] value);
  reg_desc_t desc;
  desc.addr = addr;
  desc.kind = kind;
  desc.mask = mask;
  desc.value = value;
  reg_table.push_back(desc);
endfunction

function automatic void build_reg_table();
  reg_table.delete();
  add_reg(REG_ID, REG_KIND_CONST, 0, ID_VALUE);
  add_reg(REG_BUILD, REG_KIND_CONST, 0, build_value());
  add_reg(REG_BUILD_CELLS, REG_KIND_CONST, 0, 32'(NUM_CELLS));
  add_reg(REG_STATUS, REG_KIND_CONST, 0, 32'h1);
  add_reg(REG_IRQ_STATUS, REG_KIND_CONST, 0, 32'h0);
  add_reg(REG_IRQ_ENABLE, REG_KIND_RW, 32'hff, 0);
  add_reg(REG_MAX_FRAME_LEN, REG_KIND_RW, 32'h3fff, 32'd1518);
  add_reg(REG_AGE_PERIOD, REG_KIND_RW, 32'hffff_ffff, 0);
  add_reg(REG_TIME_INCR, REG_KIND_CONST, 0, TIME_INCR_RESET);
  add_reg(ADDR_PTP_INCR, REG_KIND_CONST, 0, TIME_INCR_RESET);
  add_reg(ADDR_PTP_STEP0, REG_KIND_RW, 32'hffff_ffff, 0);
  add_reg(ADDR_PTP_STEP1, REG_KIND_RW, 32'hffff_ffff, 0);
  add_reg(REG_NOW0, REG_KIND_NOW, 0, 0);
  add_reg(REG_NOW1, REG_KIND_NOW_HIGH, 0, 0);
  add_reg(ADDR_PTP_NOW0, REG_KIND_PTP_NOW, 0, 0);
  add_reg(ADDR_PTP_NOW1, REG_KIND_PTP_HIGH, 0, 0);
  add_reg(ADDR_PTP_NOW2, REG_KIND_PTP_HIGH, 0, 0);
  for (int word = 0; word < 8; word++) add_reg(REG_STAGE0 + 16'(4 * word), REG_KIND_RW, 32'hffff_ffff, 0);
  add_reg(REG_CMD, REG_KIND_CONST, 0, 0);
  add_reg(REG_CNT_CTRL, REG_KIND_CONST, 0, 0);
  add_reg(REG_CNT_SEL, REG_KIND_RW, 32'he000_ffff, 0);
  for (int word = 0; word < 16; word++) add_reg(REG_CNT_DATA0 + 16'(4 * word), REG_KIND_CONST, 0, 0);
  for (int word = 0; word < 8; word++) add_reg(16'h0140 + 16'(4 * word), REG_KIND_CONST, 0, 0);
  foreach (unlisted_addr[i]) add_reg(unlisted_addr[i], REG_KIND_UNLISTED, 0, 0);
endfunction

function automatic int find_reg(logic [15:0] addr);
  foreach (reg_table[i]) if (reg_table[i].addr == {addr[15:2], 2'b00}) return i;
  return -1;
endfunction

// Writes that may be generated at random: never TIME_INCR, PTP_INCR, the
// step trigger, CMD or CNT_CTRL, which act on the core
function automatic logic [15:0] random_write_addr();
  int pick;
  do pick = $urandom_range(reg_table.size() - 1);
  while (reg_table[pick].kind != REG_KIND_RW && $urandom_range(3) != 0 ||
         reg_table[pick].addr inside {REG_TIME_INCR, ADDR_PTP_INCR, REG_CMD, REG_CNT_CTRL, REG_IRQ_STATUS});
  return reg_table[pick].addr;
endfunction

function automatic logic [15:0] random_read_addr();
  return reg_table[$urandom_range(reg_table.size() - 1)].addr;
endfunction

// Finished accesses against the register rules
longint now_latched, ptp_latched;
int same_cycle_reads;
int delayed_reads;
int checked_reads;

function automatic void check_accesses(string where, int from_write, int from_read);
  int w = from_write;
  for (int r = from_read; r < bus.reads.size(); r++) begin
    axil_access_t access = bus.reads[r];
    int index = find_reg(access.addr);
    logic [31:0] expected = 0;
    logic [1:0] expected_resp = 2'b00;
    reg_desc_t desc;
    if (access.resp_cycle < 0) begin
      fail($sformatf("%s: read %0d of %04h got no response", where, r, access.addr));
      continue;
    end
    desc = reg_table[index];
    checked_reads++;
    if (access.valid_cycle > access.addr_cycle + 3) delayed_reads++;
    for (int i = 0; i < bus.writes.size(); i++)
      if (find_reg(bus.writes[i].addr) == index &&
          (bus.writes[i].addr_cycle > bus.writes[i].data_cycle ? bus.writes[i].addr_cycle : bus.writes[i].data_cycle)
          == access.addr_cycle)
        same_cycle_reads++;
    case (desc.kind)
      REG_KIND_RW: begin
        expected = desc.value;
        for (int i = 0; i < bus.writes.size(); i++)
          if (bus.writes[i].resp_cycle >= 0 && find_reg(bus.writes[i].addr) == index &&
              bus.writes[i].addr_cycle <= access.addr_cycle && bus.writes[i].data_cycle <= access.addr_cycle)
            expected = bus.writes[i].data & desc.mask;
      end
      REG_KIND_CONST: expected = desc.value;
      REG_KIND_NOW: begin
        now_latched = gg_model_time_at(access.valid_cycle - 2);
        expected = now_latched[31:0];
      end
      REG_KIND_NOW_HIGH: expected = {16'h0, now_latched[47:40], now_latched[39:32]};
      REG_KIND_PTP_NOW: begin
        ptp_latched = ptp_units(access.valid_cycle - 2);
        expected = ptp_latched[31:0];
      end
      REG_KIND_PTP_HIGH: expected = (desc.addr == ADDR_PTP_NOW1) ? ptp_latched[63:32] : 32'h0;
      REG_KIND_UNLISTED: expected_resp = 2'b10;
      default: ;
    endcase
    check(access.rdata == expected && access.resp == expected_resp,
          $sformatf("%s: read of %04h with AR in cycle %0d: %08h response %0d, expected %08h response %0d", where,
                    access.addr, access.addr_cycle, access.rdata, access.resp, expected, expected_resp));
  end
  for (int i = from_write; i < bus.writes.size(); i++) begin
    axil_access_t access = bus.writes[i];
    int index = find_reg(access.addr);
    logic [1:0] expected_resp = (reg_table[index].kind == REG_KIND_UNLISTED) ? 2'b10 : 2'b00;
    if (access.resp_cycle < 0) begin
      fail($sformatf("%s: write %0d to %04h got no response", where, i, access.addr));
      continue;
    end
    check(access.resp == expected_resp, $sformatf("%s: write to %04h got response %0d, expected %0d", where,
                                                  access.addr, access.resp, expected_resp));
  end
  check(bus.b_next == bus.writes.size() && bus.r_next == bus.reads.size(),
        $sformatf("%s: %0d write and %0d read responses for %0d writes and %0d reads", where, bus.b_next,
                  bus.r_next, bus.writes.size(), bus.reads.size()));
endfunction

// Random reads and writes, interleaved, until all have answered
task automatic random_accesses(string where, int count, int aw_delay, int w_delay, int ar_delay, int ready_percent,
                               bit narrow = 0);
  /*verilator no_inline_task*/
  logic [15:0] narrow_addr[3] = '{REG_IRQ_ENABLE, REG_STAGE0, REG_CNT_SEL};
  int first_write = bus.writes.size(), first_read = bus.reads.size(), waited = 0;
  bus.aw_delay = aw_delay;
  bus.w_delay = w_delay;
  bus.ar_delay = ar_delay;
  bus.bready_percent = ready_percent;
  bus.rready_percent = ready_percent;
  for (int n = 0; n < count; n++) begin
    if (narrow && $urandom_range(1)) bus.write(narrow_addr[$urandom_range(2)], $urandom());
    else if (narrow) bus.read(narrow_addr[$urandom_range(2)]);
    else if ($urandom_range(1)) bus.write(random_write_addr(), $urandom());
    else bus.read(random_read_addr());
  end
  while (!bus.done() && waited < 50 * count + 1000) begin
    @(posedge clk);
    waited++;
  end
  check_accesses(where, first_write, first_read);
endtask

// Staging writes behind direct table commands
task automatic command_accesses(string where, int count);
  /*verilator no_inline_task*/
  int first_write = bus.writes.size(), first_read = bus.reads.size(), waited = 0;
  bus.aw_delay = 1;
  bus.w_delay = 1;
  bus.ar_delay = 1;
  bus.bready_percent = 90;
  bus.rready_percent = 90;
  for (int n = 0; n < count; n++) begin
    int pick = $urandom_range(9);
    logic [15:0] stage_addr = REG_STAGE0 + 16'(4 * $urandom_range(7));
    if (pick < 3) bus.write(REG_CMD, (32'(TBL_SQ_MAP) << 16) | 32'($urandom_range(NUM_PORTS * 8 - 1)));
    else if (pick < 7) bus.write(stage_addr, $urandom());
    else bus.read(stage_addr);
  end
  while (!bus.done() && waited < 50 * count + 1000) begin
    @(posedge clk);
    waited++;
  end
  check_accesses(where, first_write, first_read);
endtask

// Reset, then a write and a read of one register offered in the first cycle
// after reset. Both are taken in the cycle init_done rises, the write first.
task automatic first_cycle_access(string where);
  /*verilator no_inline_task*/
  int first_write, first_read;
  logic [31:0] value = 32'h0000_0055 ^ 32'($urandom_range(16'h7f));
  bus.release_bus();
  bus.forget();
  apply_reset();
  ptp_tracker_reset();
  now_latched = 0;
  ptp_latched = 0;
  first_write = bus.writes.size();
  first_read = bus.reads.size();
  bus.write(REG_IRQ_ENABLE, value);
  bus.read(REG_IRQ_ENABLE);
  bus.read(REG_NOW0);
  bus.active = 1'b1;
  bus.offer_now();
  while (!bus.done() && cycle < init_cycle() + 100) @(posedge clk);
  in_reset = 1'b0;
  check(bus.writes[first_write].addr_cycle == init_cycle() && bus.writes[first_write].data_cycle == init_cycle(),
        $sformatf("%s: first write taken in cycles %0d and %0d, init_done rises in %0d", where,
                  bus.writes[first_write].addr_cycle, bus.writes[first_write].data_cycle, init_cycle()));
  check(bus.reads[first_read].addr_cycle == init_cycle(),
        $sformatf("%s: first read taken in cycle %0d, init_done rises in %0d", where,
                  bus.reads[first_read].addr_cycle, init_cycle()));
  check_accesses(where, first_write, first_read);

  // local time is zero in cycle 0, N cycles before the first handshake, and
  // NOW0 is read two cycles before RVALID rises
  begin
    longint cycles = bus.reads[first_read+1].valid_cycle - 2 - (init_cycle() - gg_init_cycles(NUM_CELLS));
    check(bus.reads[first_read+1].rdata == 32'(cycles * 64'h3_2000),
          $sformatf("%s: NOW0 reads %08h, expected %0d cycles of 3.125 ns", where, bus.reads[first_read+1].rdata,
                    cycles));
  end
endtask

task automatic test_regbus_random();
  /*verilator no_inline_task*/
  int rounds = 300;
  void'($value$plusargs("accesses=%d", rounds));
  build_reg_table();
  bus = new(axil_if);
  fork
    bus.run();
  join_none
  bus_watch_on = 1'b1;
  first_cycle_access("after reset");

  // random, back to back, AW first, W first
  random_accesses("random timing", rounds, 4, 4, 4, 60);
  random_accesses("back to back", rounds / 2, 0, 0, 0, 100);
  random_accesses("AW first", rounds / 4, 0, 8, 2, 80);
  random_accesses("W first", rounds / 4, 8, 0, 2, 80);
  random_accesses("slow responses", rounds / 4, 1, 1, 1, 15);
  random_accesses("three registers", rounds / 2, 1, 1, 0, 90, 1'b1);

  // table commands in flight hold the staging writes; CMD and IRQ_STATUS
  // no longer read zero after them, so the reset below comes next
  command_accesses("staging behind commands", rounds / 2);

  // a reset in mid-access drops every access without a response
  for (int n = 0; n < 40; n++) begin
    if (n % 2) bus.write(random_write_addr(), $urandom());
    else bus.read(random_read_addr());
  end
  bus.aw_delay = 1;
  bus.w_delay = 1;
  bus.ar_delay = 1;
  bus.bready_percent = 30;
  bus.rready_percent = 30;
  repeat (30 + $urandom_range(20)) @(posedge clk);
  check(!bus.done(), "every access finished before the reset");
  first_cycle_access("after a reset in mid-access");
  random_accesses("after the second reset", rounds / 2, 3, 3, 3, 60);

  bus.release_bus();
  bus_watch_on = 1'b0;
  $display("%0d reads checked, %0d taken with the last handshake of a write to the same register, %0d waited for writes",
           checked_reads, same_cycle_reads, delayed_reads);
  check(same_cycle_reads > 0, "no read met a write to its register in one cycle");
  check(delayed_reads > 0, "no read waited for an earlier write");
  $display("%0d cycles with a staging write held by a table command", held_writes);
  check(held_writes > 0, "no staging write was held by a table command");
  check(bus_rule_errors == 0, $sformatf("%0d bus rule violations", bus_rule_errors));
endtask

// Entries of each table in this build
function automatic int table_size(int table_id);
  case (table_id)
    TBL_STREAM_HASH: return STREAM_SETS * STREAM_WAYS;
    TBL_STREAM_TCAM: return STREAM_TCAM;
    TBL_FDB: return FDB_SETS * FDB_WAYS;
    TBL_VLAN: return NUM_VLANS;
    TBL_PORT_IN, TBL_PORT_OUT, TBL_TAS, TBL_BM_ADMIT, TBL_QM_ADMIT: return NUM_PORTS;
    TBL_FILTER, TBL_METER, TBL_ATS_INST: return NUM_INST;
    TBL_SGATE: return NUM_SGATES;
    TBL_SGATE_GCL: return NUM_SGATES * SGATE_LIST;
    TBL_ATS_GROUP: return NUM_INST / 2;
    TBL_ATS_PORT_GROUP, TBL_SQ_MAP, TBL_CBS, TBL_TAS_MAXSDU: return NUM_PORTS * NUM_CLASSES;
    TBL_TAS_GCL: return NUM_PORTS * TAS_LIST;
    default: return 0;
  endcase
endfunction

int range_table_ids[] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 16, 17, 18, 19, 20, 21, 22, 23};

// The bucket and group times of the shaper move with the sweep clamp
function automatic bit [255:0] stable_bits(int table_id, bit [255:0] entry);
  if (table_id == TBL_ATS_INST || table_id == TBL_ATS_GROUP) entry[231:192] = '0;
  return entry;
endfunction

// Command that must be refused
task automatic expect_refused(bit is_read, int table_id, int index, bit [255:0] stage, string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  int polls = 0;
  bit [255:0] new_entry;
  for (int word = 0; word < 8; word++) regs.write(REG_STAGE0 + 16'(4 * word), stage[32*word+:32]);
  regs.write(REG_IRQ_STATUS, 1 << IRQ_CMD_DONE);
  regs.write(REG_CMD, (is_read ? 32'h0100_0000 : 32'h0) | (32'(table_id) << 16) | 32'(index[15:0]));
  do begin
    regs.read(REG_CMD, value);
    polls++;
  end while (value[CMD_BUSY_BIT] && polls < 2000);
  check(!value[CMD_BUSY_BIT] && value[CMD_ERROR_BIT],
        $sformatf("%s: %s of table %0d index %0d ends with CMD %08h, expected error", what,
                  is_read ? "READ" : "WRITE", table_id, index, value));
  regs.read(REG_IRQ_STATUS, value);
  check(value[IRQ_CMD_DONE], $sformatf("%s: CMD_DONE not set", what));
  for (int word = 0; word < 8; word++) begin
    regs.read(REG_STAGE0 + 16'(4 * word), value);
    new_entry[32*word+:32] = value;
  end
  check(new_entry == stage, $sformatf("%s: staging changed to %064h", what, new_entry));
endtask

// Refused field over a good entry
task automatic expect_field_refused(int table_id, int index, bit [255:0] good, bit [255:0] bad, string what);
  /*verilator no_inline_task*/
  bit [255:0] old_entry, new_entry;
  regs.table_write(table_id, index, good);
  regs.table_read(table_id, index, old_entry);
  expect_refused(1'b0, table_id, index, bad, what);
  regs.table_read(table_id, index, new_entry);
  check(stable_bits(table_id, new_entry) == stable_bits(table_id, old_entry),
        $sformatf("%s: entry changed from %064h to %064h", what, old_entry, new_entry));
endtask

// Table commands past the build
task automatic test_table_range();
  /*verilator no_inline_task*/
  bit [255:0] stage, good, bad, entry;
  bring_up();
  regs.write(REG_IRQ_STATUS, 32'h7f);

  // indexes past every table, WRITE and READ, and the entry that an index
  // cut to the table's width would reach
  foreach (range_table_ids[i]) begin
    int table_id = range_table_ids[i], size = table_size(table_id);
    int past[2];
    past[0] = size;
    past[1] = $urandom_range(65535, size + 1);
    for (int word = 0; word < 8; word++) stage[32*word+:32] = $urandom();
    foreach (past[n]) begin
      int alias_index = past[n] % (1 << $clog2(size));
      bit [255:0] old_entry, new_entry;
      if (alias_index >= size) alias_index = past[n] % size;
      regs.table_read(table_id, alias_index, old_entry);
      expect_refused(1'b0, table_id, past[n], stage, $sformatf("table %0d index %0d", table_id, past[n]));
      expect_refused(1'b1, table_id, past[n], stage, $sformatf("table %0d index %0d", table_id, past[n]));
      regs.table_read(table_id, alias_index, new_entry);
      check(stable_bits(table_id, new_entry) == stable_bits(table_id, old_entry),
            $sformatf("table %0d: refused WRITE to index %0d changed index %0d to %064h", table_id, past[n],
                      alias_index, new_entry));
    end
  end

  // stream handles
  good = stream_entry(mac_of(77), 1, 0, NUM_INST - 1);
  bad = stream_entry(mac_of(77), 1, 0, NUM_INST);
  expect_field_refused(TBL_STREAM_HASH, 5, good, bad, "hashed stream entry with handle NUM_INST");
  bad = stream_entry(mac_of(77), 1, 0, 2047);
  expect_field_refused(TBL_STREAM_TCAM, 31, good, bad, "ternary stream entry with handle 2047");

  // ATS instance and meter of a stream filter
  good = filter_entry(NUM_INST - 1, 300, 1'b0, NUM_INST - 1);
  expect_field_refused(TBL_FILTER, 1, good, filter_entry(NUM_INST, 300, 1'b0, 3),
                       "filter naming ATS instance NUM_INST");
  expect_field_refused(TBL_FILTER, 2, good, filter_entry(2, 300, 1'b0, NUM_INST),
                       "filter naming meter NUM_INST");

  // scheduler groups
  good = ats_inst_entry(int'(8 * NS), 3000, NUM_INST / 2 - 1);
  expect_field_refused(TBL_ATS_INST, 1, good, ats_inst_entry(int'(8 * NS), 3000, NUM_INST / 2),
                       "instance in group NUM_INST / 2");
  expect_field_refused(TBL_ATS_PORT_GROUP, 8, ats_port_group_entry(3, 1'b1),
                       ats_port_group_entry(NUM_INST / 2, 1'b1), "port default group NUM_INST / 2");

  // ports
  if (NUM_PORTS < 16) begin
    int set = gg_model_fdb_set(mac_of(90), 1);
    good = fdb_entry(mac_of(90), 1, 0, 1'b0, NUM_PORTS - 1);
    expect_field_refused(TBL_FDB, set * 4, good, fdb_entry(mac_of(90), 1, 0, 1'b0, NUM_PORTS),
                         "learned FDB entry on port NUM_PORTS");

    // port masks are not refused, their bits past the build read as zero
    set = gg_model_fdb_set(mac_of(91), 1);
    regs.table_write(TBL_FDB, set * 4 + 1, fdb_entry(mac_of(91), 1, 3 | (1 << NUM_PORTS), 1'b1));
    regs.table_read(TBL_FDB, set * 4 + 1, entry);
    check(entry[79:64] == 16'h3, $sformatf("static FDB mask reads %04h, expected 0003", entry[79:64]));
    regs.table_write(TBL_VLAN, 200, vlan_entry(3 | (1 << NUM_PORTS), 1 | (1 << NUM_PORTS)));
    regs.table_read(TBL_VLAN, 200, entry);
    check(entry == vlan_entry(3, 1), $sformatf("VLAN 200 reads %064h", entry));
  end

  // stream entries without valid, filters without the enables and port
  // groups without enable are not checked
  regs.table_write(TBL_STREAM_TCAM, 30, stream_entry(mac_of(78), 1, 0, 2047) & ~(256'(1) << 63));
  regs.table_write(TBL_FILTER, 3, filter_entry(-1, 0, 1'b0, -1) | (256'(2047) << 23) | (256'(2047) << 35));
  regs.table_write(TBL_ATS_PORT_GROUP, 9, ats_port_group_entry(1023, 1'b0));

  // a good command after the refused ones clears the error
  regs.table_write(TBL_VLAN, 202, vlan_entry(5, 0));
  regs.table_read(TBL_VLAN, 202, entry);
  check(entry == vlan_entry(5, 0), $sformatf("VLAN 202 reads %064h", entry));
endtask

// Software that keeps one ordered command in flight sees it enter the merge
// order in cycle A = H + 1, after the frames whose last beat came in cycle A
// or earlier and before the later ones.
localparam int ORDER_CYCLE_AFTER_WRITE = 1;

task automatic test_commit_order();
  /*verilator no_inline_task*/
  int fast[5] = '{NUM_PORTS - 5, NUM_PORTS - 4, NUM_PORTS - 3, NUM_PORTS - 2, NUM_PORTS - 1};
  int rounds = 6;
  int ends_at_order[5];
  bring_up();
  learn_stations();
  foreach (fast[i]) measure_end_delay(fast[i], mac_of(0), 64, -1, 0);
  drain(20000);

  for (int round = 0; round < rounds; round++) begin
    longint station = mac_of(60 + round);
    int set = gg_model_fdb_set(station, 1);
    bit [255:0] entry = fdb_entry(station, 1, 1 << (round % 3 + 1), 1'b1);
    longint target, order_cycle;
    longint write_cycle;
    commit_t commit;
    int first_write;

    // the static entry turns a flood into a unicast between frames that end
    // two cycles before to two cycles after the order cycle
    for (int word = 0; word < 8; word++) regs.write(REG_STAGE0 + 16'(4 * word), entry[32*word+:32]);
    target = cycle + 120;
    order_cycle = target + ORDER_CYCLE_AFTER_WRITE;
    foreach (fast[i]) begin
      automatic int port = fast[i];
      automatic longint at = order_cycle - 2 + i;
      fork
        send_ending_at(port, at, station, 64, -1, 0);
      join_none
    end
    commit.due = order_cycle;
    commit.table_id = TBL_FDB;
    commit.index = set * FDB_WAYS + round % FDB_WAYS;
    commit.data = entry;

    // the command is offered in cycle target, when no write response is owed
    if (time_bus == null) begin
      time_bus = new(axil_if);
      fork
        time_bus.run();
      join_none
    end
    time_bus.aw_delay = 0;
    time_bus.w_delay = 0;
    time_bus.bready_percent = 100;
    time_bus.rready_percent = 100;
    while (cycle < target - 1) @(posedge clk);
    commit_queue.push_back(commit);
    first_write = time_bus.writes.size();
    time_bus.active = 1'b1;
    time_bus.write(REG_CMD, 32'((TBL_FDB << 16) | commit.index));
    time_bus.offer_now();
    while (!time_bus.done()) @(posedge clk);
    time_bus.release_bus();
    write_cycle = time_bus.writes[first_write].valid_cycle - 1;
    check(write_cycle == target, $sformatf("round %0d: CMD write taken in cycle %0d, offered in %0d", round,
                                           write_cycle, target));
    regs.wait_cmd();
    drain(20000);
    foreach (fast[i])
      foreach (rx_end_cycles[fast[i]][j]) if (rx_end_cycles[fast[i]][j] - order_cycle == i - 2) ends_at_order[i]++;
  end
  $display("frames ending 2, 1, 0 cycles before and 1, 2 after the order cycle: %0d %0d %0d %0d %0d",
           ends_at_order[0], ends_at_order[1], ends_at_order[2], ends_at_order[3], ends_at_order[4]);
  check(ends_at_order[2] == rounds && ends_at_order[3] == rounds,
        "frames did not end in the order cycle and the cycle after it in every round");
endtask

function automatic bit is_regbus_test(string name);
  return name == "regbus_random" || name == "table_range" || name == "commit_order";
endfunction

task automatic run_regbus_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "regbus_random": test_regbus_random();
    "table_range": test_table_range();
    "commit_order": test_commit_order();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
