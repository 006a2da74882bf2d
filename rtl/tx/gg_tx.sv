// Transmit path of one egress port.
// We take each committed copy from gg_qm, read its cells through gg_bm in
// chain order into a word FIFO, unpack the words to beats and edit the tag on
// the way to the MAC. The first beat of a frame is held until its start window
// opens, and a copy that misses its latest start, or that the selector marks
// for a drop, runs through the same path with the MAC side cut off. The pMAC
// unit of a preemption port is built the same way, and the MAC may hold one
// of its frames in mid-frame for as long as an express window lasts. A
// cut-through copy is read behind its writer's frontier, and when its frame
// turns out errored, or a beat is missing, it ends early with tuser and reads
// the rest of its cells without sending them.
module gg_tx
  import gg_pkg::*;
  import gg_tx_pkg::*;
#(
    parameter int PORT_ID = 0,
    // The host port applies the same tag rule as every other port, and the
    // pMAC unit differs only in the checks bound to it
    /* verilator lint_off UNUSEDPARAM */
    parameter bit HOST = 1'b0,
    parameter bit PMAC = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int FIFO_WORDS = 16,
    parameter int START_WORDS = 8,
    parameter int URGENT_WORDS = gg_urgent_words(17),
    parameter bit EN_CUT = 1'b1,
    parameter int NUM_SRC = 17,
    parameter int CUT_BOUND = gg_urgent_read_bound(NUM_SRC)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init_done,
    input  gg_time_t                   tb_now,
    input  logic         [EPOCH_W-1:0] tb_epoch,
    input  gg_ptp_time_t               tb_ptp_now,
    input  logic                       csr_dcmd_valid,
    input  gg_cmd_t                    csr_dcmd,
    output gg_rsp_t                    tx_csr_rsp,
    input  gg_cfg_t                    csr_tx_cfg,

    input logic     qm_tx_copy_valid,
    input gg_copy_t qm_tx_copy,

    input gg_cut_cfg_t                csr_cut_cfg,
    input gg_frontier_t [NUM_SRC-1:0] rx_tx_frontier,
    input logic                       qm_tx_cut_end_valid,
    input gg_cut_end_t                qm_tx_cut_end,

    input  logic                  txsel_tx_start_valid,
    input  logic                  txsel_tx_start_drop,
    input  gg_etime_t             txsel_tx_start_time,
    input  logic                  txsel_tx_start_bounded,
    input  gg_etime_t             txsel_tx_start_latest,
    input  logic      [TPB_W-1:0] txsel_tx_tpb,
    output logic                  tx_txsel_ready,
    output logic                  tx_txsel_started,
    output logic                  tx_txsel_dropped,
    output logic                  tx_txsel_busy,
    output gg_class_t             tx_txsel_busy_class,
    output gg_etime_t             tx_txsel_busy_end,

    output logic        tx_qm_release_valid,
    output gg_release_t tx_qm_release,

    output logic       tx_bm_rd_req,
    output gg_rd_req_t tx_bm_rd,
    input  logic       bm_tx_rd_gnt,
    input  logic       bm_tx_rd_valid,
    input  gg_word_t   bm_tx_rd_data,
    input  logic       bm_tx_link_valid,
    input  gg_cell_t   bm_tx_link,

    output logic              m_tvalid,
    input  logic              m_tready,
    output logic [BEAT_W-1:0] m_tdata,
    output logic [KEEP_W-1:0] m_tkeep,
    output logic              m_tlast,
    output logic              m_tuser,
    output logic [PORT_W-1:0] m_tid,

    output logic        tx_csr_evt_valid,
    output gg_len_t     tx_csr_evt_len,
    output logic        tx_csr_drop_valid,
    output gg_len_t     tx_csr_drop_len,
    output logic        tx_csr_cut_evt_valid,
    output gg_cut_evt_e tx_csr_cut_evt,
    output logic        tx_tb_ts_valid,
    output gg_ts_evt_t  tx_tb_ts
);

  localparam int WCNT_W = $clog2(FIFO_WORDS + 1);
  localparam int INFO_DEPTH = 4;
  // Four ns covers one clock period with any rate trim
  localparam gg_etime_t LATE_MARGIN = ETIME_W'(4) << TIME_FRAC_W;
  // A drain discards one beat per cycle, taken as 3.125 ns, plus a few
  // cycles for the last words in flight
  localparam gg_time_t DRAIN_BEAT = gg_time_t'(3125 << TIME_FRAC_W) / gg_time_t'(1000);
  localparam int DRAIN_EXTRA_BEATS = 4;

  gg_etime_t now_ext;
  assign now_ext = {tb_epoch, tb_now};

  // Port table fields
  logic [NUM_CLASSES*PCP_W-1:0] pcp_remap_q;
  gg_port_out_t port_out_wr;

  assign port_out_wr = gg_port_out_t'(csr_dcmd.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_CLASSES; p++) begin
        pcp_remap_q[p*PCP_W+:PCP_W] <= PCP_W'(p);
      end
    end else if (csr_dcmd_valid && csr_dcmd.op == CMD_WRITE && csr_dcmd.table_id == TBL_PORT_OUT &&
                 csr_dcmd.index == CMD_INDEX_W'(PORT_ID)) begin
      pcp_remap_q <= port_out_wr.pcp_remap;
    end
  end

  assign tx_csr_rsp = '0;

  // Copy intake
  logic copy_pop;
  logic copy_empty;
  logic copy_full;
  logic [1:0] copy_count;
  gg_copy_t copy_head;

  gg_tx_intake #(
      .EN_CUT(EN_CUT)
  ) u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (qm_tx_copy_valid),
      .push_data    (qm_tx_copy),
      .full         (copy_full),
      .pop          (copy_pop),
      .pop_data     (copy_head),
      .empty        (copy_empty),
      .count        (copy_count),
      .cut_end_valid(qm_tx_cut_end_valid),
      .cut_end      (qm_tx_cut_end)
  );

  // Frame setup
  logic rd_active_q;
  logic edit_full;
  logic frame_full;
  logic setup_push;
  logic rx_tagged;
  logic out_tagged;
  logic rtag_strip;
  logic rtag_send;
  logic rtag_out;
  logic [2:0] skip_units;
  logic [2:0] tag_units;
  logic [3:0] edit_one;
  logic [3:0] edit_two;
  logic [3:0] short_one;
  logic [3:0] short_two;
  gg_edit_t setup_edit;
  gg_tx_frame_t setup_frame;
  gg_copy_t setup_q;
  logic setup_cut;
  logic setup_open;
  gg_len_t setup_len;

  assign setup_q = copy_head;
  assign setup_push = !copy_empty && !rd_active_q && !edit_full && !frame_full;
  assign copy_pop = setup_push;
  assign setup_cut = EN_CUT && setup_q.desc.cut;
  assign setup_open = setup_cut && setup_q.desc.pending;
  assign setup_len = gg_stored_len(setup_q.desc.len, setup_q.desc.cell_cnt);

  assign rx_tagged = setup_q.desc.vlan_tagged;
  assign out_tagged = !setup_q.desc.untag_mask[PORT_ID];

  // The R-TAG is edited only for frames with FRER. A stored tag is always
  // removed and a fresh one sent where the copy carries a number, which
  // covers both insert and rewrite.
  assign rtag_strip = setup_q.desc.frer_en && setup_q.desc.rtag_stored;
  assign rtag_send = setup_q.desc.frer_en && setup_q.desc.seq_valid &&
      setup_q.desc.encode_mask[PORT_ID];
  assign rtag_out = rtag_send || (!setup_q.desc.frer_en && setup_q.desc.rtag_stored);

  always_comb begin
    setup_edit.pcp = pcp_remap_q[setup_q.desc.prio*PCP_W+:PCP_W];
    setup_edit.yellow = setup_q.desc.color == COLOR_YELLOW;
    setup_edit.vid = setup_q.desc.vid;
    setup_edit.rtag_send = rtag_send;
    setup_edit.seq = setup_q.desc.seq;
    if (out_tagged && rx_tagged) begin
      setup_edit.mode = EDIT_REWRITE;
    end else if (out_tagged) begin
      setup_edit.mode = EDIT_INSERT;
    end else if (rx_tagged) begin
      setup_edit.mode = EDIT_STRIP;
    end else begin
      setup_edit.mode = EDIT_NONE;
    end
    setup_edit.skip = skip_units;
    setup_edit.need_one = UNIT_CNT_W'(4'd4 + short_one);
    setup_edit.need_two = UNIT_CNT_W'(4'd4 + short_two);
  end

  assign skip_units = (rx_tagged ? 3'd2 : 3'd0) + (rtag_strip ? 3'd3 : 3'd0);
  assign tag_units  = (out_tagged ? 3'd2 : 3'd0) + (rtag_send ? 3'd3 : 3'd0);

  // Units pushed by source beats 1 and 2 of a frame that is not short, and the
  // units that must be queued when the first beat goes. With one source beat
  // pushed that is 4 plus the worst shortfall of the next two pushes against
  // the four units each output beat takes, and with two pushed the shortfall
  // of the next push.
  always_comb begin
    edit_one  = 4'd2 + 4'(tag_units) + ((skip_units < 3'd2) ? 4'(3'd2 - skip_units) : 4'd0);
    edit_two  = 4'd4 - ((skip_units > 3'd2) ? 4'(skip_units - 3'd2) : 4'd0);
    short_one = '0;
    if (edit_one < 4'd4) begin
      short_one = 4'd4 - edit_one;
    end
    if (edit_one + edit_two < 4'd8 && 4'd8 - edit_one - edit_two > short_one) begin
      short_one = 4'd8 - edit_one - edit_two;
    end
    short_two = 4'd4 - edit_two;
  end

  always_comb begin
    setup_frame.tclass = setup_q.tclass;
    setup_frame.etype_pos = 5'd12 + (out_tagged ? 5'd4 : 5'd0) + (rtag_out ? 5'd6 : 5'd0);
    setup_frame.in_port = setup_q.desc.in_port;
  end

  // Length fields by slot
  localparam int SLOT_W = $clog2(INFO_DEPTH);

  logic rd_cut_q;
  logic cut_end_valid;
  gg_len_t cut_end_len;
  logic [CELL_CNT_W-1:0] cut_end_cells;
  logic cut_end_error;
  logic len_pop;
  logic start_release;
  logic frame_pop;
  logic unpack_valid;
  gg_tx_size_t unpack_size;
  gg_tx_size_t start_size;
  gg_tx_size_t head_size;
  logic [SLOT_W-1:0] read_slot;
  logic [SLOT_W-1:0] head_slot;

  gg_tx_size #(
      .INFO_DEPTH(INFO_DEPTH)
  ) u_size (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_active     (rd_active_q),
      .setup_push    (setup_push),
      .setup_cut     (setup_cut),
      .setup_open    (setup_open),
      .setup_len     (setup_len),
      .setup_cells   (setup_q.desc.cell_cnt),
      .setup_error   (setup_q.desc.error),
      .setup_skip    (skip_units),
      .setup_tags    (tag_units),
      .setup_rtag_add(rtag_send && !setup_q.desc.rtag_stored),
      .max_frame_len (csr_tx_cfg.max_frame_len),
      .tpb           (txsel_tx_tpb),
      .end_valid     (cut_end_valid),
      .end_len       (cut_end_len),
      .end_cells     (cut_end_cells),
      .end_error     (cut_end_error),
      .unpack_pop    (len_pop),
      .start_release (start_release),
      .frame_pop     (frame_pop),
      .rd_cut        (rd_cut_q),
      .unpack_valid  (unpack_valid),
      .unpack_size   (unpack_size),
      .start_size    (start_size),
      .head_size     (head_size),
      .read_slot     (read_slot),
      .head_slot     (head_slot)
  );

  // Cell reads
  logic [CELL_CNT_W-1:0] rd_index_q;
  logic [CELL_CNT_W-1:0] cut_written;
  logic [LEN_W-1:0] rd_granted_q;
  logic [WCNT_W-1:0] inflight_q;
  logic [WCNT_W-1:0] word_count;
  logic rd_open_q;
  logic rd_grant;
  logic word_discard;
  logic word_pop;
  logic word_empty;
  logic word_full;
  gg_word_t word_head;

  gg_tx_read #(
      .FIFO_WORDS  (FIFO_WORDS),
      .URGENT_WORDS(URGENT_WORDS)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .setup_push      (setup_push),
      .setup_head      (setup_q.head_cell),
      .setup_cells     (setup_q.desc.cell_cnt),
      .setup_len       (setup_len),
      .setup_copies    (setup_q.desc.copies),
      .setup_port      (setup_q.desc.in_port),
      .setup_open      (setup_open),
      .rd_cut          (rd_cut_q),
      .cut_end_valid   (cut_end_valid),
      .cut_end_len     (cut_end_len),
      .cut_end_cells   (cut_end_cells),
      .cut_written     (cut_written),
      .word_count      (word_count),
      .tx_bm_rd_req    (tx_bm_rd_req),
      .tx_bm_rd        (tx_bm_rd),
      .bm_tx_rd_gnt    (bm_tx_rd_gnt),
      .bm_tx_rd_valid  (bm_tx_rd_valid),
      .bm_tx_link_valid(bm_tx_link_valid),
      .bm_tx_link      (bm_tx_link),
      .rd_active_q     (rd_active_q),
      .rd_open_q       (rd_open_q),
      .rd_index_q      (rd_index_q),
      .rd_granted_q    (rd_granted_q),
      .rd_grant        (rd_grant),
      .inflight_q      (inflight_q),
      .word_discard    (word_discard)
  );

  // Frontier and end of an open copy
  logic cut_open;
  logic cut_ready;
  logic cut_quarter;

  assign cut_quarter = csr_cut_cfg.rate_quarter[PORT_ID][setup_q.desc.in_port];

  if (EN_CUT) begin : g_cut
    gg_tx_cut #(
        .NUM_SRC(NUM_SRC),
        .BOUND  (CUT_BOUND)
    ) u_cut (
        .clk           (clk),
        .rst_n         (rst_n),
        .now_ext       (now_ext),
        .load          (setup_push),
        .load_open     (setup_open),
        .load_head     (setup_q.head_cell),
        .load_port     (setup_q.desc.in_port),
        .load_quarter  (cut_quarter),
        .tpb           (txsel_tx_tpb),
        .rx_tx_frontier(rx_tx_frontier),
        .cut_end_valid (qm_tx_cut_end_valid),
        .cut_end       (qm_tx_cut_end),
        .granted       (rd_index_q),
        .open          (cut_open),
        .written       (cut_written),
        .ready         (cut_ready),
        .end_valid     (cut_end_valid),
        .end_len       (cut_end_len),
        .end_cells     (cut_end_cells),
        .end_error     (cut_end_error)
    );
  end else begin : g_no_cut
    logic unused_cut;

    assign unused_cut = ^{csr_cut_cfg, rx_tx_frontier, qm_tx_cut_end_valid, qm_tx_cut_end,
                          cut_quarter};
    assign cut_open = 1'b0;
    assign cut_ready = 1'b0;
    assign cut_written = '0;
    assign cut_end_valid = 1'b0;
    assign cut_end_len = '0;
    assign cut_end_cells = '0;
    assign cut_end_error = 1'b0;
  end

  // Word FIFO
  gg_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(FIFO_WORDS)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (bm_tx_rd_valid && !word_discard),
      .push_data(bm_tx_rd_data),
      .full     (word_full),
      .pop      (word_pop),
      .pop_data (word_head),
      .empty    (word_empty),
      .count    (word_count)
  );

  // Frame records for the unpack, edit and MAC stages
  localparam int INFO_CNT_W = $clog2(INFO_DEPTH + 1);

  logic [INFO_CNT_W-1:0] edit_count;
  logic [INFO_CNT_W-1:0] frame_count;
  logic edit_pop;
  logic edit_empty;
  gg_edit_t edit_head;
  logic frame_empty;
  gg_tx_frame_t frame_head;

  gg_fifo #(
      .WIDTH($bits(gg_edit_t)),
      .DEPTH(INFO_DEPTH)
  ) u_edit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (setup_push),
      .push_data(setup_edit),
      .full     (edit_full),
      .pop      (edit_pop),
      .pop_data (edit_head),
      .empty    (edit_empty),
      .count    (edit_count)
  );

  gg_fifo #(
      .WIDTH($bits(gg_tx_frame_t)),
      .DEPTH(INFO_DEPTH)
  ) u_frame_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (setup_push),
      .push_data(setup_frame),
      .full     (frame_full),
      .pop      (frame_pop),
      .pop_data (frame_head),
      .empty    (frame_empty),
      .count    (frame_count)
  );

  // Unpack and tag edit
  logic beat_valid;
  logic beat_ready;
  logic [BEAT_W-1:0] beat_data;
  logic [1:0] beat_index;
  logic beat_last;
  logic [2:0] beat_units;
  logic start_ok;
  logic out_first;
  logic out_valid;
  logic out_ready;
  logic [BEAT_W-1:0] out_data;
  logic [KEEP_W-1:0] out_keep;
  logic out_last;
  logic drain_q;
  logic in_frame_q;
  logic cut_frame;
  logic end_hold;
  logic end_show;

  // A dropped copy drains through the output register at one beat per cycle
  // and never shows on the MAC side. A cut-through copy that must end early
  // stops the output register and sends one beat of its own with tlast and
  // tuser, then drains the rest of its frame the same way.
  assign cut_frame = EN_CUT && in_frame_q && !drain_q && head_size.cut;
  assign end_hold  = cut_frame && (head_size.error || !out_valid);
  assign end_show  = cut_frame && !out_valid;

  assign m_tvalid  = (out_valid && !drain_q) || end_show;
  assign m_tdata   = end_show ? '0 : out_data;
  assign m_tkeep   = end_show ? '1 : out_keep;
  assign m_tlast   = end_show || out_last;
  assign m_tuser   = end_show;
  assign out_ready = (m_tready && !end_show) || drain_q;

  gg_tx_unpack u_unpack (
      .clk        (clk),
      .rst_n      (rst_n),
      .word_valid (!word_empty),
      .word_data  (word_head),
      .word_pop   (word_pop),
      .frame_valid(unpack_valid),
      .frame_len  (unpack_size.len),
      .frame_pop  (len_pop),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .beat_index (beat_index),
      .beat_last  (beat_last),
      .beat_units (beat_units)
  );

  gg_tx_vlan u_vlan (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .beat_index   (beat_index),
      .beat_last    (beat_last),
      .beat_units   (beat_units),
      .edit_valid   (!edit_empty),
      .edit         (edit_head),
      .edit_pop     (edit_pop),
      .start_ok     (start_ok),
      .hold         (end_hold),
      .last_keep    (head_size.last_keep),
      .start_release(start_release),
      .m_tvalid     (out_valid),
      .m_tready     (out_ready),
      .m_tdata      (out_data),
      .m_tkeep      (out_keep),
      .m_tlast      (out_last),
      .out_first    (out_first)
  );

  assign m_tid = frame_head.in_port;

  // Start window
  logic start_valid_q;
  gg_start_t start_q;
  gg_start_t start_next;
  logic start_write;
  logic time_ok_q;
  logic late_q;
  logic data_ok;
  logic start_flush;
  logic miss;

  assign start_write = txsel_tx_start_valid;
  assign start_next = start_write ?
      '{
          not_before: txsel_tx_start_time,
          bounded: txsel_tx_start_bounded,
          latest: txsel_tx_start_latest,
          drop: txsel_tx_start_drop
      }
      : start_q;
  // An open copy waits for the start rule instead of the words read, and a
  // copy of an errored frame that has not started is flushed.
  assign data_ok = start_size.open ? cut_ready :
      (!rd_active_q || rd_granted_q >= LEN_W'(START_WORDS));
  assign start_flush = start_size.cut && start_size.error;
  assign start_ok = init_done && start_valid_q && !start_write &&
      (start_q.drop || start_flush || (time_ok_q && !late_q && data_ok));
  assign miss = start_valid_q && !start_q.drop && late_q && !start_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
      start_q       <= '0;
      time_ok_q     <= 1'b0;
      late_q        <= 1'b0;
    end else begin
      if (start_write) begin
        start_valid_q <= 1'b1;
        start_q       <= start_next;
      end else if (start_release) begin
        start_valid_q <= 1'b0;
      end else if (miss) begin
        start_q.drop <= 1'b1;
      end
      time_ok_q <= !gg_etime_after(start_next.not_before, now_ext);
      late_q    <= start_next.bounded && gg_etime_after(now_ext + LATE_MARGIN, start_next.latest);
    end
  end

  // The selector commits nothing behind an open copy, so it always judges
  // from the real end of the frame ahead
  assign tx_txsel_ready = init_done && !start_valid_q && !cut_open;


  // Frame on the wire, or a drain
  logic first_accept;
  logic last_accept;
  logic drain_first;
  logic end_accept;
  logic busy_q;
  gg_class_t busy_class_q;
  gg_etime_t busy_end_q;
  gg_etime_t busy_start_q;
  logic busy_open_q;
  logic end_apply_q;
  logic [SLOT_W-1:0] end_slot_q;
  gg_drain_e drain_cause_q;
  gg_time_t drain_time;
  gg_time_t end_tail;
  logic [LEN_W:0] drain_bytes;

  assign first_accept = out_valid && !drain_q && m_tready && out_first;
  assign last_accept = out_valid && out_ready && out_last;
  assign drain_first = out_valid && drain_q && out_first;
  assign end_accept = end_show && m_tready;
  assign frame_pop = last_accept;
  assign tx_txsel_started = first_accept;
  assign tx_txsel_dropped = drain_first;
  assign drain_bytes = (LEN_W + 1)'(head_size.out_len) + (LEN_W + 1)'(7);
  assign drain_time = TIME_W'(drain_bytes[LEN_W:3] + (LEN_W - 2)'(DRAIN_EXTRA_BEATS)) * DRAIN_BEAT;
  // The wire is free once the early end beat, the FCS and the gap have gone
  assign end_tail = (TIME_W'(txsel_tx_tpb) << 4) + (TIME_W'(txsel_tx_tpb) << 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q       <= 1'b0;
      drain_cause_q <= DRAIN_DROP;
    end else if (start_release) begin
      drain_q       <= start_q.drop || start_flush;
      drain_cause_q <= start_q.drop ? DRAIN_DROP : DRAIN_FLUSH;
    end else if (end_accept) begin
      drain_q       <= 1'b1;
      drain_cause_q <= head_size.error ? DRAIN_ERROR : DRAIN_UNDERRUN;
    end else if (last_accept) begin
      drain_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_apply_q <= 1'b0;
      end_slot_q  <= '0;
    end else begin
      end_apply_q <= cut_end_valid;
      end_slot_q  <= read_slot;
    end
  end

  // A copy that starts open shows the longest frame until its end is known,
  // and an early end shows the wire free after its last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      busy_q       <= 1'b0;
      busy_class_q <= '0;
      busy_end_q   <= '0;
      busy_start_q <= '0;
      busy_open_q  <= 1'b0;
    end else begin
      if (first_accept || drain_first) begin
        in_frame_q   <= !last_accept;
        busy_q       <= 1'b1;
        busy_class_q <= frame_head.tclass;
        busy_end_q   <= now_ext + ETIME_W'(drain_first ? drain_time : head_size.duration);
        busy_start_q <= now_ext;
        busy_open_q  <= head_size.open;
      end else begin
        if (last_accept) begin
          in_frame_q <= 1'b0;
        end
        if (end_accept) begin
          busy_end_q  <= now_ext + ETIME_W'(end_tail);
          busy_open_q <= 1'b0;
        end else if (end_apply_q && busy_open_q && end_slot_q == head_slot) begin
          busy_end_q  <= busy_start_q + ETIME_W'(drain_q ? drain_time : head_size.duration);
          busy_open_q <= 1'b0;
        end
        if (busy_q && !in_frame_q && !gg_etime_after(busy_end_q, now_ext)) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  assign tx_txsel_busy = busy_q;
  assign tx_txsel_busy_class = busy_class_q;
  assign tx_txsel_busy_end = busy_end_q;

  // Egress timestamp and PTP parse
  logic accept;
  logic ts_event;
  gg_ts_evt_t ts_stamp;

  assign accept = m_tvalid && m_tready;

  gg_tx_stamp u_stamp (
      .clk         (clk),
      .rst_n       (rst_n),
      .etype_pos   (frame_head.etype_pos),
      .first_accept(first_accept),
      .accept      (accept),
      .last        (m_tlast),
      .data        (m_tdata),
      .tb_ptp_now  (tb_ptp_now),
      .event_frame (ts_event),
      .stamp       (ts_stamp)
  );

  // Frame end records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_qm_release_valid  <= 1'b0;
      tx_qm_release        <= '0;
      tx_csr_evt_valid     <= 1'b0;
      tx_csr_evt_len       <= '0;
      tx_csr_drop_valid    <= 1'b0;
      tx_csr_drop_len      <= '0;
      tx_tb_ts_valid       <= 1'b0;
      tx_tb_ts             <= '0;
      tx_csr_cut_evt_valid <= 1'b0;
      tx_csr_cut_evt       <= CUT_EVT_SENT;
    end else begin
      tx_qm_release_valid <= last_accept;
      tx_csr_evt_valid <= last_accept && !drain_q;
      tx_csr_drop_valid <= last_accept && drain_q && drain_cause_q == DRAIN_DROP;
      tx_csr_cut_evt_valid <= last_accept && head_size.cut &&
          !(drain_q && drain_cause_q == DRAIN_DROP);
      tx_tb_ts_valid <= last_accept && !drain_q && ts_event;
      if (last_accept) begin
        tx_qm_release   <= '{tclass: frame_head.tclass, cell_cnt: head_size.cell_cnt};
        tx_csr_evt_len  <= head_size.out_len;
        tx_csr_drop_len <= head_size.drop_len;
        if (!drain_q) begin
          tx_csr_cut_evt <= CUT_EVT_SENT;
        end else if (drain_cause_q == DRAIN_FLUSH) begin
          tx_csr_cut_evt <= CUT_EVT_FLUSH;
        end else if (drain_cause_q == DRAIN_UNDERRUN) begin
          tx_csr_cut_evt <= CUT_EVT_UNDERRUN;
        end else begin
          tx_csr_cut_evt <= CUT_EVT_ERROR;
        end
        tx_tb_ts <= ts_stamp;
      end
    end
  end

  // Status for the bound checker, and port fields that other units decode
  logic unused_status;
  assign unused_status = ^{copy_full, copy_count, word_full, edit_count, frame_count,
                           csr_cut_cfg, unpack_size, start_size, head_size,
                           drain_bytes[2:0],
                           frame_empty, port_out_wr.reserved,
                           csr_tx_cfg.age_period, csr_tx_cfg.time_incr, csr_tx_cfg.ptp_incr,
                           port_out_wr.tx_enable, port_out_wr.prio_to_class,
                           port_out_wr.rate_mbps};

endmodule
