// Testbench of one port's selector and transmit path with queue, buffer and MAC models
module tb_tx #(
    parameter bit EN_CBS = 1'b1,
    parameter bit EN_TAS = 1'b1,
    parameter bit PMAC = 1'b0,
    parameter int URGENT_WORDS = gg_pkg::gg_urgent_words(17)
);
  import gg_pkg::*;
  import gg_tx_pkg::*;

  localparam int RD_LAT = 3;
  localparam longint INCR = 204800;  // 3.125 ns
  localparam int PORT = 2;
  localparam int NUM_SRC_TB = 17;
  localparam int CUT_BOUND = gg_urgent_read_bound(NUM_SRC_TB);

  logic clk = 0;
  logic rst_n = 1;
  // A falling edge resets flops that start from random values. The clock
  // starts after it, so no check samples the state from before the reset.
  initial #1 rst_n = 0;
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  string test_name;
  int gnt_pct = 100;
  bit urgent_only = 0;
  int urgent_wait = gg_urgent_read_bound(17);
  int urgent_age = 0;
  int urgent_every = 1;
  int urgent_period = 0;
  longint urgent_last = 0;
  int urgent_count = 0;
  bit urgent_skip = 0;
  int line_pace = 0;
  int pace_milli = 2048;
  int ready_pct = 100;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  // Time
  gg_time_t tb_now;
  logic [EPOCH_W-1:0] tb_epoch;
  gg_ptp_time_t tb_ptp_now;
  longint now_units;  // unwrapped local time
  longint ptp_incr = INCR;
  longint ptp_jump = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_now <= '0;
      tb_epoch <= '0;
      tb_ptp_now <= PTP_TIME_W'(1000) << 16;
      now_units <= 0;
    end else begin
      {tb_epoch, tb_now} <= {tb_epoch, tb_now} + ETIME_W'(INCR);
      tb_ptp_now <= tb_ptp_now + PTP_TIME_W'(ptp_incr) + PTP_TIME_W'(ptp_jump);
      now_units <= now_units + INCR;
    end
  end
  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  logic csr_dcmd_valid = 0;
  gg_cmd_t csr_dcmd = '0;
  gg_rsp_t txsel_csr_rsp, tx_csr_rsp;
  gg_head_t [NUM_CLASSES-1:0] qm_head;
  logic deq_valid;
  gg_deq_t deq;
  logic copy_valid;
  gg_copy_t copy;
  logic start_valid, start_drop, start_bounded;
  gg_etime_t start_time, start_latest;
  logic [TPB_W-1:0] tpb;
  logic tx_ready, tx_started, tx_dropped, tx_busy;
  gg_class_t tx_busy_class;
  gg_etime_t tx_busy_end;
  logic release_valid;
  gg_release_t release_rec;
  logic rd_req, rd_gnt, rd_valid, link_valid;
  gg_rd_req_t rd;
  gg_word_t   rd_data;
  gg_cell_t   link;
  logic m_tvalid, m_tready, m_tlast, m_tuser;
  logic [BEAT_W-1:0] m_tdata;
  logic [KEEP_W-1:0] m_tkeep;
  logic [PORT_W-1:0] m_tid;
  logic evt_valid, ts_valid, drop_valid;
  gg_len_t evt_len, drop_len;
  gg_ts_evt_t ts;
  logic init_done = 0;
  gg_cut_cfg_t cut_cfg = '0;
  gg_cfg_t tx_cfg = '{max_frame_len: LEN_W'(1518), default: '0};
  gg_frontier_t [NUM_SRC_TB-1:0] frontier = '0;
  logic cut_end_valid = 0;
  gg_cut_end_t cut_end = '0;
  logic cut_evt_valid;
  gg_cut_evt_e cut_evt;

  gg_txsel #(
      .PORT_ID(PORT),
      .EN_CBS (EN_CBS),
      .EN_TAS (EN_TAS)
  ) u_txsel (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tb_now                (tb_now),
      .tb_epoch              (tb_epoch),
      .tb_ptp_now            (tb_ptp_now),
      .csr_dcmd_valid        (csr_dcmd_valid),
      .csr_dcmd              (csr_dcmd),
      .txsel_csr_rsp         (txsel_csr_rsp),
      .qm_txsel_head         (qm_head),
      .txsel_qm_deq_valid    (deq_valid),
      .txsel_qm_deq          (deq),
      .tx_txsel_ready        (tx_ready),
      .tx_txsel_started      (tx_started),
      .tx_txsel_dropped      (tx_dropped),
      .tx_txsel_busy         (tx_busy),
      .tx_txsel_busy_class   (tx_busy_class),
      .tx_txsel_busy_end     (tx_busy_end),
      .txsel_tx_start_valid  (start_valid),
      .txsel_tx_start_drop   (start_drop),
      .txsel_tx_start_time   (start_time),
      .txsel_tx_start_bounded(start_bounded),
      .txsel_tx_start_latest (start_latest),
      .txsel_tx_tpb          (tpb)
  );

  gg_tx #(
      .PORT_ID     (PORT),
      .PMAC        (PMAC),
      .URGENT_WORDS(URGENT_WORDS),
      .NUM_SRC     (NUM_SRC_TB),
      .CUT_BOUND   (CUT_BOUND)
  ) u_tx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .tb_now                (tb_now),
      .tb_epoch              (tb_epoch),
      .tb_ptp_now            (tb_ptp_now),
      .csr_dcmd_valid        (csr_dcmd_valid),
      .csr_dcmd              (csr_dcmd),
      .tx_csr_rsp            (tx_csr_rsp),
      .csr_tx_cfg            (tx_cfg),
      .qm_tx_copy_valid      (copy_valid),
      .qm_tx_copy            (copy),
      .csr_cut_cfg           (cut_cfg),
      .rx_tx_frontier        (frontier),
      .qm_tx_cut_end_valid   (cut_end_valid),
      .qm_tx_cut_end         (cut_end),
      .txsel_tx_start_valid  (start_valid),
      .txsel_tx_start_drop   (start_drop),
      .txsel_tx_start_time   (start_time),
      .txsel_tx_start_bounded(start_bounded),
      .txsel_tx_start_latest (start_latest),
      .txsel_tx_tpb          (tpb),
      .tx_txsel_ready        (tx_ready),
      .tx_txsel_started      (tx_started),
      .tx_txsel_dropped      (tx_dropped),
      .tx_txsel_busy         (tx_busy),
      .tx_txsel_busy_class   (tx_busy_class),
      .tx_txsel_busy_end     (tx_busy_end),
      .tx_qm_release_valid   (release_valid),
      .tx_qm_release         (release_rec),
      .tx_bm_rd_req          (rd_req),
      .tx_bm_rd              (rd),
      .bm_tx_rd_gnt          (rd_gnt),
      .bm_tx_rd_valid        (rd_valid),
      .bm_tx_rd_data         (rd_data),
      .bm_tx_link_valid      (link_valid),
      .bm_tx_link            (link),
      .m_tvalid              (m_tvalid),
      .m_tready              (m_tready),
      .m_tdata               (m_tdata),
      .m_tkeep               (m_tkeep),
      .m_tlast               (m_tlast),
      .m_tuser               (m_tuser),
      .m_tid                 (m_tid),
      .tx_csr_evt_valid      (evt_valid),
      .tx_csr_evt_len        (evt_len),
      .tx_csr_drop_valid     (drop_valid),
      .tx_csr_drop_len       (drop_len),
      .tx_csr_cut_evt_valid  (cut_evt_valid),
      .tx_csr_cut_evt        (cut_evt),
      .tx_tb_ts_valid        (ts_valid),
      .tx_tb_ts              (ts)
  );

  // Frames
  class frame_c;
    int id;
    int cls;
    int len;
    byte data[$];
    bit vtag;
    bit untag;
    int vid;
    int prio;
    bit yellow;
    longint elig;  // local time units, unwrapped
    longint avail_cycle;
    int in_port;
    int head_cell;
    int cells;
    bit ptp;
    int msg;
    int seq;
    bit rtag;
    bit frer;
    bit seq_valid;
    bit encode;
    int rtag_seq;
    longint copy_cycle;
    longint start_units;
    longint start_cycle;
    longint start_ptp_ns;
    longint end_cycle;
    // cut-through: the cycle each cell's write is granted, the cycle gg_qm
    // broadcasts the end, and whether the frame is errored
    bit cut;
    bit cut_error;
    int pause_cells;
    longint wr_cycle[$];
    longint known_cycle;
    // A frame that stops being stored on the first beat of a cell it has
    // just taken keeps that cell without a byte, and an oversize frame
    // reports in its record the bytes it received past those stored. The
    // empty cell is written, and the end shown, end_delay cycles after the
    // last full cell, as when the reception bound ends a paused frame.
    int empty_cells;
    int unstored_bytes;
    int end_delay;
    longint stored_read_cycle;
    int outcome;
    int cells_read;
    // Start window as committed, and the drop as the testbench saw it
    bit drop_flagged;
    bit latest_bounded;
    longint latest_units;
    longint drop_cycle;
    longint drop_units;
    longint last_read_cycle;
  endclass

  frame_c queue_q[NUM_CLASSES][$];
  frame_c expect_q[$];
  frame_c sent_q[$];
  gg_word_t cell_mem[int];
  int cell_link[int];
  frame_c cell_frame[int];
  int cell_pos[int];
  bit underrun_free = 1;
  localparam int CUT_HEAD_LEN = 1518 + 4;
  // Outcome of a dropped copy, beside the cut-through events
  localparam int OUTCOME_DROP = 4;
  int next_cell = 0;
  int frame_ids = 0;
  bit [2:0] pcp_remap[8];
  int rate_mbps = 10000;

  function automatic frame_c make_frame(int cls, int len, bit vtag, bit untag, longint elig);
    frame_c f = new();
    f.id = frame_ids++;
    f.cls = cls;
    f.len = len;
    f.vtag = vtag;
    f.untag = untag;
    f.vid = $urandom_range(1, 4094);
    f.prio = $urandom_range(0, 7);
    f.yellow = $urandom_range(0, 3) == 0;
    f.elig = elig;
    f.avail_cycle = 0;
    f.in_port = $urandom_range(0, 12);
    f.data = {};
    for (int i = 0; i < len; i++) f.data.push_back(byte'($urandom));
    if (vtag) begin
      f.data[12] = 8'h81;
      f.data[13] = 8'h00;
    end
    f.ptp = 0;
    f.rtag = 0;
    f.frer = 0;
    f.seq_valid = 0;
    f.encode = 0;
    f.rtag_seq = 0;
    f.cut = 0;
    f.cut_error = 0;
    f.pause_cells = 0;
    f.known_cycle = 0;
    f.empty_cells = 0;
    f.unstored_bytes = 0;
    f.end_delay = 0;
    f.stored_read_cycle = -1;
    f.outcome = -1;
    f.cells_read = 0;
    f.drop_flagged = 0;
    f.latest_bounded = 0;
    f.latest_units = 0;
    f.drop_cycle = -1;
    f.drop_units = 0;
    f.last_read_cycle = -1;
    return f;
  endfunction

  // Stored R-TAG behind the SA or the VLAN tag, with random reserved bits
  // that a sent tag must not copy. Then the FRER fields of the descriptor.
  function automatic void add_rtag(frame_c f, int seq);
    int pos = f.vtag ? 16 : 12;
    byte tag[6];
    tag = '{8'hf1, 8'hc1, byte'($urandom), byte'($urandom), byte'(seq >> 8), byte'(seq)};
    for (int i = 0; i < 6; i++) f.data.insert(pos + i, tag[i]);
    f.len += 6;
    f.rtag = 1;
  endfunction

  function automatic void set_frer(frame_c f, bit frer, bit seq_valid, bit encode, int seq);
    f.frer = frer;
    f.seq_valid = seq_valid;
    f.encode = encode;
    f.rtag_seq = seq;
  endfunction

  // The copy gains a tag only when its frame has FRER, a number, no stored
  // tag and the port in the encode mask
  function automatic bit rtag_sent(frame_c f);
    return f.frer && f.seq_valid && f.encode;
  endfunction

  function automatic int head_len(frame_c f);
    return f.len + ((rtag_sent(f) && !f.rtag) ? 6 : 0);
  endfunction

  function automatic void make_ptp(frame_c f);
    int base = (f.vtag ? 16 : 12) + (f.rtag ? 6 : 0);
    f.ptp = 1;
    f.msg = $urandom_range(0, 15);
    f.seq = $urandom_range(0, 65535);
    f.data[base] = 8'h88;
    f.data[base+1] = 8'hf7;
    f.data[base+2] = byte'({4'h1, 4'(f.msg)});
    f.data[base+2+30] = byte'(f.seq >> 8);
    f.data[base+2+31] = byte'(f.seq);
  endfunction

  // Store the frame in cells and queue it
  function automatic void enqueue(frame_c f);
    int ncell = (f.len + 127) / 128 + f.empty_cells;
    int prev = -1;
    for (int c = 0; c < ncell; c++) begin
      int idx;
      idx = next_cell;
      next_cell = (next_cell + 1 + $urandom_range(0, 1)) % 16384;
      for (int w = 0; w < 4; w++) begin
        gg_word_t word;
        for (int b = 0; b < 32; b++) begin
          int pos;
          pos = c * 128 + w * 32 + b;
          word[b*8+:8] = (pos < f.len) ? f.data[pos] : 8'hxx;
        end
        cell_mem[idx*4+w] = word;
      end
      if (prev >= 0) cell_link[prev] = idx;
      else f.head_cell = idx;
      prev = idx;
    end
    cell_link[prev] = $urandom_range(0, 4095);
    f.cells = ncell;
    queue_q[f.cls].push_back(f);
  endfunction

  function automatic void edited(frame_c f, ref byte out[$]);
    bit out_tagged = !f.untag;
    int body = (f.vtag ? 16 : 12) + ((f.frer && f.rtag) ? 6 : 0);
    bit dei = f.yellow || (f.vtag && f.data[14][4]);
    out = {};
    for (int i = 0; i < 12; i++) out.push_back(f.data[i]);
    if (out_tagged) begin
      out.push_back(8'h81);
      out.push_back(8'h00);
      out.push_back(byte'({pcp_remap[f.prio], dei, 4'(f.vid >> 8)}));
      out.push_back(byte'(f.vid));
    end
    if (rtag_sent(f)) begin
      out.push_back(8'hf1);
      out.push_back(8'hc1);
      out.push_back(8'h00);
      out.push_back(8'h00);
      out.push_back(byte'(f.rtag_seq >> 8));
      out.push_back(byte'(f.rtag_seq));
    end
    for (int i = body; i < f.len; i++) out.push_back(f.data[i]);
  endfunction

  function automatic int sent_len(frame_c f);
    byte out[$];
    edited(f, out);
    return out.size();
  endfunction

  // Queue model: heads registered from the class queues
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (queue_q[c].size() > 0 && queue_q[c][0].avail_cycle <= cycle) begin
        automatic bit pending = queue_q[c][0].cut && cycle < queue_q[c][0].known_cycle;
        qm_head[c].valid <= 1'b1;
        qm_head[c].len <= pending ? LEN_W'(CUT_HEAD_LEN) : LEN_W'(head_len(queue_q[c][0]));
        qm_head[c].elig <= ETIME_W'(queue_q[c][0].elig);
        qm_head[c].shaped_queue <= '0;
        qm_head[c].pending <= pending;
      end else begin
        qm_head[c] <= '0;
      end
    end
  end

  frame_c copy_pipe[$];
  longint copy_due[$];
  longint last_deq = -100;
  frame_c window_q[$];

  // The start window of each dequeue is taken in the same block, so the
  // order against the dequeue never depends on the simulator's scheduling
  always @(posedge clk) begin
    if (!rst_n) window_q = {};
    if (start_valid) begin
      if (window_q.size() == 0) begin
        $error("start window without a dequeue");
        errors++;
      end else begin
        automatic frame_c w = window_q.pop_front();
        w.drop_flagged = start_drop;
        w.latest_bounded = start_bounded;
        w.latest_units = longint'(start_latest);
      end
    end
    if (deq_valid) begin
      frame_c f;
      if (cycle - last_deq < QM_HEAD_LAT) begin
        $error("dequeues %0d cycles apart", cycle - last_deq);
        errors++;
      end
      last_deq = cycle;
      if (queue_q[deq.tclass].size() == 0) begin
        $error("dequeue of empty class %0d", deq.tclass);
        errors++;
      end else begin
        f = queue_q[deq.tclass].pop_front();
        window_q.push_back(f);
        copy_pipe.push_back(f);
        copy_due.push_back(cycle + 3);
        expect_q.push_back(f);
      end
    end
  end

  // The queue and buffer models drop what is in flight while reset is
  // applied, as gg_qm and gg_bm do, so nothing arrives after it ends
  always @(posedge clk or negedge rst_n) begin
    copy_valid <= 1'b0;
    if (!rst_n) begin
      copy_pipe = {};
      copy_due  = {};
    end else if (copy_due.size() > 0 && copy_due[0] <= cycle) begin
      automatic frame_c f = copy_pipe.pop_front();
      void'(copy_due.pop_front());
      f.copy_cycle = cycle;
      copy_valid <= 1'b1;
      copy <= '0;
      copy.head_cell <= CELL_W'(f.head_cell);
      copy.tclass <= CLASS_W'(f.cls);
      copy.desc.cell_cnt <= CELL_CNT_W'(f.cells);
      copy.desc.len <= LEN_W'(f.len + f.unstored_bytes);
      copy.desc.elig <= ETIME_W'(f.elig);
      copy.desc.copies <= COPY_W'(2);
      copy.desc.in_port <= PORT_W'(f.in_port);
      copy.desc.vid <= VID_W'(f.vid);
      copy.desc.prio <= PCP_W'(f.prio);
      copy.desc.vlan_tagged <= f.vtag;
      copy.desc.color <= f.yellow ? COLOR_YELLOW : COLOR_GREEN;
      copy.desc.untag_mask <= f.untag ? MAX_PORTS'(1 << PORT) : MAX_PORTS'(16'h0001);
      copy.desc.frer_en <= f.frer;
      copy.desc.rtag_stored <= f.rtag;
      copy.desc.seq_valid <= f.seq_valid;
      copy.desc.seq <= SEQ_W'(f.rtag_seq);
      copy.desc.encode_mask <= f.encode ? MAX_PORTS'(16'h0a04) : MAX_PORTS'(16'h0a00);
      if (f.cut) begin
        copy.desc.cut <= 1'b1;
        if (cycle < f.known_cycle) begin
          copy.desc.pending <= 1'b1;
          copy.desc.cell_cnt <= '0;
          copy.desc.len <= '0;
        end else begin
          copy.desc.error <= f.cut_error;
        end
      end
    end
  end

  // Buffer model: fixed latency reads, link two cycles after the grant
  gg_word_t word_due[longint];
  int link_due[longint];
  longint next_slot = 0;

  always @(posedge clk or negedge rst_n) begin
    rd_valid   <= 1'b0;
    link_valid <= 1'b0;
    if (!rst_n) begin
      word_due.delete();
      link_due.delete();
    end else if (word_due.exists(cycle + 1)) begin
      rd_valid <= 1'b1;
      rd_data  <= word_due[cycle+1];
      word_due.delete(cycle + 1);
    end
    if (rst_n && link_due.exists(cycle + 1)) begin
      link_valid <= 1'b1;
      link <= CELL_W'(link_due[cycle+1]);
      link_due.delete(cycle + 1);
    end
  end

  // Grant decided on the request alone
  logic gnt_roll;
  always @(posedge clk) gnt_roll <= $urandom_range(1, 100) <= gnt_pct;
  logic rd_gnt_comb;
  assign rd_gnt_comb = urgent_only ?
      rd_req && (rd.first || (rd.urgent && (urgent_age >= urgent_wait || urgent_skip ||
      (urgent_period > 0 && cycle - urgent_last >= urgent_period)))) :
      rd_req && gnt_roll;
  assign rd_gnt = rd_gnt_comb;

  // In the urgent test a first read is granted at once, a continuing read only once it is
  // urgent and has waited the buffer's bound
  always @(posedge clk) begin
    if (rd_req && !rd.first && rd.urgent && !rd_gnt) urgent_age <= urgent_age + 1;
    else urgent_age <= 0;
    if (rd_req && !rd.first && rd_gnt) begin
      urgent_last <= cycle;
      urgent_count <= urgent_count + 1;
      urgent_skip <= urgent_every > 1 && (urgent_count + 1) % urgent_every != 0;
    end
  end

  always @(posedge clk) begin
    if (rd_req && rd_gnt_comb) begin
      automatic int idx = int'(rd.cell_index);
      if (!cell_mem.exists(idx * 4)) begin
        $error("read of unknown cell %0d", idx);
        errors++;
      end else begin
        // Words of one port never overlap, so an op waits for the one before it
        if (next_slot < cycle + RD_LAT) next_slot = cycle + RD_LAT;
        for (int k = 0; k < int'(rd.words); k++) word_due[next_slot+k] = cell_mem[idx*4+k];
        next_slot += rd.words;
        link_due[cycle+(urgent_only ? 3 : 2)] = cell_link[idx];
      end
      if (cell_frame.exists(idx) && cell_frame[idx].cut) begin
        automatic frame_c f = cell_frame[idx];
        automatic int k = cell_pos[idx];
        if (cycle <= f.wr_cycle[k]) begin
          $error("frame %0d cell %0d read at cycle %0d, written at %0d", f.id, k, cycle,
                 f.wr_cycle[k]);
          errors++;
        end
        f.cells_read++;
        if (k == f.cells - f.empty_cells - 1) f.stored_read_cycle = cycle;
        if (k == f.cells - 1) f.last_read_cycle = cycle;
        if (int'(rd.copies) != ((k == 0) ? 3 : 2)) begin
          $error("copy count %0d on cell %0d of cut-through frame %0d", rd.copies, k, f.id);
          errors++;
        end
      end else if (rd.copies != 2) begin
        $error("copy count %0d", rd.copies);
        errors++;
      end
    end
  end

  // MAC model. With line_pace set it takes one beat per 2.048 cycles, the 10 Gb/s line.
  logic ready_roll;
  always @(posedge clk) begin
    if (line_pace != 0)
      ready_roll <= (cycle + 2) * 1000 / pace_milli != (cycle + 1) * 1000 / pace_milli;
    else ready_roll <= $urandom_range(1, 100) <= ready_pct;
  end
  logic mac_hold = 0;
  assign m_tready = ready_roll && !mac_hold;

  byte rx_bytes[$];
  int beats_in_frame = 0;
  int frames_done = 0;
  int ts_expected = 0;
  int ts_seen = 0;
  longint start_cycles[$];
  bit in_frame = 0;
  bit valid_seen_in_frame = 0;

  always @(posedge clk) begin
    if (rst_n && in_frame && !m_tvalid) begin
      $error("tvalid fell inside a frame");
      errors++;
    end
    if (m_tvalid && !init_done) begin
      $error("tvalid before init_done");
      errors++;
    end
    if (m_tvalid && m_tready) begin
      frame_c f;
      if (expect_q.size() == 0) begin
        $error("beat with no frame expected");
        errors++;
      end else begin
        f = expect_q[0];
        if (beats_in_frame == 0) begin
          f.start_units  = now_units;
          f.start_cycle  = cycle;
          f.start_ptp_ns = longint'(tb_ptp_now >> 16);
          start_cycles.push_back(cycle);
          if (now_units < f.elig) begin
            $error("frame %0d started %0d units before E", f.id, f.elig - now_units);
            errors++;
          end
          checks++;
        end
        if (m_tid != PORT_W'(f.in_port) || (m_tuser && !f.cut)) begin
          $error("tid %0d tuser %0d on frame %0d", m_tid, m_tuser, f.id);
          errors++;
        end
        if (!m_tlast && m_tkeep != 8'hff) begin
          $error("partial keep inside frame");
          errors++;
        end
        if (!m_tuser) for (int b = 0; b < 8; b++) if (m_tkeep[b]) rx_bytes.push_back(m_tdata[b*8+:8]);
        beats_in_frame++;
        in_frame = !m_tlast;
        if (m_tlast && m_tuser) begin
          // An early end: what was sent must be the start of the frame
          byte exp_bytes[$];
          edited(f, exp_bytes);
          // A frame whose stored bytes end on a cell boundary can have
          // every one of them sent before its errored end
          if (rx_bytes.size() > exp_bytes.size() ||
              (rx_bytes.size() == exp_bytes.size() && f.empty_cells == 0)) begin
            $error("frame %0d ended early after %0d of %0d bytes", f.id, rx_bytes.size(),
                   exp_bytes.size());
            errors++;
          end else begin
            foreach (rx_bytes[i]) begin
              if (exp_bytes[i] !== rx_bytes[i]) begin
                $error("frame %0d byte %0d before its early end: %h expected %h", f.id, i,
                       rx_bytes[i], exp_bytes[i]);
                errors++;
                break;
              end
            end
          end
          checks++;
          f.end_cycle = cycle;
          rx_bytes = {};
          beats_in_frame = 0;
          frames_done++;
          aborted_q.push_back(expect_q.pop_front());
        end else if (m_tlast) begin
          byte exp_bytes[$];
          edited(f, exp_bytes);
          if (exp_bytes.size() != rx_bytes.size()) begin
            $error("frame %0d len %0d vtag %0d untag %0d: got %0d bytes, expected %0d", f.id,
                   f.len, f.vtag, f.untag, rx_bytes.size(), exp_bytes.size());
            errors++;
          end else begin
            foreach (exp_bytes[i]) begin
              if (exp_bytes[i] !== rx_bytes[i]) begin
                $error("frame %0d len %0d vtag %0d untag %0d byte %0d: %h expected %h", f.id,
                       f.len, f.vtag, f.untag, i, rx_bytes[i], exp_bytes[i]);
                errors++;
                break;
              end
            end
          end
          checks++;
          f.end_cycle = cycle;
          if (f.ptp && f.msg < 8) ts_expected++;
          rx_bytes = {};
          beats_in_frame = 0;
          frames_done++;
          finished_q.push_back(expect_q[0]);
          sent_q.push_back(expect_q.pop_front());
        end
      end
    end
  end

  // Drops, release, counter event and timestamp. A drop starts only once
  // the frame before it has left the output, so the dropped frame is the
  // oldest one not yet started.
  int releases = 0;
  int drops_done = 0;
  frame_c dropped_q[$];
  frame_c drained_q[$];
  frame_c finished_q[$];
  frame_c aborted_q[$];
  int cut_counts[4];
  int open_drop_lens[3];
  always @(posedge clk) begin
    if (tx_dropped) begin
      if (expect_q.size() == 0 || beats_in_frame != 0) begin
        $error("drop with no waiting frame");
        errors++;
      end else begin
        expect_q[0].drop_cycle = cycle;
        expect_q[0].drop_units = now_units;
        drained_q.push_back(expect_q.pop_front());
      end
    end
  end
  always @(posedge clk) begin
    if (drop_valid && init_done) begin
      if (drained_q.size() == 0) begin
        $error("drop counted with no drained frame");
        errors++;
      end else begin
        automatic frame_c f = drained_q.pop_front();
        if (f.cut && f.copy_cycle < f.known_cycle) begin
          // The head of an open copy showed MAX_FRAME_LEN + 4, and by the
          // time its drop is counted the end has given the stored and the
          // reported length, so any of the three is taken
          if (int'(drop_len) == CUT_HEAD_LEN) open_drop_lens[0]++;
          else if (int'(drop_len) == f.len + f.unstored_bytes) open_drop_lens[1]++;
          else if (int'(drop_len) == f.len) open_drop_lens[2]++;
          else begin
            $error("drop length %0d for open frame %0d of %0d bytes (%0d stored)", drop_len,
                   f.id, f.len + f.unstored_bytes, f.len);
            errors++;
          end
        end else if (int'(drop_len) != head_len(f)) begin
          $error("drop length %0d for frame %0d of %0d bytes", drop_len, f.id, head_len(f));
          errors++;
        end
        f.outcome = OUTCOME_DROP;
        dropped_q.push_back(f);
        finished_q.push_back(f);
        drops_done++;
      end
    end
    if (cut_evt_valid && init_done) begin
      cut_counts[int'(cut_evt)]++;
      case (cut_evt)
        CUT_EVT_SENT: begin
          if (!evt_valid || sent_q.size() == 0 || !sent_q[sent_q.size()-1].cut) begin
            $error("cut-through sent event without a cut-through frame sent");
            errors++;
          end else if (sent_q[sent_q.size()-1].cut_error) begin
            $error("errored frame %0d sent whole", sent_q[sent_q.size()-1].id);
            errors++;
          end else begin
            sent_q[sent_q.size()-1].outcome = int'(CUT_EVT_SENT);
          end
        end
        CUT_EVT_FLUSH: begin
          if (drained_q.size() == 0 || !drained_q[0].cut_error) begin
            $error("flush event without an errored frame drained");
            errors++;
          end else begin
            drained_q[0].outcome = int'(CUT_EVT_FLUSH);
            finished_q.push_back(drained_q.pop_front());
            drops_done++;
          end
        end
        default: begin
          if (aborted_q.size() == 0) begin
            $error("early end event without a frame ended early");
            errors++;
          end else begin
            automatic frame_c f = aborted_q.pop_front();
            if (cut_evt == CUT_EVT_ERROR && !f.cut_error) begin
              $error("error event for frame %0d, which is not errored", f.id);
              errors++;
            end
            if (cut_evt == CUT_EVT_UNDERRUN && f.pause_cells == 0 && underrun_free &&
                !(f.empty_cells > 0 && f.end_delay > 0 && f.stored_read_cycle >= 0 &&
                  f.stored_read_cycle < f.end_cycle)) begin
              $error("underrun of frame %0d, whose writer kept its pace", f.id);
              errors++;
            end
            f.outcome = int'(cut_evt);
            finished_q.push_back(f);
          end
        end
      endcase
      checks++;
    end
    if (evt_valid && init_done && sent_q.size() > 0 && sent_q[sent_q.size()-1].cut && !cut_evt_valid) begin
      $error("cut-through frame %0d sent without its event", sent_q[sent_q.size()-1].id);
      errors++;
    end
    if (release_valid && init_done) begin
      if (finished_q.size() == 0) begin
        $error("release with no finished frame");
        errors++;
      end else begin
        automatic frame_c f = finished_q.pop_front();
        if (release_rec.tclass != CLASS_W'(f.cls) || release_rec.cell_cnt != CELL_CNT_W'(f.cells)) begin
          $error("release class %0d cells %0d for frame %0d", release_rec.tclass,
                 release_rec.cell_cnt, f.id);
          errors++;
        end
      end
      releases++;
    end
    if (evt_valid && init_done) begin
      automatic frame_c f = sent_q[sent_q.size()-1];
      automatic int exp_len = sent_len(f);
      if (int'(evt_len) != exp_len) begin
        $error("event length %0d expected %0d", evt_len, exp_len);
        errors++;
      end
    end
    if (ts_valid && init_done) begin
      automatic frame_c f = sent_q[sent_q.size()-1];
      ts_seen++;
      if (!f.ptp || ts.msg_type != 4'(f.msg) || ts.seq_id != 16'(f.seq)) begin
        $error("timestamp event msg %0d seq %0d for frame %0d", ts.msg_type, ts.seq_id, f.id);
        errors++;
      end
    end
  end

  // Writers of cut-through frames. Each source shows the frame it writes on
  // its frontier, with the cells whose write was granted by the cycle before,
  // and the end with the last cell. A writer that moves on shows a frame of
  // its own next. gg_qm's end broadcast follows at the frame's known cycle.
  frame_c writer_q[int];
  bit writer_moved[int];
  frame_c end_q[$];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_SRC_TB; p++) begin
      frontier[p] <= '0;
      if (writer_q.exists(p)) begin
        automatic frame_c f = writer_q[p];
        automatic int shown = 0;
        foreach (f.wr_cycle[k]) if (f.wr_cycle[k] <= cycle) shown++;
        if (writer_moved[p] && cycle > f.wr_cycle[f.wr_cycle.size()-1] + 2) begin
          frontier[p].active <= 1'b1;
          frontier[p].head_cell <= CELL_W'(f.head_cell ^ 1);
        end else begin
          frontier[p].active <= 1'b1;
          frontier[p].head_cell <= CELL_W'(f.head_cell);
          frontier[p].cells <= CELL_CNT_W'(shown);
          if (shown == f.cells) begin
            frontier[p].ended <= 1'b1;
            frontier[p].len <= LEN_W'(f.len);
            frontier[p].error <= f.cut_error;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    cut_end_valid <= 1'b0;
    if (end_q.size() > 0 && end_q[0].known_cycle <= cycle) begin
      automatic frame_c f = end_q.pop_front();
      cut_end_valid <= 1'b1;
      cut_end.head_cell <= CELL_W'(f.head_cell);
      cut_end.tail_cell <= '0;
      cut_end.cell_cnt <= CELL_CNT_W'(f.cells);
      cut_end.len <= LEN_W'(f.len + f.unstored_bytes);
      cut_end.error <= f.cut_error;
    end
  end

  // A cut-through frame written at 10 Gb/s from start_cycle, with a pause
  // before cell pause_cells when that is set
  function automatic void enqueue_cut(frame_c f, longint start_cycle, int pause, int port);
    longint last = start_cycle;
    f.cut = 1;
    f.in_port = port;
    enqueue(f);
    for (int k = 0; k < f.cells; k++) begin
      int end_byte = ((k + 1) * 128 < f.len) ? (k + 1) * 128 : f.len;
      longint wr = start_cycle + (longint'((end_byte + 7) / 8) * 2048 + 999) / 1000 +
          longint'($urandom_range(0, 2));
      if (f.pause_cells != 0 && k >= f.pause_cells) wr += pause;
      if (k >= f.cells - f.empty_cells) wr = last + 1 + longint'(f.end_delay);
      if (wr <= last) wr = last + 1;
      f.wr_cycle.push_back(wr);
      last = wr;
    end
    for (int k = 0; k < f.cells; k++) begin
      int idx = f.head_cell;
      for (int j = 0; j < k; j++) idx = cell_link[idx];
      cell_frame[idx] = f;
      cell_pos[idx] = k;
    end
    f.avail_cycle = f.wr_cycle[0] + 12;
    f.known_cycle = last + 25 + longint'($urandom_range(0, 10));
    end_q.push_back(f);
  endfunction

  // Cut-through frames from every source at 10 Gb/s, to this port at
  // 10 Gb/s, or at 1 Gb/s with quarter set. Errored frames, and with
  // pause set writers that pause beyond the start rule's margin, end copies
  // early or flush them. The start rule and the latency target are checked
  // for copies that start before their frame's end is written.
  task automatic test_cut(bit quarter, bit pause);
    int n = 80;
    int need = quarter ? 1 : 2;
    real tpb_ns = quarter ? 8.0 : 0.8;
    real wait_ns;
    longint wait_cycles;
    longint start = cycle + 50;
    int ruled = 0;
    int first_latency = -1;
    set_port(quarter ? 1000 : 10000);
    for (int e = 0; e < MAX_PORTS; e++) cut_cfg.rate_quarter[PORT][e] = quarter;
    line_pace = 1;
    pace_milli = quarter ? 20480 : 2048;
    wait_ns = real'(2 * CUT_BOUND + 9) * 3.125 - real'(quarter ? 96 : 128) * tpb_ns;
    if (wait_ns < 0.0) wait_ns = 0.0;
    wait_cycles = longint'($floor(wait_ns / 3.125));
    for (int i = 0; i < n; i++) begin
      frame_c f;
      int len = (i == 0) ? 1518 : ((i % 7 == 3) ? $urandom_range(129, 300) : $urandom_range(129, 1518));
      f = make_frame(0, len, $urandom_range(0, 1), $urandom_range(0, 1), 0);
      f.cut_error = i % 6 == 5;
      if (pause && i % 5 == 2 && len > 4 * 128) f.pause_cells = 3;
      writer_moved[i % 12] = i % 3 == 1;
      enqueue_cut(f, start, 600, i % 12);
      writer_q[i % 12] = f;
      // The next writer starts once this frame is on the wire, or a little
      // later, so the port mostly keeps up at equal rates
      start = f.wr_cycle[f.wr_cycle.size()-1] + longint'($urandom_range(20, 160)) +
          (quarter ? longint'(len) * 8 / 3 : 0);
      while (cycle + 200 < start) @(negedge clk);
    end
    wait_done(n, 400000);
    repeat (4) @(negedge clk);
    foreach (sent_q[i]) begin
      automatic frame_c f = sent_q[i];
      if (f.cut && f.start_cycle < f.wr_cycle[f.cells-1]) begin
        ruled++;
        if (f.start_cycle < f.wr_cycle[need-1] + wait_cycles) begin
          $error("frame %0d started at cycle %0d, cell %0d written at %0d, wait %0d cycles", f.id,
                 f.start_cycle, need - 1, f.wr_cycle[need-1], wait_cycles);
          errors++;
        end
      end
    end
    if (sent_q.size() > 0 && sent_q[0].cut && !sent_q[0].cut_error)
      first_latency = int'(sent_q[0].start_cycle - sent_q[0].wr_cycle[need-1]);
    $display("cut: %0d sent (%0d started before their end), %0d ended early, %0d underruns, %0d flushed, first beat %0d cycles after cell %0d, wait %0d cycles",
             cut_counts[CUT_EVT_SENT], ruled, cut_counts[CUT_EVT_ERROR] + cut_counts[CUT_EVT_UNDERRUN],
             cut_counts[CUT_EVT_UNDERRUN], cut_counts[CUT_EVT_FLUSH], first_latency, need - 1, wait_cycles);
    if (first_latency < 0 || first_latency > 48) begin
      $error("first beat of the first frame %0d cycles after its cell %0d (target 48)", first_latency,
             need - 1);
      errors++;
    end
    if (cut_counts[CUT_EVT_SENT] + cut_counts[CUT_EVT_ERROR] + cut_counts[CUT_EVT_UNDERRUN] +
        cut_counts[CUT_EVT_FLUSH] != n) begin
      $error("%0d outcome events for %0d cut-through copies", cut_counts[0] + cut_counts[1] +
             cut_counts[2] + cut_counts[3], n);
      errors++;
    end
    if (ruled == 0 || (pause && cut_counts[CUT_EVT_UNDERRUN] == 0) ||
        cut_counts[CUT_EVT_ERROR] + cut_counts[CUT_EVT_FLUSH] == 0) begin
      $error("a case of the test did not occur");
      errors++;
    end
    checks++;
  endtask

  // Errored cut-through frames whose last cell holds no byte, between good
  // frames. The copy of a long one starts before its end and ends early, a
  // short one ends before its start rule is met, and a delayed one is handed
  // over complete, both of which are flushed. Some report more bytes than
  // were stored, as an oversize frame does. Every cell must be read once and
  // the good frames behind must arrive intact.
  //
  // The end of most long ones and of the delayed ones comes up to 400 cycles
  // after the last full cell, so a started copy can run out of beats first.
  // It then underruns and must still end and release its cells once the end
  // arrives. Such a late end is counted when it comes after the MAC took the
  // underrun beat and at least 64 cycles after the read of the last full
  // cell, by which time every stored beat has left the word FIFO.
  task automatic test_cut_empty();
    int n = 72;
    int started = 0;
    int underruns = 0;
    int late_ends = 0;
    int open_flushed = 0;
    int complete_flushed = 0;
    longint start = cycle + 50;
    frame_c frames[$];
    set_port(10000);
    for (int e = 0; e < MAX_PORTS; e++) cut_cfg.rate_quarter[PORT][e] = 1'b0;
    line_pace = 1;
    pace_milli = 2048;
    for (int i = 0; i < n; i++) begin
      frame_c f;
      int kind = i % 6;
      int len;
      case (kind)
        0: len = 128 * $urandom_range(6, 11);
        2: len = 128 * $urandom_range(1, 2);
        4: len = 128 * $urandom_range(1, 11);
        default: len = $urandom_range(129, 1518);
      endcase
      f = make_frame(0, len, $urandom_range(0, 1), $urandom_range(0, 1), 0);
      if (kind == 3) begin
        enqueue(f);
      end else begin
        if (kind % 2 == 0) begin
          f.cut_error = 1;
          f.empty_cells = 1;
          if (i % 4 == 0) f.unstored_bytes = $urandom_range(1, 200);
          if (kind == 2 || i % 18 == 0) f.end_delay = $urandom_range(0, 2);
          else f.end_delay = $urandom_range(0, 400);
        end
        writer_moved[i % 12] = $urandom_range(0, 1);
        enqueue_cut(f, start, 0, i % 12);
        writer_q[i % 12] = f;
        if (kind == 4) f.avail_cycle = f.known_cycle + 8;
        start = f.wr_cycle[f.wr_cycle.size()-1] + longint'($urandom_range(100, 200));
      end
      frames.push_back(f);
      while (cycle + 200 < start) @(negedge clk);
    end
    wait_done(n, 400000);
    repeat (4) @(negedge clk);
    foreach (frames[i]) begin
      automatic frame_c f = frames[i];
      if (f.cut && f.cells_read != f.cells) begin
        $error("frame %0d: %0d of %0d cells read", f.id, f.cells_read, f.cells);
        errors++;
      end
      if (f.cut_error) begin
        if (f.outcome == int'(CUT_EVT_ERROR)) started++;
        else if (f.outcome == int'(CUT_EVT_UNDERRUN)) begin
          underruns++;
          if (f.end_cycle <= f.wr_cycle[f.cells-1] &&
              f.stored_read_cycle + 64 <= f.wr_cycle[f.cells-1])
            late_ends++;
        end else if (f.outcome != int'(CUT_EVT_FLUSH)) begin
          $error("errored frame %0d with outcome %0d", f.id, f.outcome);
          errors++;
        end else if (f.copy_cycle < f.known_cycle) open_flushed++;
        else complete_flushed++;
      end else if (f.cut && f.outcome != int'(CUT_EVT_SENT)) begin
        $error("good frame %0d with outcome %0d", f.id, f.outcome);
        errors++;
      end
    end
    $display("cut_empty: %0d ended early, %0d underruns (%0d ended late), %0d flushed open, %0d flushed complete, %0d sent whole",
             started, underruns, late_ends, open_flushed, complete_flushed,
             frames_done - started - underruns);
    if (started == 0 || late_ends == 0 || open_flushed == 0 || complete_flushed == 0) begin
      $error("a case of the test did not occur");
      errors++;
    end
    checks++;
  endtask

  // Every frame so far released and the port idle, within limit cycles
  task automatic wait_idle(int frames, int limit, output bit idle);
    int waited = 0;
    while ((releases < frames || tx_busy || !tx_ready) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    idle = waited < limit;
    if (!idle) begin
      $error("port not idle after %0d cycles, %0d of %0d frames released", limit, releases,
             frames);
      errors++;
    end
  endtask

  // Open cut-through copies that the selector drops, for a pending head above
  // the maximum SDU of class 1, or at a latest start that passes while they
  // wait for the start rule (class 2, whose gate closes for 1 us of every
  // 4 us). Most belong to errored frames whose last cell holds no byte and
  // whose end comes 150 to 400 cycles after the last full cell, so the drain
  // has taken every stored beat long before it. Each must end once the end
  // arrives, count as one gate drop, read and release every cell, and let
  // the class 0 frames queued behind it go on intact.
  //
  // The port is idle when a dropped frame's writer starts, so its head is
  // committed pending. A class 2 head appears 30 to 40 cycles before the
  // latest start of a pending head, and its writer pauses 10 to 60 cycles
  // before the second cell, so the start rule is met too late. A case is
  // counted when the end comes at least 80 cycles after the drop and the read
  // of the last full cell, by which time the word FIFO holds nothing of the
  // frame.
  task automatic test_cut_empty_drop();
    int n = 72;
    int made = 0;
    int gates[2] = '{8'hff, 8'hfb};
    longint intervals[2] = '{3000, 1000};
    longint list_ns = 4000;
    longint base_ns;
    longint start = cycle;
    bit idle;
    int late_sdu = 0;
    int late_latest = 0;
    int dropped = 0;
    int behind = 0;
    int flushed = 0;
    int ended_early = 0;
    frame_c frames[$];
    set_port(10000);
    for (int e = 0; e < MAX_PORTS; e++) cut_cfg.rate_quarter[PORT][e] = 1'b0;
    line_pace = 1;
    pace_milli = 2048;
    write_cmd(TBL_TAS_MAXSDU, PORT * 8 + 1, CMD_DATA_W'(1517));
    base_ns = ptp_ns_now() + 2000;
    set_list(gates, intervals, list_ns, base_ns);
    while (ptp_ns_now() < base_ns + 100) @(negedge clk);

    for (int i = 0; i < n; i++) begin
      frame_c f;
      int kind = i % 6;
      int len;
      case (kind)
        0, 2: len = 128 * $urandom_range(2, 11);
        3: len = 128 * $urandom_range(1, 11);
        4: len = (i % 12 == 4) ? $urandom_range(129, 1408) : 128 * $urandom_range(2, 11);
        default: len = $urandom_range(129, 1518);
      endcase
      f = make_frame((kind == 0 || kind == 4) ? 1 : ((kind == 2) ? 2 : 0), len,
                     $urandom_range(0, 1), $urandom_range(0, 1), 0);
      if (kind != 1 && kind != 5 && i % 12 != 4) begin
        f.cut_error = 1;
        f.empty_cells = 1;
        if (i % 4 == 0) f.unstored_bytes = $urandom_range(1, 200);
        if (kind == 0 || kind == 2) f.end_delay = $urandom_range(150, 400);
        else if (kind == 3) f.end_delay = $urandom_range(0, 400);
        else f.end_delay = $urandom_range(0, 2);
      end

      // Frames to be dropped start on an idle port
      if (kind % 2 == 0) begin
        wait_idle(made, 20000, idle);
        if (!idle) break;
        start = cycle + longint'($urandom_range(5, 60));
      end
      writer_moved[i % 12] = $urandom_range(0, 1);
      if (i % 12 == 5) begin
        while (cycle < start) @(negedge clk);
        enqueue(f);
        f.avail_cycle = cycle;
      end else if (kind == 2) begin
        // Head shown 30 to 40 cycles before the latest start of a pending
        // head in the next list cycle
        longint now_ns = ptp_ns_now();
        longint close_ns = base_ns + ((now_ns - base_ns) / list_ns + 1) * list_ns + intervals[0];
        longint latest_ns = close_ns - longint'(CUT_HEAD_LEN + 24) * 8000 / rate_mbps - 50;
        longint shown_ns = latest_ns - longint'($urandom_range(30, 40)) * 3125 / 1000;
        longint shown = cycle + (shown_ns - now_ns) * 1000 / 3125;
        f.pause_cells = 1;
        enqueue_cut(f, shown - 46, $urandom_range(10, 60), i % 12);
        f.avail_cycle = shown;
        writer_q[i % 12] = f;
      end else begin
        enqueue_cut(f, start, 0, i % 12);
        writer_q[i % 12] = f;
      end
      frames.push_back(f);
      made++;

      // The next frame's writer starts while this one's end is still to come
      if (f.cut) start = f.wr_cycle[f.cells-f.empty_cells-1] + longint'($urandom_range(30, 300));
      while (cycle + 200 < start) @(negedge clk);
    end
    wait_done(made, 400000);
    repeat (4) @(negedge clk);

    // Outcome of every frame
    foreach (frames[i]) begin
      automatic frame_c f = frames[i];
      automatic bit opened = f.cut && f.copy_cycle < f.known_cycle;
      if (f.cut && f.cells_read != f.cells) begin
        $error("frame %0d: %0d of %0d cells read", f.id, f.cells_read, f.cells);
        errors++;
      end
      if (f.cls == 1 && !(opened && f.drop_flagged && f.outcome == OUTCOME_DROP)) begin
        $error("class 1 frame %0d: open %0d, drop flag %0d, outcome %0d", f.id, opened,
               f.drop_flagged, f.outcome);
        errors++;
      end
      if (f.cls == 2) begin
        if (f.drop_flagged) begin
          $error("class 2 frame %0d dropped by the selector", f.id);
          errors++;
        end else if (f.outcome == OUTCOME_DROP) begin
          if (!opened || !f.latest_bounded) begin
            $error("class 2 frame %0d dropped, open %0d, bounded %0d", f.id, opened,
                   f.latest_bounded);
            errors++;
          end else if (f.latest_units - f.drop_units >= 4 * 65536 + INCR) begin
            $error("class 2 frame %0d dropped %0d ns before its latest start", f.id,
                   (f.latest_units - f.drop_units) / 65536);
            errors++;
          end
        end else if (f.outcome == int'(CUT_EVT_FLUSH)) begin
          flushed++;
        end else if (f.outcome == int'(CUT_EVT_ERROR) || f.outcome == int'(CUT_EVT_UNDERRUN)) begin
          ended_early++;
        end else begin
          $error("class 2 frame %0d with outcome %0d", f.id, f.outcome);
          errors++;
        end
      end
      if (f.cls == 0) begin
        if (f.cut_error) begin
          if (f.outcome == int'(CUT_EVT_FLUSH)) flushed++;
          else if (f.outcome == int'(CUT_EVT_ERROR) || f.outcome == int'(CUT_EVT_UNDERRUN))
            ended_early++;
          else begin
            $error("errored frame %0d with outcome %0d", f.id, f.outcome);
            errors++;
          end
        end else if (f.cut ? f.outcome != int'(CUT_EVT_SENT) : !(f inside {sent_q})) begin
          $error("good frame %0d with outcome %0d", f.id, f.outcome);
          errors++;
        end
      end

      // A dropped open copy, and what was committed behind it
      if (opened && f.outcome == OUTCOME_DROP) begin
        automatic bit queued_behind = 0;
        dropped++;
        if (f.empty_cells > 0 && f.stored_read_cycle >= 0 &&
            ((f.stored_read_cycle > f.drop_cycle) ? f.stored_read_cycle : f.drop_cycle) + 80 <=
            f.wr_cycle[f.cells-1]) begin
          if (f.drop_flagged) late_sdu++;
          else late_latest++;
        end
        foreach (frames[j]) begin
          automatic frame_c g = frames[j];
          if (g.copy_cycle <= f.copy_cycle || g.start_cycle == 0) continue;
          if (g.start_cycle <= f.last_read_cycle) begin
            $error("frame %0d started at cycle %0d, before the last cell of dropped frame %0d was read at %0d",
                   g.id, g.start_cycle, f.id, f.last_read_cycle);
            errors++;
          end
          if (!g.cut_error && g.avail_cycle < f.wr_cycle[f.cells-1] && g inside {sent_q})
            queued_behind = 1;
        end
        if (queued_behind) behind++;
      end
    end
    $display("cut_empty_drop: %0d open copies dropped, %0d above the maximum SDU and %0d at their latest start with the end after the drain, %0d with a good frame behind; %0d flushed, %0d ended early; drop lengths: %0d head, %0d frame, %0d stored",
             dropped, late_sdu, late_latest, behind, flushed, ended_early, open_drop_lens[0],
             open_drop_lens[1], open_drop_lens[2]);
    if (made != n || late_sdu < 3 || late_latest < 3 || behind < 3) begin
      $error("a case of the test did not occur");
      errors++;
    end
    checks++;
  endtask

  // Commands
  task automatic write_cmd(gg_table_e table_id, int index, logic [CMD_DATA_W-1:0] data);
    @(negedge clk);
    csr_dcmd_valid = 1'b1;
    csr_dcmd = '{op: CMD_WRITE, table_id: table_id, index: CMD_INDEX_W'(index), data: data};
    @(negedge clk);
    csr_dcmd_valid = 1'b0;
  endtask

  task automatic read_cmd(gg_table_e table_id, int index, output logic [CMD_DATA_W-1:0] data);
    int waited = 0;
    @(negedge clk);
    csr_dcmd_valid = 1'b1;
    csr_dcmd = '{op: CMD_READ, table_id: table_id, index: CMD_INDEX_W'(index), data: '0};
    @(negedge clk);
    csr_dcmd_valid = 1'b0;
    while (!txsel_csr_rsp.valid && waited < 8) begin
      @(negedge clk);
      waited++;
    end
    if (!txsel_csr_rsp.valid) begin
      $error("no read response");
      errors++;
    end
    data = txsel_csr_rsp.data;
  endtask

  task automatic set_port(int rate);
    gg_port_out_t e = '0;
    rate_mbps = rate;
    for (int p = 0; p < 8; p++) begin
      pcp_remap[p] = 3'($urandom);
      e.pcp_remap[p*3+:3] = pcp_remap[p];
    end
    e.rate_mbps = 16'(rate);
    e.tx_enable = 1'b1;
    write_cmd(TBL_PORT_OUT, PORT, CMD_DATA_W'(e));
    repeat (40) @(negedge clk);
  endtask

  // Frames sent or dropped
  task automatic wait_done(int frames, int limit);
    int waited = 0;
    while (frames_done + drops_done < frames && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (frames_done + drops_done < frames) begin
      $error("watchdog: %0d sent and %0d dropped of %0d frames", frames_done, drops_done, frames);
      errors++;
    end
  endtask

  // Tests
  task automatic test_line();
    int n = 200;
    longint first, last;
    real per_frame;
    set_port(10000);
    for (int i = 0; i < n; i++) enqueue(make_frame(0, 64, 0, 1, 0));
    wait_done(n, 20000);
    first = start_cycles[10];
    last = start_cycles[n-1];
    per_frame = real'(last - first) / real'(n - 11);
    $display("line: %0.2f cycles per 64-byte frame (10 Gb/s needs 21.5)", per_frame);
    if (per_frame > 21.0) begin
      $error("below line rate");
      errors++;
    end
    checks++;
  endtask

  // Continuing reads wait the buffer's urgent bound after they turn urgent (every one, or
  // every n-th with urgent_every=n), and the MAC takes beats at the line rate or at one per
  // cycle. No frame may have a gap.
  task automatic test_urgent(int n);
    urgent_only = 1;
    void'($value$plusargs("urgent_wait=%d", urgent_wait));
    void'($value$plusargs("urgent_every=%d", urgent_every));
    void'($value$plusargs("urgent_period=%d", urgent_period));
    line_pace = !$test$plusargs("full_rate");
    set_port(10000);
    for (int i = 0; i < n; i++) begin
      frame_c f;
      f = make_frame(i % 8, (i % 5 == 0) ? $urandom_range(64, 300) : $urandom_range(1000, 1518),
                     i[0], i[1], 0);
      enqueue(f);
    end
    wait_done(n, 200000);
    $display("urgent: %0d frames, continuing reads granted %0d cycles after they turned urgent (every %0d), %s",
             n, urgent_wait, urgent_every, line_pace ? "MAC at 10 Gb/s" : "MAC at one beat per cycle");
    checks++;
  endtask

  task automatic test_random(int n);
    set_port(10000);
    for (int i = 0; i < n; i++) begin
      int len;
      bit vtag;
      bit untag;
      frame_c f;
      len = (i < 64) ? 60 + i % 16 : $urandom_range(18, 1600);
      vtag = (i < 64) ? i[4] : $urandom_range(0, 1);
      untag = (i < 64) ? i[5] : $urandom_range(0, 1);
      f = make_frame(0, len, vtag, untag, 0);
      if (len > 70 && $urandom_range(0, 3) == 0) make_ptp(f);
      enqueue(f);
    end
    wait_done(n, 400000);
    // The timestamp event of the last frame comes one cycle after its last beat
    repeat (2) @(negedge clk);
    if (ts_seen != ts_expected) begin
      $error("%0d timestamp events, expected %0d", ts_seen, ts_expected);
      errors++;
    end
    checks++;
  endtask

  // Class 7 that arrives just after a not yet eligible class 5 head goes first
  task automatic test_preselect();
    frame_c x, y;
    set_port(1000);
    repeat (20) @(negedge clk);
    x = make_frame(5, 1518, 0, 1, now_units + 32 * INCR);
    enqueue(x);
    repeat (1) @(negedge clk);
    y = make_frame(7, 64, 0, 1, now_units);
    y.avail_cycle = cycle + 1;
    enqueue(y);
    wait_done(2, 20000);
    if (sent_q.size() != 2 || sent_q[0] != y) begin
      $error("class 7 frame did not go first");
      errors++;
    end else if (y.start_cycle - y.avail_cycle > 16) begin
      $error("class 7 frame waited %0d cycles", y.start_cycle - y.avail_cycle);
      errors++;
    end
    checks++;
    $display("preselect: class 7 start %0d cycles after its head, class 5 start %0d after E",
             y.start_cycle - y.avail_cycle, (x.start_units - x.elig) / INCR);
  endtask

  // A class 5 head with an earlier E replaces a not yet eligible one as the
  // class head, as the shaped queues' minimum tree would do
  task automatic test_preselect_ats();
    frame_c x, y;
    set_port(1000);
    repeat (20) @(negedge clk);
    x = make_frame(5, 1518, 0, 1, now_units + 32 * INCR);
    enqueue(x);
    repeat (1) @(negedge clk);
    y = make_frame(5, 64, 0, 1, now_units);
    enqueue(y);
    void'(queue_q[5].pop_back());
    queue_q[5].push_front(y);
    wait_done(2, 20000);
    if (sent_q.size() != 2 || sent_q[0] != y) begin
      $error("earlier class 5 head did not go first");
      errors++;
    end
    checks++;
    $display("preselect_ats: earlier head starts %0d cycles after its E",
             (y.start_units - y.elig) / INCR);
  endtask

  // Idle port, preselected head starts close to E
  task automatic test_elig();
    set_port(10000);
    for (int i = 0; i < 20; i++) begin
      frame_c f;
      repeat (200) @(negedge clk);
      f = make_frame(6, 200, 1, 0, now_units + 40 * INCR);
      enqueue(f);
      wait_done(i + 1, 2000);
      if (f.start_units - f.elig > 3 * INCR) begin
        $error("start %0d cycles after E", (f.start_units - f.elig) / INCR);
        errors++;
      end
      checks++;
    end
  endtask

  // Credit-based shaper: class 2 at a quarter of 1 Gb/s, always backlogged
  task automatic test_cbs();
    logic [CMD_DATA_W-1:0] entry, back;
    longint idle_slope, send_slope;
    real credit, last_t;
    int n = 40;
    set_port(1000);
    idle_slope = longint'(250.0e6 * 3.125e-9 * 65536.0);
    send_slope = -longint'(750.0e6 * 3.125e-9 * 65536.0);
    entry = '0;
    entry[31:0] = 32'(idle_slope);
    entry[63:32] = 32'(send_slope);
    entry[95:64] = 32'(20000);
    entry[127:96] = -32'sd20000;
    entry[128] = 1'b1;
    write_cmd(TBL_CBS, PORT * 8 + 2, entry);
    read_cmd(TBL_CBS, PORT * 8 + 2, back);
    if (back != entry) begin
      $error("CBS read-back %h", back);
      errors++;
    end
    checks++;
    for (int i = 0; i < n; i++) enqueue(make_frame(2, 300, 0, 1, 0));
    wait_done(n, 200000);
    // Reference credit in bits from the estimated transmission intervals
    credit = 0;
    for (int i = 0; i < n; i++) begin
      real t0;
      real dur;
      t0  = real'(sent_q[i].start_units) / 65536.0;
      // ns at 1 Gb/s, whole cycles as the shaper counts them
      dur = $ceil(real'(300 + 24) * 8.0 / 3.125) * 3.125;
      if (i > 0) begin
        credit += (t0 - last_t) * 0.25;
        if (credit < -0.25 * 3.125 * 24 - 2.0) begin
          $error("frame %0d started with credit %0.1f bits", i, credit);
          errors++;
        end
        if (credit > 0.25 * 3.125 * 60) begin
          $error("frame %0d held back with credit %0.1f bits", i, credit);
          errors++;
        end
        checks++;
      end
      credit -= dur * 0.75;
      last_t = t0 + dur;
    end
    begin
      real span;
      span = real'(sent_q[n-1].start_units - sent_q[0].start_units) / 65536.0;
      $display("cbs: %0.1f Mb/s over %0d frames (idle slope 250)", (n - 1) * 324 * 8 / span * 1000,
               n);
    end
  endtask

  // Time-aware gate: class 3 open 3 us of every 6 us, frames must fit their window
  task automatic test_tas(bit stall);
    logic [CMD_DATA_W-1:0] entry, back;
    longint base_ns;
    int n = 30;
    set_port(10000);
    entry = '0;
    entry[7:0] = 8'b0000_1000;
    entry[39:8] = 32'd3000;
    write_cmd(TBL_TAS_GCL, PORT * 64 + 0, entry);
    entry[7:0] = 8'b0000_0001;
    write_cmd(TBL_TAS_GCL, PORT * 64 + 1, entry);
    read_cmd(TBL_TAS_GCL, PORT * 64 + 1, back);
    if (back[39:0] != entry[39:0]) begin
      $error("GCL read-back %h", back[39:0]);
      errors++;
    end
    base_ns = (tb_ptp_now >> 16) + 2000;
    entry = '0;
    entry[63:0] = 64'(base_ns);
    entry[95:64] = 32'd6000;
    entry[102:96] = 7'd2;
    entry[110:103] = 8'hf7;
    entry[111] = 1'b1;
    entry[112] = 1'b1;
    write_cmd(TBL_TAS, PORT, entry);
    for (int i = 0; i < n; i++) begin
      enqueue(make_frame(3, $urandom_range(64, 1500), 0, 1, 0));
      if (stall && i % 3 == 0) enqueue(make_frame(0, 1500, 0, 1, 0));
    end
    if (stall) ready_pct = 48;
    fork
      begin
        while (stall && frames_done < n) begin
          @(negedge clk);
          if (mac_hold) mac_hold = $urandom_range(0, 300) != 0;
          else if (m_tvalid && m_tlast && expect_q.size() > 0 && expect_q[0].cls == 0 && !m_tready)
            mac_hold = 1'b0;
          else if (m_tvalid && m_tlast && expect_q.size() > 0 && expect_q[0].cls == 0)
            mac_hold = $urandom_range(0, 1) == 1;
        end
        mac_hold = 0;
      end
      wait_done(stall ? n + n / 3 : n, 400000);
    join
    $display("tas: %0d sent, %0d dropped at their latest start", frames_done, drops_done);
    if (stall && drops_done == 0) begin
      $error("no window was missed, the stall case was not reached");
      errors++;
    end
    foreach (sent_q[i]) begin
      automatic frame_c f = sent_q[i];
      if (f.cls == 3) begin
        longint ptp_ns, pos, end_pos;
        ptp_ns = (f.start_units / 65536) + 1000;  // gPTP starts 1000 ns ahead
        pos = (ptp_ns - base_ns) % 6000;
        end_pos = pos + (f.len + 24) * 8 / 10;
        if (ptp_ns < base_ns || pos >= 3000 || end_pos > 3000) begin
          $error("class 3 frame len %0d starts at %0d ns of the cycle, ends at %0d", f.len, pos,
                 end_pos);
          errors++;
        end
        checks++;
      end
      // Before the list runs class 0 is open by the disabled gates
      if (f.cls == 0 && (f.start_units / 65536) + 1000 >= base_ns) begin
        longint ptp_ns, pos, end_pos;
        ptp_ns = (f.start_units / 65536) + 1000;
        pos = (ptp_ns - base_ns) % 6000;
        end_pos = pos + (f.len + 24) * 8 / 10;
        if (pos < 3000 || end_pos > 6000) begin
          $error("class 0 frame len %0d starts at %0d ns of the cycle, ends at %0d", f.len, pos,
                 end_pos);
          errors++;
        end
        checks++;
      end
    end
  endtask

  // A class 3 frame that just fits behind a class 0 frame, which the MAC then
  // holds 100 cycles past its estimated end: the class 3 frame misses its
  // latest start and is dropped, and a later class 0 frame still goes
  task automatic test_tas_late();
    logic [CMD_DATA_W-1:0] entry;
    longint base_ns, a_end, hold_until, b_len, a_end_pos;
    frame_c a, b, c;
    set_port(10000);
    entry = '0;
    entry[7:0] = 8'b0000_1001;
    entry[39:8] = 32'd3000;
    write_cmd(TBL_TAS_GCL, PORT * 64 + 0, entry);
    entry[7:0] = 8'b0000_0001;
    write_cmd(TBL_TAS_GCL, PORT * 64 + 1, entry);
    base_ns = (tb_ptp_now >> 16) + 2000;
    entry = '0;
    entry[63:0] = 64'(base_ns);
    entry[95:64] = 32'd6000;
    entry[102:96] = 7'd2;
    entry[110:103] = 8'hf7;
    entry[111] = 1'b1;
    entry[112] = 1'b1;
    write_cmd(TBL_TAS, PORT, entry);
    while ((tb_ptp_now >> 16) < base_ns + 6250) @(negedge clk);
    a = make_frame(0, 1600, 0, 1, 0);
    enqueue(a);
    while (!(tx_started)) @(negedge clk);
    @(negedge clk);
    a_end = longint'(tx_busy_end);
    a_end_pos = (a_end / 65536 + 1000 - base_ns) % 6000;
    b_len = (3000 - 60 - a_end_pos) * 10 / 8 - 24;
    if (b_len > 1500) b_len = 1500;
    b = make_frame(3, int'(b_len), 0, 1, 0);
    enqueue(b);
    hold_until = a_end + 100 * INCR;
    while (!(m_tvalid && m_tlast)) @(negedge clk);
    mac_hold = 1;
    while (now_units < hold_until) @(negedge clk);
    mac_hold = 0;
    wait_done(2, 20000);
    c = make_frame(0, 200, 0, 1, 0);
    enqueue(c);
    wait_done(3, 20000);
    $display("tas_late: class 0 ends at %0d ns of the cycle, class 3 of %0d bytes dropped %0d",
             a_end_pos, b_len, drops_done);
    if (drops_done != 1 || dropped_q.size() != 1 || dropped_q[0] != b) begin
      $error("class 3 frame that missed its latest start was not dropped");
      errors++;
    end
    if (sent_q.size() != 2 || sent_q[1] != c) begin
      $error("port did not go on after the drop");
      errors++;
    end
    checks++;
  endtask

  // Gate list helpers
  task automatic set_list(int gates[], longint intervals[], longint cycle_ns, longint base_ns);
    logic [CMD_DATA_W-1:0] entry;
    foreach (gates[n]) begin
      entry = '0;
      entry[7:0] = 8'(gates[n]);
      entry[39:8] = 32'(intervals[n]);
      write_cmd(TBL_TAS_GCL, PORT * 64 + n, entry);
    end
    entry = '0;
    entry[63:0] = 64'(base_ns);
    entry[95:64] = 32'(cycle_ns);
    entry[102:96] = 7'(gates.size());
    entry[110:103] = 8'hff;
    entry[111] = 1'b1;
    entry[112] = 1'b1;
    write_cmd(TBL_TAS, PORT, entry);
  endtask

  function automatic longint ptp_ns_now();
    return longint'(tb_ptp_now >> 16);
  endfunction

  // Offset of a gPTP time in the list cycle and the gate entry that holds it
  function automatic int entry_at(longint t_ns, longint base_ns, longint intervals[],
                                  output longint entry_end);
    longint cycle_ns = 0, pos, start = 0;
    foreach (intervals[n]) cycle_ns += intervals[n];
    pos = (t_ns - base_ns) % cycle_ns;
    foreach (intervals[n]) begin
      if (pos < start + intervals[n]) begin
        entry_end = t_ns - pos + start + intervals[n];
        return n;
      end
      start += intervals[n];
    end
    entry_end = t_ns;
    return -1;
  endfunction

  // End of the open window of a class that holds gPTP time t, or -1 when the
  // class is closed at t; gates open in every entry give a huge value
  function automatic longint close_at(longint t_ns, int cls, int gates[], longint base_ns,
                                      longint intervals[]);
    longint entry_end;
    int n = entry_at(t_ns, base_ns, intervals, entry_end);
    int steps = 0;
    if (!gates[n][cls]) return -1;
    while (steps < 2 * gates.size()) begin
      n = (n + 1) % gates.size();
      if (!gates[n][cls]) return entry_end;
      entry_end += intervals[n];
      steps++;
    end
    return 64'h7fff_ffff_ffff;
  endfunction

  // Frame time in ns at the port rate, as the guard band counts it
  function automatic longint wire_ns(int len);
    int bytes = (len + 4 < 60) ? 60 : len + 4;
    return longint'((bytes + 24) * 8000 / rate_mbps);
  endfunction

  // Every sent frame of a gated class starts with its gate open and ends
  // before the gate closes, with `slack_ns` for rate differences
  task automatic check_windows(int gates[], longint base_ns, longint intervals[], longint slack_ns);
    foreach (sent_q[i]) begin
      automatic frame_c f = sent_q[i];
      longint close;
      if (f.start_ptp_ns < base_ns) continue;
      close = close_at(f.start_ptp_ns, f.cls, gates, base_ns, intervals);
      if (close < 0) begin
        $error("class %0d frame %0d starts at a closed gate", f.cls, f.id);
        errors++;
      end else if (f.start_ptp_ns + wire_ns(f.len) > close + slack_ns) begin
        $error("class %0d frame %0d of %0d bytes ends %0d ns after its gate closes", f.cls, f.id,
               f.len, f.start_ptp_ns + wire_ns(f.len) - close);
        errors++;
      end
      checks++;
    end
  endtask

  // Class 0 open in all four 8 us entries, class 7 in entries 1 and 3 only.
  // Full-size class 0 frames run across the entry boundaries and carry no
  // latest start, and class 7 frames end within their entries. A fifth entry
  // that closes every gate lies past the cycle end and never runs, so the
  // walk must skip it.
  task automatic test_tas_long_span();
    int gates[4] = '{8'h01, 8'h81, 8'h01, 8'h81};
    longint intervals[4] = '{8000, 8000, 8000, 8000};
    int list_gates[5] = '{8'h01, 8'h81, 8'h01, 8'h81, 8'h00};
    longint list_intervals[5] = '{8000, 8000, 8000, 8000, 5000};
    longint base_ns;
    int n0 = 0, n7 = 0, bounded0 = 0;
    set_port(1000);
    base_ns = ptp_ns_now() + 2000;
    set_list(list_gates, list_intervals, 32000, base_ns);
    while (ptp_ns_now() < base_ns + 100) @(negedge clk);
    for (int i = 0; i < 12; i++) begin
      enqueue(make_frame(0, 1518, 0, 1, 0));
      n0++;
      if (i % 2 == 0) begin
        enqueue(make_frame(7, $urandom_range(64, 600), 0, 1, 0));
        n7++;
      end
    end
    fork
      begin
        while (frames_done + drops_done < n0 + n7) begin
          @(posedge clk);
          if (start_valid && deq.tclass == 0 && start_bounded) bounded0++;
        end
      end
      wait_done(n0 + n7, 200000);
    join
    if (drops_done != 0 || bounded0 != 0) begin
      $error("%0d drops, %0d class 0 frames with a latest start", drops_done, bounded0);
      errors++;
    end
    checks++;
    check_windows(gates, base_ns, intervals, 0);
    $display("tas_long_span: %0d class 0 frames of 1518 bytes and %0d class 7 frames sent", n0, n7);
  endtask

  // Frame time in ns on the wire, from the sent length
  function automatic longint sent_ns(frame_c f);
    int sent = sent_len(f);
    return longint'(((sent < 60) ? 60 : sent) + 24) * 8000 / rate_mbps;
  endfunction

  // A 1 Gb/s port whose MAC takes every beat at once. Class 1 frames queue
  // back to back, so each goes on the wire only when the one before it has
  // left, up to 24 cycles after its first beat. The frames before each close
  // must still end in their window on the wire.
  task automatic test_tas_wire();
    int gates[2] = '{8'h03, 8'h01};
    longint intervals[2] = '{20000, 5000};
    longint base_ns, wire_free = 0, wire_start, wire_end, close;
    int n = 70, late = 0;
    set_port(1000);
    base_ns = ptp_ns_now() + 2000;
    set_list(gates, intervals, 25000, base_ns);
    while (ptp_ns_now() < base_ns + 100) @(negedge clk);
    for (int i = 0; i < n; i++) enqueue(make_frame(1, 95, 0, 1, 0));
    wait_done(n, 400000);

    // wire model of the port, as a MAC with a deep FIFO sends
    foreach (sent_q[i]) begin
      automatic frame_c f = sent_q[i];
      wire_start = (f.start_ptp_ns > wire_free) ? f.start_ptp_ns : wire_free;
      if (wire_free > f.start_ptp_ns) late++;
      wire_end = wire_start + sent_ns(f);
      wire_free = wire_end;
      close = close_at(wire_start, f.cls, gates, base_ns, intervals);
      if (close < 0) begin
        $error("frame %0d goes on the wire at %0d ns with its gate closed", f.id,
               wire_start - base_ns);
        errors++;
      end else if (wire_end > close) begin
        $error("frame %0d of %0d bytes ends %0d ns after its gate closes on the wire", f.id, f.len,
               wire_end - close);
        errors++;
      end
      checks++;
    end
    $display("tas_wire: %0d frames sent, %0d dropped, %0d waited on the wire", frames_done,
             drops_done, late);
    if (late < n / 2) begin
      $error("only %0d frames waited on the wire, the case was not reached", late);
      errors++;
    end
  endtask

  // The MAC holds the last beat of a class 0 frame past the latest start of
  // the class 0 frame behind it. That frame is dropped and counted, and the
  // port goes on with every class.
  task automatic test_tas_late_drop();
    int gates[4] = '{8'h01, 8'h01, 8'h01, 8'h80};
    longint intervals[4] = '{8000, 8000, 8000, 8000};
    longint base_ns, latest_ns;
    frame_c a, b, c, d;
    set_port(1000);
    base_ns = ptp_ns_now() + 2000;
    set_list(gates, intervals, 32000, base_ns);
    while (ptp_ns_now() < base_ns + 32000 + 200) @(negedge clk);
    a = make_frame(0, 1518, 0, 1, 0);
    b = make_frame(0, 1000, 0, 1, 0);
    enqueue(a);
    enqueue(b);
    latest_ns = base_ns + 2 * 32000 - 8000 - wire_ns(b.len);
    while (!(m_tvalid && m_tlast && expect_q.size() > 0 && expect_q[0] == a)) @(negedge clk);
    mac_hold = 1;
    while (ptp_ns_now() < latest_ns + 1000) @(negedge clk);
    c = make_frame(7, 300, 0, 1, 0);
    d = make_frame(0, 1518, 0, 1, 0);
    enqueue(c);
    enqueue(d);
    mac_hold = 0;
    wait_done(4, 100000);
    $display("tas_late_drop: %0d sent, %0d dropped", frames_done, drops_done);
    if (dropped_q.size() != 1 || dropped_q[0] != b) begin
      $error("the class 0 frame that missed its latest start was not dropped");
      errors++;
    end
    if (sent_q.size() != 3 || sent_q[0] != a) begin
      $error("the port did not go on after the drop");
      errors++;
    end
    checks++;
    check_windows(gates, base_ns, intervals, 0);
  endtask

  // Class 3 open for 10 us, then class 7 alone for 20 us. A class 3 frame
  // that misses its latest start must not hold the class 7 frames waiting for
  // their window.
  task automatic test_tas_protected();
    int gates[2] = '{8'h08, 8'h80};
    longint intervals[2] = '{10000, 20000};
    longint base_ns, open_ns, release_cycle;
    frame_c f0, f1;
    frame_c late[$];
    set_port(1000);
    base_ns = ptp_ns_now() + 2000;
    set_list(gates, intervals, 30000, base_ns);
    while (ptp_ns_now() < base_ns + 30000 + 100) @(negedge clk);
    f0 = make_frame(3, 600, 0, 1, 0);
    f1 = make_frame(3, 500, 0, 1, 0);
    enqueue(f0);
    enqueue(f1);
    open_ns = base_ns + 30000 + 10000;
    while (!(m_tvalid && m_tlast && expect_q.size() > 0 && expect_q[0] == f0)) @(negedge clk);
    mac_hold = 1;
    for (int i = 0; i < 4; i++) begin
      late.push_back(make_frame(7, 300, 0, 1, 0));
      enqueue(late[i]);
    end
    while (ptp_ns_now() < open_ns + 200) @(negedge clk);
    mac_hold = 0;
    release_cycle = cycle;
    wait_done(6, 100000);
    $display("tas_protected: class 7 starts %0d cycles after the MAC frees the port",
             late[0].start_cycle - release_cycle);
    if (dropped_q.size() != 1 || dropped_q[0] != f1) begin
      $error("the late class 3 frame was not dropped");
      errors++;
    end
    // The drain of 500 bytes takes 63 + 4 beats, and the next start 16 cycles
    if (late[0].start_cycle - release_cycle > 63 + 4 + 16 + 4) begin
      $error("class 7 waited %0d cycles behind the dropped frame",
             late[0].start_cycle - release_cycle);
      errors++;
    end
    checks++;
    check_windows(gates, base_ns, intervals, 0);
  endtask

  // Maximum SDU: read-back, drops above the limit, and a head that fits no
  // window of its class does not block the class
  task automatic test_tas_maxsdu();
    int gates[2] = '{8'h04, 8'h01};
    longint intervals[2] = '{1000, 1000};
    int lens[6] = '{400, 1400, 1000, 600, 1001, 64};
    logic [CMD_DATA_W-1:0] back;
    longint base_ns;
    int expect_drops = 0;
    set_port(10000);
    write_cmd(TBL_TAS_MAXSDU, PORT * 8 + 2, CMD_DATA_W'(1000));
    write_cmd(TBL_TAS_MAXSDU, PORT * 8 + 5, CMD_DATA_W'(77));
    read_cmd(TBL_TAS_MAXSDU, PORT * 8 + 2, back);
    if (back != CMD_DATA_W'(1000)) begin
      $error("max SDU read-back %0d", back);
      errors++;
    end
    read_cmd(TBL_TAS_MAXSDU, PORT * 8 + 5, back);
    if (back != CMD_DATA_W'(77)) begin
      $error("max SDU read-back %0d", back);
      errors++;
    end
    checks++;
    base_ns = ptp_ns_now() + 2000;
    set_list(gates, intervals, 2000, base_ns);
    foreach (lens[i]) begin
      enqueue(make_frame(2, lens[i], 0, 1, 0));
      if (lens[i] > 1000) expect_drops++;
    end
    enqueue(make_frame(5, 78, 0, 1, 0));
    enqueue(make_frame(5, 77, 0, 1, 0));
    expect_drops++;
    wait_done($size(lens) + 2, 100000);
    foreach (dropped_q[i]) begin
      if (dropped_q[i].cls == 2 ? dropped_q[i].len <= 1000 : dropped_q[i].len <= 77) begin
        $error("class %0d frame of %0d bytes dropped", dropped_q[i].cls, dropped_q[i].len);
        errors++;
      end
    end
    if (drops_done != expect_drops) begin
      $error("%0d drops, expected %0d", drops_done, expect_drops);
      errors++;
    end
    checks++;
    check_windows(gates, base_ns, intervals, 0);
    write_cmd(TBL_TAS_MAXSDU, PORT * 8 + 2, '0);
    write_cmd(TBL_TAS_MAXSDU, PORT * 8 + 5, '0);
  endtask

  // A disable written in cycle D is judged from D + 3, and the waiting head
  // of a class the list keeps closed is dequeued in D + 4
  task automatic test_tas_disable();
    int gates[1] = '{8'h01};
    longint intervals[1] = '{5000};
    logic [CMD_DATA_W-1:0] entry;
    longint base_ns, cmd_cycle, deq_cycle;
    set_port(10000);
    base_ns = ptp_ns_now() + 2000;
    set_list(gates, intervals, 5000, base_ns);
    while (ptp_ns_now() < base_ns + 1000) @(negedge clk);
    enqueue(make_frame(1, 200, 0, 1, 0));
    repeat (200) @(negedge clk);
    if (frames_done != 0) begin
      $error("class 1 frame sent while its gate is closed");
      errors++;
    end
    entry = '0;
    entry[110:103] = 8'hff;
    entry[112] = 1'b1;
    fork
      write_cmd(TBL_TAS, PORT, entry);
      begin
        @(posedge clk iff csr_dcmd_valid);
        cmd_cycle = cycle;
        @(posedge clk iff deq_valid);
        deq_cycle = cycle;
      end
    join
    wait_done(1, 2000);
    $display("tas_disable: dequeue %0d cycles after the command cycle", deq_cycle - cmd_cycle);
    if (deq_cycle - cmd_cycle != 4) begin
      $error("dequeue %0d cycles after the disable, expected 4", deq_cycle - cmd_cycle);
      errors++;
    end
    checks++;
  endtask

  // gPTP time runs 0.1 % fast against local time. Frames may overrun a close
  // only by (lead + frame time) times the rate difference.
  task automatic test_tas_ptp_rate();
    int gates[2] = '{8'h08, 8'h01};
    longint intervals[2] = '{3000, 3000};
    longint base_ns;
    int n = 40;
    ptp_incr = INCR + INCR / 1000;
    set_port(10000);
    base_ns = ptp_ns_now() + 2000;
    set_list(gates, intervals, 6000, base_ns);
    while (ptp_ns_now() < base_ns) @(negedge clk);
    for (int i = 0; i < n; i++)
      enqueue(make_frame(i % 2 ? 3 : 0, $urandom_range(64, 1500), 0, 1, 0));
    wait_done(n, 400000);
    // Bound: (75 ns + 1,230 ns) x 0.1 %, plus 1 ns of whole-ns rounding
    check_windows(gates, base_ns, intervals, 3);
    if (drops_done != 0) begin
      $error("%0d drops with the MAC always ready", drops_done);
      errors++;
    end
    checks++;
  endtask

  // Step gPTP time once by `step_ns`, as a software step does
  task automatic ptp_step(longint step_ns);
    ptp_jump = step_ns <<< 16;
    @(negedge clk);
    ptp_jump = 0;
  endtask

  // Eight 4 us entries, class 1 open in entries 0 to 3 and class 7 in 4 to 7,
  // with frames of both waiting. A step of +106 us from 200 ns before class 1
  // closes, when no class 1 frame fits any more, leaves the engine 27 entries
  // to catch up and lands 1.8 us into a class 7 entry. A step of -3 us from
  // 1 us into the next class 1 entry makes the engine hold that entry until
  // its end comes again, so class 1 keeps sending where the list alone would
  // show class 7.
  task automatic test_tas_ptp_step();
    int gates[8] = '{8'h02, 8'h02, 8'h02, 8'h02, 8'h80, 8'h80, 8'h80, 8'h80};
    longint intervals[8] = '{4000, 4000, 4000, 4000, 4000, 4000, 4000, 4000};
    longint base_ns, before_ns, after_ns, step_cycle, open_cycle, back_cycle, held_end;
    int n = 0, held = 0, first7 = -1, delay;
    set_port(1000);
    base_ns = ptp_ns_now() + 2000;
    set_list(gates, intervals, 32000, base_ns);
    while (ptp_ns_now() < base_ns + 17000) @(negedge clk);
    for (int i = 0; i < 12; i++) begin
      enqueue(make_frame(1, $urandom_range(100, 300), 0, 1, 0));
      enqueue(make_frame(7, $urandom_range(100, 300), 0, 1, 0));
      n += 2;
    end

    // forward step
    while (ptp_ns_now() < base_ns + 47800) @(negedge clk);
    before_ns = ptp_ns_now();
    ptp_step(106000);
    step_cycle = cycle;
    after_ns   = ptp_ns_now();

    // The engine sees the step two cycles on and catches up at one entry per
    // five cycles. The walk of the entry it lands in takes list_len + 4
    // cycles, and the first class 7 frame then starts within 5 + 16. A frame
    // still on the wire lets the next commit in up to 25 cycles before its
    // estimated end.
    open_cycle = step_cycle + 2 + 5 * ((after_ns - base_ns) / 4000 - (before_ns - base_ns) / 4000);
    foreach (sent_q[i])
      if (sent_q[i].start_cycle < step_cycle) begin
        longint free_cycle = sent_q[i].start_cycle + (wire_ns(sent_q[i].len) * 16 + 49) / 50 - 25;
        if (free_cycle > open_cycle) open_cycle = free_cycle;
      end
    while (ptp_ns_now() < base_ns + 159000) @(negedge clk);
    foreach (sent_q[i])
      if (first7 < 0 && sent_q[i].cls == 7 && sent_q[i].start_cycle > step_cycle) first7 = i;
    if (first7 < 0) begin
      $error("no class 7 frame after the forward step");
      errors++;
    end else begin
      delay = int'(sent_q[first7].start_cycle - open_cycle);
      $display("tas_ptp_step: class 7 starts %0d cycles after the engine settles", delay);
      if (delay < 0 || delay > 8 + 4 + 5 + 16) begin
        $error("class 7 starts %0d cycles after the engine settles, bound %0d", delay, 33);
        errors++;
      end
    end
    checks++;

    // more of both classes, then the backward step
    for (int i = 0; i < 8; i++) begin
      enqueue(make_frame(1, $urandom_range(100, 300), 0, 1, 0));
      enqueue(make_frame(7, $urandom_range(100, 300), 0, 1, 0));
      n += 2;
    end
    while (ptp_ns_now() < base_ns + 161000) @(negedge clk);
    void'(entry_at(ptp_ns_now(), base_ns, intervals, held_end));
    ptp_step(-3000);
    back_cycle = cycle;
    wait_done(n, 400000);

    // Frames that start while the engine holds its entry are judged in it
    foreach (sent_q[i]) begin
      automatic frame_c f = sent_q[i];
      longint t_ns = f.start_ptp_ns, close;
      if (t_ns < base_ns) continue;
      if (f.start_cycle > back_cycle && t_ns < held_end) begin
        t_ns = held_end - 1;
        held++;
      end
      close = close_at(t_ns, f.cls, gates, base_ns, intervals);
      if (close < 0) begin
        $error("class %0d frame %0d starts at a closed gate", f.cls, f.id);
        errors++;
      end else if (f.start_ptp_ns + wire_ns(f.len) > close) begin
        $error("class %0d frame %0d of %0d bytes ends %0d ns after its gate closes", f.cls, f.id,
               f.len, f.start_ptp_ns + wire_ns(f.len) - close);
        errors++;
      end
      checks++;
    end
    if (held == 0 || drops_done != 0) begin
      $error("%0d frames sent in the held entry, %0d drops", held, drops_done);
      errors++;
    end
    checks++;
  endtask

  // A head that qualifies while the port is busy starts within 16 cycles of
  // the port freeing, with the MAC fast or stalled past the estimate. The
  // port frees at the later of the estimated end and the cycle after the
  // last beat.
  task automatic test_free_start();
    set_port(1000);
    for (int round = 0; round < 12; round++) begin
      frame_c f, h;
      longint est_cycle, free_cycle;
      bit stall = round % 2;
      int base = frames_done;
      f = make_frame(0, $urandom_range(200, 1500), 0, 1, 0);
      enqueue(f);
      while (!(m_tvalid && m_tready && expect_q.size() > 0 && expect_q[0] == f)) @(negedge clk);
      h = make_frame($urandom_range(1, 7), $urandom_range(64, 1500), 0, 1, 0);
      enqueue(h);
      @(negedge clk);
      est_cycle = f.start_cycle + (longint'(tx_busy_end) - f.start_units + INCR - 1) / INCR;
      if (stall) begin
        while (!(m_tvalid && m_tlast && expect_q[0] == f)) @(negedge clk);
        mac_hold = 1;
        while (cycle < est_cycle + 100) @(negedge clk);
        mac_hold = 0;
      end
      wait_done(base + 2, 40000);
      free_cycle = (f.end_cycle + 1 > est_cycle) ? f.end_cycle + 1 : est_cycle;
      $display("free_start: round %0d, start %0d cycles after the port frees", round,
               h.start_cycle - free_cycle);
      if (h.start_cycle > free_cycle + 16) begin
        $error("head started %0d cycles after the port freed", h.start_cycle - free_cycle);
        errors++;
      end
      checks++;
      repeat ($urandom_range(10, 500)) @(negedge clk);
    end
  endtask

  // A new list replaces the running one at its base time, and a change
  // written while it is pending waits for that swap. It brings back the first
  // list, which the swap left in the admin bank. Frames judged under each list
  // fit that list's windows.
  task automatic test_tas_swap();
    int gates_a[2] = '{8'h08, 8'h01};
    longint intervals_a[2] = '{3000, 3000};
    int gates_b[3] = '{8'h09, 8'h20, 8'h01};
    longint intervals_b[3] = '{2000, 2000, 2000};
    logic [CMD_DATA_W-1:0] entry, back;
    longint base_a, base_b, base_c;
    int n = 0;
    set_port(10000);
    base_a = ptp_ns_now() + 2000;
    set_list(gates_a, intervals_a, 6000, base_a);
    base_b = base_a + 40000;
    base_c = base_b + 40000;
    fork
      while (ptp_ns_now() < base_c + 20000) begin
        int cls = (n % 3 == 0) ? 0 : 3;
        if (n % 7 == 0 && ptp_ns_now() > base_b && ptp_ns_now() < base_c - 10000) cls = 5;
        enqueue(make_frame(cls, $urandom_range(64, 900), 0, 1, 0));
        n++;
        repeat (300) @(negedge clk);
      end
      begin
        while (ptp_ns_now() < base_a + 20000) @(negedge clk);
        set_list(gates_b, intervals_b, 6000, base_b);
        read_cmd(TBL_TAS, PORT, back);
        if (!back[112]) begin
          $error("change of list B not pending");
          errors++;
        end
        entry = '0;
        entry[63:0] = 64'(base_c);
        entry[95:64] = 32'd6000;
        entry[102:96] = 7'd2;
        entry[110:103] = 8'hff;
        entry[111] = 1'b1;
        entry[112] = 1'b1;
        write_cmd(TBL_TAS, PORT, entry);
        while (ptp_ns_now() < base_c + 1000) @(negedge clk);
        read_cmd(TBL_TAS, PORT, back);
        if (back[112] || back[63:0] != 64'(base_c)) begin
          $error("list C not oper: change %0d base %0d", back[112], back[63:0]);
          errors++;
        end
        checks++;
      end
    join
    wait_done(n, 400000);
    foreach (sent_q[i]) begin
      automatic frame_c f = sent_q[i];
      longint close;
      if (f.start_ptp_ns < base_a) continue;
      if (f.start_ptp_ns < base_b)
        close = close_at(f.start_ptp_ns, f.cls, gates_a, base_a, intervals_a);
      else if (f.start_ptp_ns < base_c)
        close = close_at(f.start_ptp_ns, f.cls, gates_b, base_b, intervals_b);
      else close = close_at(f.start_ptp_ns, f.cls, gates_a, base_c, intervals_a);
      if (close < 0 || f.start_ptp_ns + wire_ns(f.len) > close) begin
        $error("class %0d frame %0d at %0d ns does not fit its list", f.cls, f.id,
               f.start_ptp_ns - base_a);
        errors++;
      end
      checks++;
    end
    if (drops_done != 0) begin
      $error("%0d drops with the MAC always ready", drops_done);
      errors++;
    end
  endtask


  // Window of a frame under list A until the swap and list B from it. A
  // window open up to the swap goes on only if B opens the class at once.
  function automatic longint close_at_swap(frame_c f, int gates_a[], longint base_a,
                                           longint intervals_a[], int gates_b[], longint swap_ns,
                                           longint intervals_b[]);
    longint close;
    if (f.start_ptp_ns >= swap_ns)
      return close_at(f.start_ptp_ns, f.cls, gates_b, swap_ns, intervals_b);
    close = close_at(f.start_ptp_ns, f.cls, gates_a, base_a, intervals_a);
    if (close < swap_ns) return close;
    if (!gates_b[0][f.cls]) return swap_ns;
    return close_at(swap_ns, f.cls, gates_b, swap_ns, intervals_b);
  endfunction

  // Frames of every class wait 3 us before a list swap. No frame may run past
  // the swap into a gate that the new list closes (class 3 would fit the old
  // list), and a class open on both sides may send across it (a 1,000-byte
  // class 7 frame, which fits no window of the old list alone).
  task automatic test_tas_swap_waiting();
    int gates_a[4] = '{8'h0f, 8'hf0, 8'h55, 8'haa};
    longint intervals_a[4] = '{6000, 6000, 6000, 6000};
    int gates_b[3] = '{8'hc3, 8'h3c, 8'hff};
    longint intervals_b[3] = '{10000, 10000, 4000};
    logic [CMD_DATA_W-1:0] back;
    longint base_a, swap_ns, close, spanning_end;
    frame_c spanning;
    int n = 0;
    int after_swap[8] = '{default: 0};
    set_port(1000);
    base_a  = ptp_ns_now() + 2000;
    swap_ns = base_a + 6 * 24000;
    set_list(gates_a, intervals_a, 24000, base_a);
    while (ptp_ns_now() < base_a + 100) @(negedge clk);

    // Old list traffic, then the new list pending
    for (int i = 0; i < 16; i++) begin
      enqueue(make_frame(i % 8, $urandom_range(64, 500), 0, 1, 0));
      n++;
    end
    set_list(gates_b, intervals_b, 24000, swap_ns);
    read_cmd(TBL_TAS, PORT, back);
    if (!back[112]) begin
      $error("change of the new list not pending");
      errors++;
    end
    wait_done(n, 100000);
    if (ptp_ns_now() > swap_ns - 3000) begin
      $error("old list traffic ran until %0d ns before the swap", swap_ns - ptp_ns_now());
      errors++;
    end
    while (ptp_ns_now() < swap_ns - 3000) @(negedge clk);

    // Every class waits
    spanning = make_frame(7, 1000, 0, 1, 0);
    enqueue(spanning);
    n++;
    for (int c = 0; c < 7; c++) begin
      enqueue(make_frame(c, 600, 0, 1, 0));
      n++;
    end
    for (int c = 0; c < 8; c++) begin
      enqueue(make_frame(c, $urandom_range(64, 1200), 0, 1, 0));
      n++;
    end
    wait_done(n, 400000);

    foreach (sent_q[i]) begin
      automatic frame_c f = sent_q[i];
      if (f.start_ptp_ns < base_a) continue;
      close = close_at_swap(f, gates_a, base_a, intervals_a, gates_b, swap_ns, intervals_b);
      if (close < 0 || f.start_ptp_ns + wire_ns(f.len) > close) begin
        $error(
            "class %0d frame %0d of %0d bytes from %0d ns to the swap overruns its gate by %0d ns",
            f.cls, f.id, f.len, f.start_ptp_ns - swap_ns, f.start_ptp_ns + wire_ns(f.len) - close);
        errors++;
      end
      if (f.start_ptp_ns >= swap_ns) after_swap[f.cls]++;
      checks++;
    end
    spanning_end = spanning.start_ptp_ns + wire_ns(spanning.len);
    if (!(spanning.start_ptp_ns < swap_ns && spanning_end > swap_ns)) begin
      $error("class 7 frame from %0d ns to the swap did not cross it",
             spanning.start_ptp_ns - swap_ns);
      errors++;
    end
    foreach (after_swap[c]) begin
      if (after_swap[c] == 0) begin
        $error("no class %0d frame sent under the new list", c);
        errors++;
      end
    end
    if (drops_done != 0) begin
      $error("%0d drops with the MAC always ready", drops_done);
      errors++;
    end
    checks++;
    $display("tas_swap_waiting: class 7 crosses the swap from %0d ns, frames after it by class %p",
             spanning.start_ptp_ns - swap_ns, after_swap);
  endtask

  // R-TAG edit cases, as (stored tag, FRER, number, port encodes)
  localparam int RTAG_CASES = 7;
  localparam string RTAG_CASE_NAME[RTAG_CASES] = '{
      "none",
      "kept",
      "inserted",
      "rewritten",
      "stripped",
      "stripped without number",
      "tagless passed"
  };

  function automatic frame_c make_rtag_frame(int cls, int len, bit vtag, bit untag, int rtag_case);
    frame_c f;
    int seq = $urandom_range(0, 65535);
    f = make_frame(cls, len, vtag, untag, 0);
    case (rtag_case)
      1: add_rtag(f, seq);
      2: set_frer(f, 1, 1, 1, $urandom_range(0, 65535));
      3: begin
        add_rtag(f, seq);
        set_frer(f, 1, 1, 1, $urandom_range(0, 65535));
      end
      4: begin
        add_rtag(f, seq);
        set_frer(f, 1, 1, 0, seq);
      end
      5: begin
        add_rtag(f, seq);
        set_frer(f, 1, 0, 1, 0);
      end
      6: set_frer(f, 1, 0, 1, 0);
      default: begin
      end
    endcase
    return f;
  endfunction

  // Random R-TAG and VLAN edits on short and long frames, all queued at once
  // so they leave back to back
  task automatic test_rtag(int n);
    set_port(10000);
    for (int i = 0; i < n; i++) begin
      int rtag_case;
      int len;
      bit vtag;
      bit untag;
      frame_c f;
      rtag_case = $urandom_range(0, RTAG_CASES - 1);
      vtag = $urandom_range(0, 1);
      untag = $urandom_range(0, 1);
      len = (14 + (vtag ? 4 : 0)) + (i % 3 == 0 ? $urandom_range(0, 60) : $urandom_range(0, 1500));
      f = make_rtag_frame(i % 8, len, vtag, untag, rtag_case);
      if (f.len > 80 && $urandom_range(0, 3) == 0) make_ptp(f);
      enqueue(f);
    end
    wait_done(n, 800000);
    repeat (2) @(negedge clk);
    if (ts_seen != ts_expected) begin
      $error("%0d timestamp events, expected %0d", ts_seen, ts_expected);
      errors++;
    end
    checks++;
  endtask

  // Every VLAN and R-TAG case at every end alignment of a short frame and at
  // a few long lengths, back to back in one class
  task automatic test_rtag_all();
    int n = 0;
    int lens  [$];
    set_port(10000);
    for (int extra = 0; extra < 20; extra++) lens.push_back(extra);
    lens.push_back(50);
    lens.push_back(1504);
    for (int rtag_case = 0; rtag_case < RTAG_CASES; rtag_case++) begin
      for (int vlan = 0; vlan < 4; vlan++) begin
        foreach (lens[i]) begin
          bit vtag = vlan[0];
          frame_c f;
          f = make_rtag_frame(0, 14 + (vtag ? 4 : 0) + lens[i], vtag, vlan[1], rtag_case);
          if (f.len > 80) make_ptp(f);
          enqueue(f);
          n++;
        end
      end
    end
    wait_done(n, 200000);
    repeat (2) @(negedge clk);
    if (ts_seen != ts_expected) begin
      $error("%0d timestamp events, expected %0d", ts_seen, ts_expected);
      errors++;
    end
    checks++;
    $display("rtag_all: %0d frames, %0d timestamp events", n, ts_seen);
  endtask

  // In every VLAN and R-TAG case a long event frame, then one cut just behind
  // its sequenceId, which is then sent in the last beat
  task automatic test_ptp_tail();
    int n = 0;
    set_port(10000);
    for (int rtag_case = 0; rtag_case < RTAG_CASES; rtag_case++) begin
      for (int vlan = 0; vlan < 4; vlan++) begin
        bit vtag = vlan[0];
        frame_c long_frame;
        frame_c tail_frame;
        long_frame = make_rtag_frame(0, 200, vtag, vlan[1], rtag_case);
        tail_frame = make_rtag_frame(0, (vtag ? 16 : 12) + 34, vtag, vlan[1], rtag_case);
        do make_ptp(long_frame); while (long_frame.msg >= 8);
        do make_ptp(tail_frame); while (tail_frame.msg >= 8 || tail_frame.seq == long_frame.seq);
        enqueue(long_frame);
        enqueue(tail_frame);
        n += 2;
      end
    end
    wait_done(n, 100000);
    repeat (2) @(negedge clk);
    if (ts_seen != n || ts_expected != n) begin
      $error("%0d timestamp events, expected %0d", ts_seen, n);
      errors++;
    end
    checks++;
  endtask

  // On an idle port, the cycles from the copy to its first beat. The R-TAG
  // edit may add at most one cycle to the same frame with its tag untouched.
  task automatic test_rtag_latency();
    int base[4];
    set_port(10000);
    repeat (100) @(negedge clk);
    for (int rtag_case = 0; rtag_case < RTAG_CASES; rtag_case++) begin
      string line;
      line = "";
      for (int vlan = 0; vlan < 4; vlan++) begin
        frame_c f;
        int latency;
        f = make_rtag_frame(0, 200, vlan[0], vlan[1], rtag_case);
        enqueue(f);
        wait_done(frames_done + drops_done + 1, 10000);
        repeat (200) @(negedge clk);
        latency = int'(f.start_cycle - f.copy_cycle);
        if (rtag_case == 0) base[vlan] = latency;
        else if (latency > base[vlan] + 1) begin
          $error("%s R-TAG, VLAN case %0d: %0d cycles, %0d with the tag untouched",
                 RTAG_CASE_NAME[rtag_case], vlan, latency, base[vlan]);
          errors++;
        end
        checks++;
        line = {line, $sformatf(" %0d", latency)};
      end
      $display("rtag_latency: %s, copy to first beat%s cycles %s", RTAG_CASE_NAME[rtag_case], line,
               "with the VLAN tag inserted, rewritten, left off and stripped");
    end
  endtask

  // Reset in mid-frame: every frame held is dropped, and a read in the first
  // cycle after reset and later frames behave as after power-up
  // The MAC holds a frame in mid-frame for a whole express window, thousands
  // of cycles, as the merge does with a pMAC frame. The reads must stop with
  // the word FIFO full, and the frame must go on without a gap or a drop.
  task automatic test_pmac_stall();
    int n = 24;
    int fifo_words = u_tx.FIFO_WORDS;
    longint stall_start;
    longint stall_len;
    longint last_grant;
    int held;
    int stalled = 0;
    int done_before;
    set_port(10000);
    for (int i = 0; i < n; i++) begin
      frame_c f;
      f = make_frame(i % 8, (i % 4 == 0) ? $urandom_range(64, 200) : $urandom_range(600, 1518),
                     i[0], i[1], 0);
      if (f.len > 70 && i % 3 == 0) make_ptp(f);
      enqueue(f);
    end
    for (int i = 0; i < n; i++) begin
      int at;
      if (frames_done >= n) break;
      at = $urandom_range(1, 12);
      while (!(frames_done >= n || (in_frame && beats_in_frame >= at) ||
               (in_frame && m_tvalid && m_tlast))) begin
        @(negedge clk);
      end
      if (frames_done >= n || !in_frame) continue;
      stall_len = $urandom_range(2000, 6000);
      stall_start = cycle;
      last_grant = cycle;
      mac_hold = 1;
      while (cycle < stall_start + stall_len) begin
        @(negedge clk);
        if (rd_req && rd_gnt) last_grant = cycle;
      end
      // The reads must have stopped, on a FIFO without room for another cell
      // or with every copy in gg_tx read. Only the held frame and the one
      // committed behind it are in gg_tx.
      held = int'(u_tx.word_count);
      if (cycle - last_grant < 1000) begin
        $error("reads went on %0d cycles into a stall of %0d", last_grant - stall_start, stall_len);
        errors++;
      end
      if (held + WORDS_PER_CELL <= fifo_words && (u_tx.rd_active_q || !u_tx.copy_empty)) begin
        $error("reads stopped with %0d words held and a copy left to read", held);
        errors++;
      end
      checks++;
      mac_hold = 0;
      $display("pmac_stall: frame %0d held at beat %0d for %0d cycles, %0d words held",
               expect_q[0].id, beats_in_frame, stall_len, held);
      stalled++;
      done_before = frames_done;
      while (frames_done == done_before) @(negedge clk);
    end
    if (stalled < n / 2) begin
      $error("only %0d of %0d frames were held", stalled, n);
      errors++;
    end
    wait_done(n, 400000);
    repeat (2) @(negedge clk);
    if (drops_done != 0) begin
      $error("%0d frames dropped across the stalls", drops_done);
      errors++;
    end
    if (ts_seen != ts_expected) begin
      $error("%0d timestamp events, expected %0d", ts_seen, ts_expected);
      errors++;
    end
    checks++;
  endtask

  // Time per byte of the port: ceil(8000 x 2^16 / rate) from about 31 cycles
  // after the write, all ones below 2 Mb/s, and a write during a division
  // starts it again
  function automatic longint expected_tpb(int rate);
    if (rate < 2) return (longint'(1) << TPB_W) - 1;
    return ((longint'(8000) << 16) + rate - 1) / rate;
  endfunction

  task automatic write_rate(int rate);
    gg_port_out_t e = '0;
    for (int p = 0; p < 8; p++) e.pcp_remap[p*3+:3] = pcp_remap[p];
    e.rate_mbps = 16'(rate);
    e.tx_enable = 1'b1;
    write_cmd(TBL_PORT_OUT, PORT, CMD_DATA_W'(e));
  endtask

  task automatic test_rate();
    int rates[$] = '{1000, 1, 10000, 0, 2, 3, 65535, 100, 7, 1, 2500};
    for (int i = 0; i < 20; i++) rates.push_back($urandom_range(2, 65535));
    foreach (rates[i]) begin
      logic [TPB_W-1:0] old = tpb;
      write_rate(rates[i]);
      repeat (28) begin
        @(negedge clk);
        if (tpb !== old) begin
          $error("rate %0d: time per byte %0h within 28 cycles of the write", rates[i], tpb);
          errors++;
          break;
        end
      end
      repeat (12) @(negedge clk);
      if (longint'(tpb) != expected_tpb(rates[i])) begin
        $error("rate %0d: time per byte %0h, expected %0h", rates[i], tpb, expected_tpb(rates[i]));
        errors++;
      end
      checks++;
    end

    // a second write 10 cycles into the division
    write_rate(1);
    repeat (10) @(negedge clk);
    write_rate(4000);
    repeat (40) @(negedge clk);
    if (longint'(tpb) != expected_tpb(4000)) begin
      $error("rate rewritten during its division: time per byte %0h, expected %0h", tpb,
             expected_tpb(4000));
      errors++;
    end
    checks++;

    // the port still sends at its restored rate
    set_port(10000);
    for (int i = 0; i < 20; i++) enqueue(make_frame(i % 8, $urandom_range(60, 1500), i[0], i[1], 0));
    wait_done(20, 100000);
  endtask

  // Shaper clamps at 1 Gb/s. Class 2 has an idle slope of 250 Mb/s, a send
  // slope of -750 Mb/s, hi_credit 2,000 bits and lo_credit -1,000 bits, and
  // waits 24 us behind class 7. It then starts with credit clamped at 2,000
  // instead of 6,000, and each 500-byte frame (4,192 ns, 3,144 bits) takes it
  // to -1,000, from which it qualifies again once credit plus 24 cycles of
  // idle slope reaches zero, 3,925 ns after the estimated end. Credit left
  // negative with the queue empty keeps recovering to zero and then rests
  // there.
  task automatic test_cbs_limits();
    logic [CMD_DATA_W-1:0] entry;
    frame_c blockers[2], shaped[3], late_one, rested;
    longint frame_units = 4192 * 65536, recover_units = 3925 * 65536;
    longint early_units = 60 * 65536, slack_units = 250 * 65536;
    set_port(1000);
    entry = '0;
    entry[31:0] = 32'd51200;
    entry[63:32] = -32'sd153600;
    entry[95:64] = 32'd2000;
    entry[127:96] = -32'sd1000;
    entry[128] = 1'b1;
    write_cmd(TBL_CBS, PORT * 8 + 2, entry);
    foreach (blockers[i]) begin
      blockers[i] = make_frame(7, 1500, 0, 1, 0);
      enqueue(blockers[i]);
    end
    while (!tx_started) @(negedge clk);
    foreach (shaped[i]) begin
      shaped[i] = make_frame(2, 500, 0, 1, 0);
      enqueue(shaped[i]);
    end
    wait_done(5, 400000);

    // back to back behind class 7, then paced by the clamped credit
    for (int i = 1; i < 3; i++) begin
      longint due = shaped[i-1].start_units + frame_units + recover_units;
      if (shaped[i].start_units < due - early_units || shaped[i].start_units > due + slack_units) begin
        $error("class 2 frame %0d starts %0d ns from the clamped credit's qualifying time", i,
               (shaped[i].start_units - due) / 65536);
        errors++;
      end
      checks++;
    end

    // recovery with the queue empty, 2 us after the last end
    while (now_units < shaped[2].start_units + frame_units + 2000 * 65536) @(negedge clk);
    late_one = make_frame(2, 100, 0, 1, 0);
    enqueue(late_one);
    wait_done(6, 100000);
    begin
      longint due = shaped[2].start_units + frame_units + recover_units;
      if (late_one.start_units < due - early_units || late_one.start_units > due + slack_units) begin
        $error("class 2 frame after 2 us idle starts %0d ns from its qualifying time",
               (late_one.start_units - due) / 65536);
        errors++;
      end
      checks++;
    end

    // credit at rest: a frame after 10 us idle starts at once
    while (now_units < late_one.start_units + 10000 * 65536) @(negedge clk);
    rested = make_frame(2, 100, 0, 1, 0);
    rested.avail_cycle = cycle + 1;
    enqueue(rested);
    wait_done(7, 100000);
    if (rested.start_cycle - rested.avail_cycle > 40) begin
      $error("class 2 frame with rested credit waited %0d cycles", rested.start_cycle - rested.avail_cycle);
      errors++;
    end
    checks++;
    $display("cbs_limits: class 2 gaps %0d and %0d ns, idle recovery start %0d ns after the end",
             (shaped[1].start_units - shaped[0].start_units - frame_units) / 65536,
             (shaped[2].start_units - shaped[1].start_units - frame_units) / 65536,
             (late_one.start_units - shaped[2].start_units - frame_units) / 65536);
  endtask

  // Lists whose base time lies far in the past start at the first cycle
  // boundary base + n x cycle_time at least 512 ns ahead. Lists A and B share
  // one such base, and each change swaps the banks, so the admin bank reads
  // back the list that is not oper. Reads 7 to 12 cycles apart run around
  // every change and while list A carries frames, so they meet the engine's
  // own fetches at every phase. That is about 20 reads in a 192-cycle entry,
  // within the 47 that the walk leaves room for.
  task automatic set_gcl(int gates[], longint intervals[]);
    logic [CMD_DATA_W-1:0] entry;
    foreach (gates[n]) begin
      entry = '0;
      entry[7:0] = 8'(gates[n]);
      entry[39:8] = 32'(intervals[n]);
      write_cmd(TBL_TAS_GCL, PORT * 64 + n, entry);
    end
  endtask

  task automatic tas_change(int length, longint cycle_ns, longint base_ns);
    logic [CMD_DATA_W-1:0] entry = '0;
    entry[63:0] = 64'(base_ns);
    entry[95:64] = 32'(cycle_ns);
    entry[102:96] = 7'(length);
    entry[110:103] = 8'hff;
    entry[111] = 1'b1;
    entry[112] = 1'b1;
    write_cmd(TBL_TAS, PORT, entry);
  endtask

  task automatic read_gcl_back(int gates[], longint intervals[], int reads, string where);
    logic [CMD_DATA_W-1:0] back;
    for (int i = 0; i < reads; i++) begin
      int n = i % gates.size();
      repeat ($urandom_range(4, 9)) @(negedge clk);
      read_cmd(TBL_TAS_GCL, PORT * 64 + n, back);
      if (back[7:0] != 8'(gates[n]) || back[39:8] != 32'(intervals[n])) begin
        $error("%s: admin entry %0d reads %h", where, n, back[39:0]);
        errors++;
        break;
      end
      checks++;
    end
  endtask

  task automatic wait_change_done();
    logic [CMD_DATA_W-1:0] back;
    int polls = 0;
    do begin
      read_cmd(TBL_TAS, PORT, back);
      polls++;
    end while (back[112] && polls < 2000);
    if (back[112]) begin
      $error("list change still pending");
      errors++;
    end
  endtask

  task automatic test_tas_past_base();
    int gates_a[4] = '{8'h08, 8'h08, 8'h01, 8'h01};
    longint intervals_a[4] = '{600, 600, 600, 600};
    int gates_b[3] = '{8'h01, 8'h08, 8'h09};
    longint intervals_b[3] = '{700, 700, 1000};
    longint base_ns = 1_234_567, change_ns, boundary_ns;
    int sent = 0;
    set_port(10000);
    ptp_step(64'd5_000_000_000);

    // list A from a base 5 s back
    set_gcl(gates_a, intervals_a);
    change_ns = ptp_ns_now();
    tas_change(4, 2400, base_ns);
    wait_change_done();
    boundary_ns = base_ns + ((change_ns + 512 - base_ns + 2399) / 2400) * 2400;
    if (ptp_ns_now() < boundary_ns || ptp_ns_now() > boundary_ns + 2400 + 200) begin
      $error("list A oper at %0d ns, first boundary at least 512 ns after %0d is %0d", ptp_ns_now(),
             change_ns, boundary_ns);
      errors++;
    end
    checks++;
    for (int i = 0; i < 30; i++) enqueue(make_frame(i % 2 ? 3 : 0, $urandom_range(64, 900), 0, 1, 0));
    sent += 30;
    wait_done(sent, 400000);
    check_windows(gates_a, base_ns, intervals_a, 0);

    // admin reads against the engine's fetches, B and A swapping places
    set_gcl(gates_b, intervals_b);
    for (int round = 0; round < 12; round++) begin
      bit to_b = (round % 2 == 0);
      if (to_b) read_gcl_back(gates_b, intervals_b, 40, "before the change to B");
      else read_gcl_back(gates_a, intervals_a, 40, "before the change to A");
      tas_change(to_b ? 3 : 4, 2400, base_ns);
      repeat (round % 4) @(negedge clk);
      if (to_b) read_gcl_back(gates_b, intervals_b, 12, "while the change to B is pending");
      else read_gcl_back(gates_a, intervals_a, 12, "while the change to A is pending");
      wait_change_done();
    end

    // list A is oper again after an even number of swaps, and its entries
    // must come from the oper bank while the admin bank is read throughout
    for (int i = 0; i < 40; i++) enqueue(make_frame(i % 2 ? 3 : 0, $urandom_range(64, 900), 0, 1, 0));
    sent += 40;
    fork
      wait_done(sent, 400000);
      while (frames_done + drops_done < sent) read_gcl_back(gates_b, intervals_b, 6, "while list A runs");
    join
    // A head that qualifies just before the port frees may start up to 16
    // cycles after J and miss a latest start that lies closer, so drops are
    // allowed here. Each one is checked as the oldest waiting frame.
    check_windows(gates_a, base_ns, intervals_a, 0);
    $display("tas_past_base: %0d sent, %0d dropped at their latest start", frames_done, drops_done);
  endtask

  task automatic test_reset();
    logic [CMD_DATA_W-1:0] back;
    int sent_before;
    set_port(10000);
    for (int i = 0; i < 30; i++) enqueue(make_frame(i % 8, $urandom_range(64, 1500), 0, 1, 0));
    while (frames_done < 5) @(negedge clk);
    while (!(m_tvalid && beats_in_frame > 2)) @(negedge clk);
    rst_n = 0;
    init_done = 0;
    repeat (3) @(negedge clk);
    foreach (queue_q[c]) queue_q[c] = {};
    expect_q = {};
    finished_q = {};
    drained_q = {};
    rx_bytes = {};
    beats_in_frame = 0;
    in_frame = 0;
    sent_before = frames_done;
    releases = frames_done + drops_done;
    rst_n = 1;
    read_cmd(TBL_CBS, PORT * 8 + 1, back);
    if (back != '0) begin
      $error("shaper entry not cleared by reset");
      errors++;
    end
    checks++;
    repeat (5) @(negedge clk);
    init_done = 1;
    set_port(10000);
    for (int i = 0; i < 40; i++)
      enqueue(make_frame(i % 8, $urandom_range(18, 1500), i[0], i[1], 0));
    wait_done(sent_before + 40, 100000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("gnt=%d", gnt_pct));
    void'($value$plusargs("ready=%d", ready_pct));
    for (int p = 0; p < 8; p++) pcp_remap[p] = 3'(p);
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (5) @(negedge clk);
    init_done = 1;
    case (test_name)
      "line": test_line();
      "random": test_random(400);
      "reset": test_reset();
      "preselect_ats": test_preselect_ats();
      "tas_late": test_tas_late();
      "preselect": test_preselect();
      "elig": test_elig();
      "cbs": test_cbs();
      "tas": test_tas(0);
      "tas_stall": test_tas(1);
      "tas_long_span": test_tas_long_span();
      "tas_late_drop": test_tas_late_drop();
      "tas_protected": test_tas_protected();
      "tas_maxsdu": test_tas_maxsdu();
      "tas_disable": test_tas_disable();
      "tas_ptp_rate": test_tas_ptp_rate();
      "tas_ptp_step": test_tas_ptp_step();
      "tas_swap": test_tas_swap();
      "tas_swap_waiting": test_tas_swap_waiting();
      "tas_wire": test_tas_wire();
      "free_start": test_free_start();
      "rtag": test_rtag(600);
      "rtag_all": test_rtag_all();
      "rtag_latency": test_rtag_latency();
      "ptp_tail": test_ptp_tail();
      "pmac_stall": test_pmac_stall();
      "urgent": test_urgent(60);
      "rate": test_rate();
      "cbs_limits": test_cbs_limits();
      "tas_past_base": test_tas_past_base();
      "cut": test_cut(0, 0);
      "cut_quarter": test_cut(1, 0);
      "cut_pause": test_cut(0, 1);
      "cut_empty": test_cut_empty();
      "cut_empty_drop": test_cut_empty_drop();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    repeat (20) @(negedge clk);
    if (releases != frames_done + drops_done) begin
      $error("%0d releases for %0d frames sent and %0d dropped", releases, frames_done, drops_done);
      errors++;
    end
    if (errors == 0 && checks > 0)
      $display(
          "TEST PASSED (%0d checks, %0d frames, %0d dropped)", checks, frames_done, drops_done
      );
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $error("cycle watchdog");
    $finish;
  end

endmodule
