// Lookup unit testbench with its own reference model
module tb_lkp;
  import gg_pkg::*;

  parameter int NUM_PORTS = 13;

  localparam int LATENCY = 6;
  localparam int HOST = NUM_PORTS - 1;
  localparam int MAX_CYCLES = 400000;

  // Plusargs: number of random items, aging period, scenario selection
  int num_items;
  int age_period;
  int mid_reset;
  int resets;
  bit do_directed;
  bit do_random;
  bit do_aging;

  logic clk;
  logic rst_n;
  logic lkp_init_done;
  gg_cfg_t cfg;
  gg_item_t in_item;
  gg_item_t out_item;
  logic learn_fail;
  gg_rsp_t rsp;

  gg_lkp #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (512)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lkp_init_done     (lkp_init_done),
      .csr_lkp_cfg       (cfg),
      .psfp_lkp_item     (in_item),
      .lkp_psfp_item     (out_item),
      .lkp_csr_learn_fail(learn_fail),
      .lkp_csr_rsp       (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference model state
  typedef struct {
    bit valid;
    bit is_static;
    bit hit;
    bit [47:0] mac;
    bit [11:0] vid;
    bit [15:0] mask;
    bit [3:0] port;
  } fdb_t;

  typedef struct {
    bit valid;
    bit [62:0] key;
    bit [62:0] mask;
    bit no_learn;
    bit [10:0] handle;
  } stream_t;

  fdb_t fdb[FDB_SETS*FDB_WAYS];
  stream_t shash[STREAM_SETS*STREAM_WAYS];
  stream_t tcam[STREAM_TCAM];
  bit [15:0] vlan_member[NUM_VLANS];
  bit [15:0] vlan_untag[NUM_VLANS];
  bit [11:0] pvid[16];
  bit [2:0] def_prio[16];
  bit filter_en[16];
  bit learn_en[16];
  int age_timer;
  int age_pending;
  int age_set;
  int last_seen[int];

  // Expected outputs by cycle
  gg_item_t exp_item[int];
  bit exp_frame_drop_in[int];
  gg_rsp_t exp_rsp[int];
  bit exp_fail[int];
  gg_item_t pipe[$];

  int cycle;
  int since_reset;
  int errors;
  int checks;
  int frames;
  int unicast;
  int floods;
  int learned;
  int moves;
  int fails;
  int unlearned;
  int headers;
  int aged;
  int filtered;
  int stream_hits;
  int tcam_hits;
  int reads;
  int dependent;
  bit [47:0] last_learned_sa;
  int last_learned_cycle;

  function automatic bit [10:0] fdb_set(bit [47:0] mac, bit [11:0] vid);
    bit [65:0] bits = {6'b0, vid, mac};
    bit [10:0] set = '0;
    for (int i = 0; i < 6; i++) set ^= bits[11*i+:11];
    return set;
  endfunction

  function automatic bit [7:0] stream_set(bit [62:0] key);
    bit [63:0] bits = {1'b0, key};
    bit [7:0] set = '0;
    for (int i = 0; i < 8; i++) set ^= bits[8*i+:8];
    return set;
  endfunction

  function automatic bit [15:0] limit();
    return 16'((1 << NUM_PORTS) - 1);
  endfunction

  function automatic bit [15:0] entry_mask(fdb_t e);
    return e.is_static ? e.mask : 16'(1) << e.port;
  endfunction

  function automatic void model_reset();
    foreach (fdb[i]) fdb[i] = '{default: 0};
    foreach (shash[i]) shash[i] = '{default: 0};
    foreach (tcam[i]) tcam[i] = '{default: 0};
    foreach (vlan_member[i]) begin
      vlan_member[i] = 0;
      vlan_untag[i] = 0;
    end
    for (int p = 0; p < 16; p++) begin
      pvid[p] = 1;
      def_prio[p] = 0;
      filter_en[p] = 0;
      learn_en[p] = 1;
    end
    age_timer = 0;
    age_pending = 0;
    age_set = 0;
  endfunction

  // Commands
  function automatic gg_rsp_t model_cmd(gg_cmd_t cmd);
    gg_rsp_t r = '0;
    int idx = cmd.index;
    bit wr = cmd.op == CMD_WRITE;
    r.valid = !wr;
    case (cmd.table_id)
      TBL_STREAM_HASH:
      if (idx < 1024) begin
        if (wr) begin
          shash[idx].valid = cmd.data[63];
          shash[idx].key = cmd.data[62:0];
          shash[idx].handle = cmd.data[74:64];
          shash[idx].no_learn = cmd.data[75];
        end else begin
          r.data[62:0] = shash[idx].key;
          r.data[63] = shash[idx].valid;
          r.data[74:64] = shash[idx].handle;
          r.data[75] = shash[idx].no_learn;
        end
      end
      TBL_STREAM_TCAM:
      if (idx < 32) begin
        if (wr) begin
          tcam[idx].valid = cmd.data[63];
          tcam[idx].key = cmd.data[62:0];
          tcam[idx].handle = cmd.data[74:64];
          tcam[idx].no_learn = cmd.data[75];
          tcam[idx].mask = cmd.data[190:128];
        end else begin
          r.data[62:0] = tcam[idx].key;
          r.data[63] = tcam[idx].valid;
          r.data[74:64] = tcam[idx].handle;
          r.data[75] = tcam[idx].no_learn;
          r.data[190:128] = tcam[idx].mask;
        end
      end
      TBL_FDB:
      if (idx < 8192) begin
        if (wr) begin
          fdb[idx].valid = cmd.data[60];
          fdb[idx].is_static = cmd.data[61];
          fdb[idx].hit = cmd.data[62];
          fdb[idx].mac = cmd.data[47:0];
          fdb[idx].vid = cmd.data[59:48];
          fdb[idx].mask = cmd.data[61] ? cmd.data[79:64] & limit() : 0;
          fdb[idx].port = cmd.data[61] ? 0 : cmd.data[83:80];
          if (cmd.data[62]) last_seen[idx] = since_reset;
          else last_seen.delete(idx);
        end else begin
          r.data[47:0] = fdb[idx].mac;
          r.data[59:48] = fdb[idx].vid;
          r.data[60] = fdb[idx].valid;
          r.data[61] = fdb[idx].is_static;
          r.data[62] = fdb[idx].hit;
          r.data[79:64] = entry_mask(fdb[idx]);
          r.data[83:80] = fdb[idx].port;
        end
      end
      TBL_VLAN:
      if (idx < 4096) begin
        if (wr) begin
          vlan_member[idx] = cmd.data[15:0] & limit();
          vlan_untag[idx] = cmd.data[31:16] & limit();
        end else begin
          r.data[15:0] = vlan_member[idx];
          r.data[31:16] = vlan_untag[idx];
        end
      end
      TBL_PORT_IN:
      if (idx < NUM_PORTS) begin
        if (wr) begin
          pvid[idx] = cmd.data[11:0];
          def_prio[idx] = cmd.data[14:12];
          filter_en[idx] = cmd.data[15];
          learn_en[idx] = cmd.data[16];
        end else begin
          r.data[11:0] = pvid[idx];
          r.data[14:12] = def_prio[idx];
          r.data[15] = filter_en[idx];
          r.data[16] = learn_en[idx];
        end
      end
      default: r.valid = 1'b0;
    endcase
    if (r.valid) reads++;
    return r;
  endfunction

  function automatic void model_age();
    for (int w = 0; w < 4; w++) begin
      int i = age_set * 4 + w;
      if (fdb[i].valid && !fdb[i].is_static) begin
        if (fdb[i].hit) fdb[i].hit = 0;
        else begin
          int idle = since_reset - (last_seen.exists(i) ? last_seen[i] : 0);
          fdb[i].valid = 0;
          aged++;
          if (age_period >= 2 && last_seen.exists(i) && (idle < (FDB_SETS - 16) * age_period ||
                                  idle > (2 * FDB_SETS + 16) * age_period)) begin
            errors++;
            $error("entry %0d aged out after %0d idle cycles", i, idle);
          end
        end
      end
    end
    age_set = (age_set + 1) % FDB_SETS;
  endfunction

  // Frame decision, learning after the DA lookup
  function automatic void model_frame(input gg_item_t it, output gg_item_t o, output bit fail);
    gg_hdr_t h = it.eof.hdr;
    int port = it.eof.port;
    bit [11:0] vid = (h.vlan_tagged && h.vid != 0) ? h.vid : pvid[port];
    bit [2:0] prio = h.vlan_tagged ? h.pcp : def_prio[port];
    bit [62:0] key = {prio, vid, h.da};
    bit shit = 0;
    bit no_learn = 0;
    bit [10:0] handle = 0;
    bit [7:0] sset = stream_set(key);
    bit direct = it.eof.direct && port == HOST;
    bit link_local = h.da[47:4] == 44'h0180c200000;
    bit filt = filter_en[port] && !vlan_member[vid][port] && !link_local && !direct;
    bit [10:0] dset = fdb_set(h.da, vid);
    bit [10:0] aset = fdb_set(h.sa, vid);
    bit dhit = 0;
    bit [15:0] dmask = 0;
    bit [15:0] dst;
    gg_drop_e drop = it.eof.drop;
    fail = 0;
    o = it;

    for (int w = 3; w >= 0; w--) begin
      stream_t s = shash[sset*4+w];
      if (s.valid && s.key == key) begin
        shit = 1;
        handle = s.handle;
        no_learn = s.no_learn;
      end
    end
    if (!shit) begin
      for (int e = 31; e >= 0; e--) begin
        if (tcam[e].valid && ((key ^ tcam[e].key) & tcam[e].mask) == 0) begin
          shit = 1;
          handle = tcam[e].handle;
          no_learn = tcam[e].no_learn;
        end
      end
      if (shit) tcam_hits++;
    end else stream_hits++;

    for (int w = 3; w >= 0; w--) begin
      fdb_t f = fdb[dset*4+w];
      if (f.valid && f.mac == h.da && f.vid == vid) begin
        dhit = 1;
        dmask = entry_mask(f);
      end
    end

    // A header item looks up but never learns
    if (it.eof.header) begin
      headers++;
    end else if (!direct && learn_en[port] && it.eof.drop == DROP_NONE && !h.sa[40] && !filt &&
        no_learn) begin
      unlearned++;
    end else if (!direct && learn_en[port] && it.eof.drop == DROP_NONE && !h.sa[40] && !filt) begin
      int hw = -1;
      int fw = -1;
      for (int w = 3; w >= 0; w--) begin
        fdb_t f = fdb[aset*4+w];
        if (f.valid && f.mac == h.sa && f.vid == vid) hw = w;
        if (!f.valid) fw = w;
      end
      if (hw >= 0) begin
        int i = aset * 4 + hw;
        if (!fdb[i].is_static) begin
          if (fdb[i].port != port) moves++;
          fdb[i].port = port;
          fdb[i].hit = 1;
          last_seen[i] = since_reset;
        end
      end else if (fw >= 0) begin
        int i = aset * 4 + fw;
        fdb[i] = '{valid: 1, is_static: 0, hit: 1, mac: h.sa, vid: vid, mask: 0, port: port};
        learned++;
        last_seen[i] = since_reset;
        last_learned_sa = h.sa;
        last_learned_cycle = cycle;
      end else begin
        fail = 1;
        fails++;
      end
    end

    if (direct) dst = 16'(1) << it.eof.direct_port;
    else if (link_local) dst = 16'(1) << HOST;
    else if (filt) dst = 0;
    else if (dhit) dst = dmask & vlan_member[vid];
    else dst = vlan_member[vid];
    dst &= ~(16'(1) << port) & limit();
    if (drop == DROP_NONE) begin
      if (filt) begin
        drop = DROP_VLAN_INGRESS;
        filtered++;
      end else if (dst == 0) drop = DROP_NO_DEST;
      else if (dhit && !direct && !link_local) begin
        unicast++;
        if (h.da == last_learned_sa && cycle - last_learned_cycle <= 4) dependent++;
      end else floods++;
    end

    o.eof.drop = drop;
    o.fwd.stream_hit = shit;
    o.fwd.stream = handle;
    o.fwd.dst_mask = dst;
    o.fwd.untag_mask = vlan_untag[vid];
    o.fwd.vid = vid;
    o.fwd.rx_prio = prio;
    o.fwd.prio = prio;
    frames++;
  endfunction

  // Model step for the item in stage 2 of this cycle
  function automatic void model_step(gg_item_t it, int issue_cycle);
    bit slot = it.kind == ITEM_NOP || it.kind == ITEM_SWEEP;
    bit tick = age_period != 0 && age_timer == 0;
    bit visit = slot && age_pending > 0 && since_reset >= INIT_MIN_CYCLES;
    gg_item_t o = it;
    bit fail = 0;
    gg_rsp_t r = '0;

    case (it.kind)
      ITEM_FRAME: model_frame(it, o, fail);
      ITEM_CMD: r = model_cmd(it.cmd);
      default: if (visit) model_age();
    endcase
    if (issue_cycle >= 0) begin
      exp_item[issue_cycle+LATENCY] = o;
      exp_frame_drop_in[issue_cycle+LATENCY] = it.kind == ITEM_FRAME && it.eof.drop != DROP_NONE;
      exp_rsp[issue_cycle+LATENCY] = r;
      exp_fail[issue_cycle+LATENCY-1] = fail;
    end

    if (age_period == 0) begin
      age_timer = 0;
      age_pending = 0;
    end else begin
      age_timer = tick ? age_period - 1 : age_timer - 1;
      if (tick && !visit) age_pending = (age_pending < 15) ? age_pending + 1 : 15;
      else if (!tick && visit) age_pending--;
    end
  endfunction

  // Stimulus queue
  gg_item_t stim[$];

  function automatic gg_item_t nop();
    gg_item_t it = '0;
    it.kind = ITEM_NOP;
    return it;
  endfunction

  function automatic gg_item_t frame(int port, bit [47:0] da, bit [47:0] sa, bit is_tagged = 0,
                                     bit [11:0] vid = 0, bit [2:0] pcp = 0,
                                     gg_drop_e drop = DROP_NONE, bit direct = 0,
                                     int direct_port = 0);
    gg_item_t it = '0;
    it.kind = ITEM_FRAME;
    it.now = 40'($urandom);
    it.eof.port = 4'(port);
    it.eof.len = 14'(64 + $urandom_range(0, 1400));
    it.eof.head_cell = 14'($urandom);
    it.eof.hdr.da = da;
    it.eof.hdr.sa = sa;
    it.eof.hdr.vlan_tagged = is_tagged;
    it.eof.hdr.vid = vid;
    it.eof.hdr.pcp = pcp;
    it.eof.hdr.etype = 16'h0800;
    it.eof.drop = drop;
    it.eof.direct = direct;
    it.eof.direct_port = 4'(direct_port);
    it.fwd = '0;
    it.fwd.elig = 40'($urandom);
    return it;
  endfunction

  function automatic gg_item_t cmd(gg_cmd_op_e op, gg_table_e table_id, int index,
                                   bit [255:0] data = '0);
    gg_item_t it = '0;
    it.kind = ITEM_CMD;
    it.cmd.op = op;
    it.cmd.table_id = table_id;
    it.cmd.index = 16'(index);
    it.cmd.data = data;
    return it;
  endfunction

  task automatic push(gg_item_t it);
    stim.push_back(it);
  endtask

  task automatic push_frame(gg_item_t it);
    stim.push_back(it);
    stim.push_back(nop());
  endtask

  // Address pools with deliberate set collisions
  bit [47:0] macs[$];

  function automatic bit [47:0] colliding(bit [47:0] base, int k);
    bit [47:0] x = 48'(k);
    return base ^ (x << 11) ^ x;
  endfunction

  function automatic bit [255:0] vlan_data(bit [15:0] member, bit [15:0] untag);
    return {224'b0, untag, member};
  endfunction

  function automatic bit [255:0] port_data(bit [11:0] p_vid, bit [2:0] prio, bit filt, bit learn);
    return {239'b0, learn, filt, prio, p_vid};
  endfunction

  function automatic bit [255:0] fdb_data(bit [47:0] mac, bit [11:0] vid, bit valid, bit st,
                                          bit [15:0] mask, bit [3:0] port);
    bit [255:0] d = '0;
    d[47:0] = mac;
    d[59:48] = vid;
    d[60] = valid;
    d[61] = st;
    d[79:64] = mask;
    d[83:80] = port;
    return d;
  endfunction

  function automatic bit [255:0] stream_data(bit [47:0] da, bit [11:0] vid, bit [2:0] pcp,
                                             bit valid, bit [10:0] handle,
                                             bit [62:0] mask = '0, bit no_learn = 0);
    bit [255:0] d = '0;
    d[62:0] = {pcp, vid, da};
    d[63] = valid;
    d[74:64] = handle;
    d[75] = no_learn;
    d[190:128] = mask;
    return d;
  endfunction

  task automatic setup_basic();
    bit [15:0] all = limit();
    push(cmd(CMD_WRITE, TBL_VLAN, 1, vlan_data(all, all)));
    push(cmd(CMD_WRITE, TBL_VLAN, 10, vlan_data(16'h00ff & all, 16'h000f)));
    push(cmd(CMD_WRITE, TBL_VLAN, 20, vlan_data(16'h0f0f & all | (16'(1) << HOST), 0)));
    push(cmd(CMD_WRITE, TBL_PORT_IN, 3, port_data(10, 5, 1, 1)));
    push(cmd(CMD_WRITE, TBL_PORT_IN, 9, port_data(20, 2, 1, 1)));
    push(cmd(CMD_WRITE, TBL_PORT_IN, 4, port_data(1, 1, 0, 0)));
  endtask

  task automatic directed();
    bit [47:0] a = 48'h0200_0000_1001;
    bit [47:0] b = 48'h0200_0000_2002;
    bit [47:0] c = 48'h0200_0000_3003;
    bit [47:0] s = 48'h0200_0000_5005;
    bit [47:0] m = 48'h0200_0000_6006;
    bit [47:0] bcast = 48'hffff_ffff_ffff;
    bit [47:0] mcast = 48'h0100_5e00_0001;

    setup_basic();

    // Learn, then use at once
    push_frame(frame(1, bcast, a));
    push_frame(frame(2, a, b));
    push_frame(frame(1, b, a));
    push(cmd(CMD_READ, TBL_FDB, 4 * int'(fdb_set(a, 1)) + 0));

    // Station move
    push_frame(frame(6, c, a));
    push_frame(frame(2, a, b));

    // Static entries, never overwritten
    push(cmd(CMD_WRITE, TBL_FDB, 4 * int'(fdb_set(s, 1)) + 3, fdb_data(s, 1, 1, 1, 16'h0036, 0)));
    push_frame(frame(1, s, c));
    push_frame(frame(7, c, s));
    push_frame(frame(2, s, c));
    push(cmd(CMD_WRITE, TBL_FDB, 4 * int'(fdb_set(mcast, 1)), fdb_data(mcast, 1, 1, 1, 16'h0f00,
                                                                        0)));
    push_frame(frame(2, mcast, c));
    push_frame(frame(2, 48'h0100_5e00_0002, c));
    push(cmd(CMD_READ, TBL_FDB, 4 * int'(fdb_set(s, 1)) + 3));

    // Link-local, direct, drop already set
    push_frame(frame(3, 48'h0180_c200_000e, c));
    push_frame(frame(HOST, a, 48'h0200_0000_7777, 0, 0, 0, DROP_NONE, 1, 5));
    push_frame(frame(HOST, a, 48'h0200_0000_7777, 0, 0, 0, DROP_NONE, 1, HOST));
    push_frame(frame(2, a, 48'h0200_0000_8888, 0, 0, 0, DROP_RX_ERROR));
    push_frame(frame(5, 48'h0200_0000_8888, c));

    // VLAN filtering and classification
    push_frame(frame(3, a, 48'h0200_0000_9999, 1, 20, 6));
    push_frame(frame(3, 48'h0200_0000_9999, a, 1, 10, 6));
    push_frame(frame(9, a, 48'h0200_0000_aaaa, 1, 0, 4));
    push_frame(frame(9, a, 48'h0200_0000_aaaa, 1, 10, 4));
    push_frame(frame(4, a, 48'h0200_0000_bbbb));
    push_frame(frame(1, 48'h0200_0000_bbbb, a));

    // Full set and learn failure
    for (int k = 1; k <= 6; k++) push_frame(frame(k + 4, bcast, colliding(48'h0200_0012_3400, k)));
    for (int k = 1; k <= 6; k++) push_frame(frame(0, colliding(48'h0200_0012_3400, k), c));

    // Back-to-back pairs, the second frame addressed to the first one's new SA
    for (int k = 0; k < 40; k++) begin
      bit [47:0] fresh = colliding(48'h0200_0044_0000 + 48'(k / 6) * 48'h1_0000_0000, k % 6 + 1);
      push_frame(frame(k % 3 + 5, bcast, fresh));
      push_frame(frame(k % 2, fresh, c));
    end

    // Stream hashed hit, ternary fallback, commits in flight
    push(cmd(CMD_WRITE, TBL_STREAM_HASH, 4 * int'(stream_set({3'd0, 12'd1, b})) + 2,
             stream_data(b, 1, 0, 1, 11'd77)));
    push_frame(frame(1, b, a));
    push(cmd(CMD_WRITE, TBL_STREAM_TCAM, 5, stream_data(48'h0200_0000_0000, 0, 0, 1, 11'd500,
                                                         {3'b0, 12'b0, 48'hffff_ffff_0000})));
    push(cmd(CMD_WRITE, TBL_STREAM_TCAM, 2, stream_data(48'h0200_0000_1000, 0, 0, 1, 11'd200,
                                                         {3'b0, 12'b0, 48'hffff_ffff_f000})));
    push_frame(frame(2, a, b));
    push_frame(frame(2, c, b));
    push_frame(frame(2, b, c));
    push(cmd(CMD_READ, TBL_STREAM_TCAM, 2));
    push(cmd(CMD_WRITE, TBL_STREAM_HASH, 4 * int'(stream_set({3'd0, 12'd1, b})) + 2,
             stream_data(b, 1, 0, 0, 11'd77)));
    push(frame(1, b, a));
    push(cmd(CMD_WRITE, TBL_STREAM_TCAM, 5, 0));
    push(frame(1, b, a));
    push(cmd(CMD_READ, TBL_STREAM_HASH, 4 * int'(stream_set({3'd0, 12'd1, b})) + 2));
    push(frame(1, c, a));
    push(cmd(CMD_WRITE, TBL_FDB, 4 * int'(fdb_set(c, 1)), fdb_data(c, 1, 1, 0, 0, 4'd11)));
    push(frame(1, c, a));
    push(cmd(CMD_READ, TBL_FDB, 4 * int'(fdb_set(c, 1))));
    push(frame(11, a, c));
    push(cmd(CMD_READ, TBL_VLAN, 10));
    push(cmd(CMD_READ, TBL_PORT_IN, 3));
    push(cmd(CMD_READ, TBL_PORT_IN, NUM_PORTS));

    // Member streams that must not learn: no new entry, no move, no refresh
    push(cmd(CMD_WRITE, TBL_STREAM_HASH, 4 * int'(stream_set({3'd0, 12'd1, c})) + 1,
             stream_data(c, 1, 0, 1, 11'd90, '0, 1)));
    push_frame(frame(5, c, m));
    push_frame(frame(6, c, a));
    push_frame(frame(1, m, a));
    push_frame(frame(2, a, c));
    push(cmd(CMD_READ, TBL_STREAM_HASH, 4 * int'(stream_set({3'd0, 12'd1, c})) + 1));
    push(cmd(CMD_WRITE, TBL_STREAM_TCAM, 7, stream_data(48'h0200_0000_6000, 0, 0, 1, 11'd91,
                                                         {3'b0, 12'b0, 48'hffff_ffff_f000}, 1)));
    push_frame(frame(7, 48'h0200_0000_6001, 48'h0200_0000_6106));
    push_frame(frame(1, 48'h0200_0000_6106, c));
    push(cmd(CMD_READ, TBL_STREAM_TCAM, 7));
    push(cmd(CMD_READ, TBL_FDB, 4 * int'(fdb_set(a, 1))));
    for (int i = 0; i < 8; i++) push(nop());
  endtask

  // Random items over small key pools, so sets fill, stations move and
  // frames depend on the learns just ahead of them
  task automatic random_items(int count);
    bit [15:0] all = limit();
    for (int k = 0; k < 6; k++) macs.push_back(colliding(48'h0200_00ab_cd00, k));
    for (int k = 0; k < 10; k++) macs.push_back(48'h0200_0100_0000 + 48'($urandom_range(0, 255)));
    macs.push_back(48'hffff_ffff_ffff);
    macs.push_back(48'h0180_c200_0003);
    macs.push_back(48'h0300_0000_0001);
    push(cmd(CMD_WRITE, TBL_VLAN, 1, vlan_data(all, 16'h0003)));
    push(cmd(CMD_WRITE, TBL_VLAN, 7, vlan_data(16'h0f3c & all | (16'(1) << HOST), 16'h0f00)));
    for (int n = 0; n < count; n++) begin
      int r = $urandom_range(0, 99);
      if (r < 55) begin
        int port = $urandom_range(0, NUM_PORTS - 1);
        bit [47:0] da = macs[$urandom_range(0, macs.size() - 1)];
        bit [47:0] sa = macs[$urandom_range(0, 15)];
        bit is_tagged = $urandom_range(0, 3) == 0;
        bit [11:0] vid = $urandom_range(0, 2) == 0 ? 12'd7 : 12'd1;
        gg_drop_e drop = $urandom_range(0, 15) == 0 ? DROP_RX_ERROR : DROP_NONE;
        bit direct = port == HOST && $urandom_range(0, 3) == 0;
        gg_item_t item = frame(port, da, sa, is_tagged, vid, 3'($urandom), drop, direct,
                               $urandom_range(0, 15));
        if (port != HOST && $urandom_range(0, 7) == 0) item.eof.header = 1'b1;
        if (stim.size() != 0 && stim[$].kind == ITEM_FRAME) push(nop());
        push(item);

        // Now and then a tagged frame is followed at once by one to its SA, so
        // that a forward depends on a learn two cycles ahead whatever the
        // random numbers of the simulator.
        if (is_tagged && drop == DROP_NONE && !direct && $urandom_range(0, 1) == 0) begin
          push(nop());
          push(frame((port + 1) % NUM_PORTS, sa, macs[$urandom_range(0, 15)], 1'b1, vid, 3'($urandom)));
        end
      end else if (r < 63) begin
        int port = $urandom_range(0, NUM_PORTS);
        push(cmd(CMD_WRITE, TBL_PORT_IN, port, port_data($urandom_range(0, 1) ? 12'd1 : 12'd7,
                                                         3'($urandom), $urandom_range(0, 3) == 0,
                                                         $urandom_range(0, 5) != 0)));
      end else if (r < 70) begin
        bit [47:0] mac = macs[$urandom_range(0, macs.size() - 1)];
        bit [11:0] vid = $urandom_range(0, 1) ? 12'd7 : 12'd1;
        int index = 4 * int'(fdb_set(mac, vid)) + $urandom_range(0, 3);
        bit st = $urandom_range(0, 1);
        push(cmd(CMD_WRITE, TBL_FDB, index, fdb_data(mac, vid, $urandom_range(0, 3) != 0, st,
                                                     16'($urandom), 4'($urandom_range(0, 15)))));
      end else if (r < 78) begin
        bit [47:0] mac = macs[$urandom_range(0, macs.size() - 1)];
        bit [11:0] vid = $urandom_range(0, 1) ? 12'd7 : 12'd1;
        push(cmd(CMD_READ, TBL_FDB, 4 * int'(fdb_set(mac, vid)) + $urandom_range(0, 3)));
      end else if (r < 83) begin
        bit [47:0] mac = macs[$urandom_range(0, macs.size() - 1)];
        bit [11:0] vid = $urandom_range(0, 1) ? 12'd7 : 12'd1;
        bit [2:0] pcp = 3'($urandom_range(0, 1));
        int index = 4 * int'(stream_set({pcp, vid, mac})) + $urandom_range(0, 3);
        push(cmd($urandom_range(0, 2) == 0 ? CMD_READ : CMD_WRITE, TBL_STREAM_HASH, index,
                 stream_data(mac, vid, pcp, $urandom_range(0, 3) != 0, 11'($urandom), '0,
                             $urandom_range(0, 3) == 0)));
      end else if (r < 87) begin
        bit [62:0] mask = {3'($urandom), 12'($urandom_range(0, 1) ? 12'hfff : 12'h0), 48'hffff_ff00_0000};
        push(cmd($urandom_range(0, 2) == 0 ? CMD_READ : CMD_WRITE, TBL_STREAM_TCAM,
                 $urandom_range(0, 33), stream_data(macs[$urandom_range(0, macs.size() - 1)],
                                                     $urandom_range(0, 1) ? 12'd7 : 12'd1,
                                                     3'($urandom), $urandom_range(0, 1),
                                                     11'($urandom), mask,
                                                     $urandom_range(0, 3) == 0)));
      end else if (r < 91) begin
        int vid = $urandom_range(0, 1) ? 1 : 7;
        if ($urandom_range(0, 1)) push(cmd(CMD_READ, TBL_VLAN, vid));
        else push(cmd(CMD_WRITE, TBL_VLAN, vid, vlan_data(16'($urandom) | 16'h1, 16'($urandom))));
      end else if (r < 95) begin
        gg_item_t it = nop();
        it.kind = ITEM_SWEEP;
        it.sweep_index = 16'($urandom);
        push(it);
      end else begin
        push(nop());
      end
    end
  endtask

  // Aging: one entry refreshed, one idle, checked by lookups after the window
  task automatic aging_items();
    bit [47:0] busy = 48'h0200_0000_0b0b;
    bit [47:0] idle = 48'h0200_0000_0d0d;
    int window = 2 * FDB_SETS * age_period;
    push(cmd(CMD_WRITE, TBL_VLAN, 1, vlan_data(limit(), 0)));
    push(cmd(CMD_WRITE, TBL_FDB, 4 * int'(fdb_set(48'h0200_0000_0e0e, 1)),
             fdb_data(48'h0200_0000_0e0e, 1, 1, 1, 16'h0004, 0)));
    push_frame(frame(1, 48'hffff_ffff_ffff, busy));
    push_frame(frame(2, 48'hffff_ffff_ffff, idle));
    for (int n = 0; n < window + 4 * age_period * 8; n += 64) begin
      push_frame(frame(1, 48'hffff_ffff_ffff, busy));
      for (int i = 0; i < 31; i++) push_frame(frame(3, busy, 48'h0200_0000_0e0e));
    end
    push_frame(frame(3, idle, busy));
    push_frame(frame(3, 48'h0200_0000_0e0e, busy));
  endtask

  // Checks of the output against the model
  task automatic check_outputs();
    if (exp_item.exists(cycle)) begin
      gg_item_t e = exp_item[cycle];
      gg_item_t o = out_item;
      checks++;
      if (exp_frame_drop_in[cycle]) o.fwd = e.fwd;
      if (e.kind == ITEM_NOP) o = e;
      if (out_item.kind !== e.kind) o.kind = out_item.kind;
      if (o !== e) begin
        errors++;
        $error("cycle %0d: got kind %0d dst %h drop %0d stream %0d/%0d vid %0d prio %0d untag %h",
               cycle, o.kind, o.fwd.dst_mask, o.eof.drop, o.fwd.stream_hit, o.fwd.stream,
               o.fwd.vid, o.fwd.rx_prio, o.fwd.untag_mask);
        $error("cycle %0d: expected kind %0d dst %h drop %0d stream %0d/%0d vid %0d prio %0d untag %h",
               cycle, e.kind, e.fwd.dst_mask, e.eof.drop, e.fwd.stream_hit, e.fwd.stream,
               e.fwd.vid, e.fwd.rx_prio, e.fwd.untag_mask);
      end
      exp_item.delete(cycle);
      exp_frame_drop_in.delete(cycle);
    end else if (out_item.kind !== ITEM_NOP) begin
      errors++;
      $error("cycle %0d: unexpected item kind %0d", cycle, out_item.kind);
    end
    if (exp_rsp.exists(cycle)) begin
      if (rsp !== exp_rsp[cycle]) begin
        errors++;
        $error("cycle %0d: response %0b %h, expected %0b %h", cycle, rsp.valid, rsp.data,
               exp_rsp[cycle].valid, exp_rsp[cycle].data);
      end
      exp_rsp.delete(cycle);
    end else if (rsp !== '0) begin
      errors++;
      $error("cycle %0d: unexpected response", cycle);
    end
    if (exp_fail.exists(cycle)) begin
      if (learn_fail !== exp_fail[cycle]) begin
        errors++;
        $error("cycle %0d: learn failure %b, expected %b", cycle, learn_fail, exp_fail[cycle]);
      end
      exp_fail.delete(cycle);
    end else if (learn_fail !== 1'b0) begin
      errors++;
      $error("cycle %0d: unexpected learn failure", cycle);
    end
  endtask

  // One cycle: check, drive, and step the model for the item now in stage 2.
  // Everything runs in this one process, so no event order between blocks
  // matters.
  task automatic run_cycle(bit leave_reset = 0);
    gg_item_t it;
    @(negedge clk);
    if (leave_reset) rst_n = 1'b1;
    if (rst_n) begin
      check_outputs();
      it = (lkp_init_done && stim.size() != 0) ? stim.pop_front() : nop();
      in_item <= it;
      pipe.push_back(it);
      model_step(pipe.pop_front(), cycle - 2);
      since_reset++;
    end
    cycle++;
  endtask

  // Reset for three cycles, then check that clearing takes INIT_MIN_CYCLES.
  // Whatever was in flight is lost, so the model forgets it too.
  task automatic reset_and_init();
    int init_cycles;
    rst_n = 1'b0;
    in_item <= nop();
    model_reset();
    exp_item.delete();
    exp_frame_drop_in.delete();
    exp_rsp.delete();
    exp_fail.delete();
    last_seen.delete();
    pipe.delete();
    pipe.push_back(nop());
    pipe.push_back(nop());
    since_reset = 0;
    repeat (3) run_cycle();
    run_cycle(1);
    init_cycles = 1;
    while (!lkp_init_done && init_cycles < INIT_MIN_CYCLES + 10) begin
      run_cycle();
      init_cycles++;
    end
    if (init_cycles != INIT_MIN_CYCLES + 1) begin
      errors++;
      $error("init took %0d cycles", init_cycles - 1);
    end
    resets++;
  endtask

  initial begin
    int run_count;
    if (!$value$plusargs("items=%d", num_items)) num_items = 4000;
    if (!$value$plusargs("age=%d", age_period)) age_period = 0;
    if (!$value$plusargs("midreset=%d", mid_reset)) mid_reset = 0;
    do_directed = $test$plusargs("directed");
    do_random = $test$plusargs("random");
    do_aging = $test$plusargs("aging");
    cfg = '0;
    cfg.age_period = 32'(age_period);
    cycle = 0;
    in_item = nop();
    reset_and_init();

    if (do_directed) directed();
    if (do_random) random_items(num_items);
    if (do_aging) aging_items();
    run_count = 0;
    while (stim.size() != 0) begin
      run_cycle();
      run_count++;
      if (run_count == mid_reset) reset_and_init();
    end
    repeat (LATENCY + 4) run_cycle();

    $display("items %0d frames %0d unicast %0d floods %0d learned %0d moves %0d fails %0d",
             checks, frames, unicast, floods, learned, moves, fails);
    $display("not learned for their stream %0d header items %0d", unlearned, headers);
    $display("filtered %0d stream hits %0d ternary hits %0d reads %0d aged %0d dependent %0d",
             filtered, stream_hits, tcam_hits, reads, aged, dependent);
    foreach (exp_item[c]) begin
      if (exp_item[c].kind != ITEM_NOP) begin
        errors++;
        $error("item due in cycle %0d never came out", c);
      end
    end
    if (do_directed && (dependent < 20 || fails == 0 || moves == 0 || filtered == 0 || tcam_hits == 0 ||
                        stream_hits == 0 || unicast == 0 || unlearned < 4)) begin
      errors++;
      $error("directed scenario did not reach every case");
    end
    if (do_random && (dependent == 0 || fails == 0 || moves == 0 || reads == 0 ||
                      unlearned == 0 || headers == 0)) begin
      errors++;
      $error("random run did not reach every case");
    end
    if (mid_reset != 0 && resets != 2) begin
      errors++;
      $error("reset in mid-traffic did not happen");
    end
    if (do_aging && aged != 1) begin
      errors++;
      $error("aging removed %0d entries, expected 1", aged);
    end
    if (errors == 0 && checks > 100) $display("TEST PASSED");
    else $error("%0d errors in %0d checks", errors, checks);
    $finish;
  end

  // Watchdog
  initial begin
    #(MAX_CYCLES * 10);
    $error("watchdog: no finish after %0d cycles", MAX_CYCLES);
    $finish;
  end

endmodule
