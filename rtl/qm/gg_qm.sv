// Queue manager. Frames from the ingress pipeline wait in a credited input
// queue, then every destination port's copy is admitted or refused in one
// cycle, the descriptor is written at the head cell and the admitted copies
// are queued one per cycle. Dropped frames, and frames with no admitted copy,
// go to the buffer's discard walker. Dequeues hand the copy with its
// descriptor to the transmit unit of the dequeuing source, which is a port's
// express channel or the preemptable channel of a preemption port. A
// cut-through frame is queued from its header item at the bound cell count,
// and its EOF record completes the descriptor, returns the difference,
// broadcasts the end and then drops the head cell's extra reference.
module gg_qm
  import gg_pkg::*;
  import gg_qm_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_CELLS = 4096,
    parameter int NUM_SRC = NUM_PORTS,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0,
    parameter bit EN_CUT = 1'b1
) (
    input  logic                   clk,
    // The bound checker samples the reset for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic                   qm_init_done,
    input  gg_time_t               tb_now,
    input  logic     [EPOCH_W-1:0] tb_epoch,
    // Only the maximum frame length is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gg_cfg_t                csr_qm_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   csr_dcmd_valid,
    input  gg_cmd_t                csr_dcmd,
    output gg_rsp_t                qm_csr_rsp,

    // Only frame items are used, and of those not the parsed header
    /* verilator lint_off UNUSEDSIGNAL */
    input  gg_item_t ats_qm_item,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     qm_psfp_credit,

    output logic                qm_bm_disc_valid,
    input  logic                bm_qm_disc_ready,
    output gg_disc_t            qm_bm_disc,
    input  logic     [CELL_W:0] bm_qm_free_cells,

    output gg_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] qm_txsel_head,
    input  logic     [  NUM_SRC-1:0]                  txsel_qm_deq_valid,
    input  gg_deq_t  [  NUM_SRC-1:0]                  txsel_qm_deq,

    output logic        [NUM_SRC-1:0] qm_tx_copy_valid,
    output gg_copy_t    [NUM_SRC-1:0] qm_tx_copy,
    input  logic        [NUM_SRC-1:0] tx_qm_release_valid,
    input  gg_release_t [NUM_SRC-1:0] tx_qm_release,

    output logic                       qm_csr_in_evt_valid,
    output gg_in_evt_t                 qm_csr_in_evt,
    output logic       [NUM_PORTS-1:0] qm_csr_drop_valid,
    output gg_len_t                    qm_csr_drop_len,

    output logic        qm_tx_cut_end_valid,
    output gg_cut_end_t qm_tx_cut_end
);

  localparam int POOL = 2 * NUM_CELLS;
  localparam int CELL_IDX_W = $clog2(NUM_CELLS);
  localparam int INIT_CYCLES = gg_init_cycles(NUM_CELLS);
  localparam int INIT_W = $clog2(INIT_CYCLES + 1);
  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int SRC_IDX_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam int INQ_W = $bits(qm_frame_t);
  localparam int INQ_LO_W = INQ_W / 2;
  localparam int INQ_HI_W = INQ_W - INQ_LO_W;

  // Configuration
  logic [NUM_PORTS-1:0][NUM_CLASSES*CLASS_W-1:0] cfg_prio_to_class;
  logic [NUM_PORTS*NUM_CLASSES-1:0][SQ_W-1:0] cfg_sq_map;
  qm_admit_t [NUM_PORTS-1:0] cfg_admit;

  // Input queue
  qm_frame_t in_frame;
  logic in_is_frame;
  logic inq_push;
  logic inq_pop;
  logic inq_full;
  logic inq_empty;
  qm_frame_t inq_head;
  logic [INQ_W-1:0] inq_push_data;
  logic [INQ_W-1:0] inq_pop_data;
  // Credits bound the queue depth, and the upper half mirrors the lower one
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QM_IN_CREDITS+1)-1:0] inq_count;
  logic [$clog2(QM_IN_CREDITS+1)-1:0] inq_hi_count;
  logic inq_hi_full;
  logic inq_hi_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode stage
  logic s1_valid_q;
  // The raw E is replaced by its extended form at load
  /* verilator lint_off UNUSEDSIGNAL */
  qm_frame_t s1_frame_q;
  /* verilator lint_on UNUSEDSIGNAL */
  gg_etime_t s1_elig_q;
  gg_class_t [NUM_PORTS-1:0] s1_class_q;
  logic [SQ_W-1:0] s1_sq_q;
  logic [SQ_W-1:0] s1_src_sq;
  logic s1_load;
  qm_frame_t s1_src;
  logic [CELL_CNT_W-1:0] s1_src_cells;
  logic [CELL_CNT_W-1:0] s1_cells_q;
  gg_len_t s1_len_q;

  // Cut-through
  logic [CELL_CNT_W-1:0] cut_cells_q;
  gg_len_t cut_len_q;
  logic s1_skip;
  logic s1_cut_start;
  logic s1_cut_end;
  logic cut_active;
  // The kept head cell and the discard kind are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  qm_cut_t cut_state;
  logic disc_extra_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] cut_open_valid;
  gg_cell_t [NUM_PORTS-1:0] cut_open_cell;
  logic cut_return_valid;
  logic [CELL_CNT_FULL_W-1:0] cut_return_cells;
  logic s2_end_q;

  // Admission stage
  logic s1_forward;
  logic [NUM_PORTS-1:0] s1_dst;
  logic [NUM_PORTS-1:0] s1_admitted;
  logic [NUM_PORTS-1:0] s1_refused;
  logic [COPY_W-1:0] s1_copies;
  logic s1_fire;
  logic s1_to_disc;
  logic s1_to_queues;
  logic disc_free;
  gg_desc_t s1_desc;
  logic s1_desc_write;
  logic s2_desc_valid_q;
  logic [CELL_IDX_W-1:0] s2_desc_cell_q;
  gg_desc_t s2_desc_q;

  // Replication
  logic [NUM_PORTS-1:0] r_remaining_q;
  logic [NUM_PORTS-1:0] r_pick_q;
  gg_class_t [NUM_PORTS-1:0] r_class_q;
  logic [SQ_W-1:0] r_sq_q;
  qm_rec_t r_rec_q;
  logic [NUM_PORTS-1:0] r_grow_q;
  qm_rec_t r_enq_rec;
  logic [NUM_PORTS-1:0] r_pick;
  logic [PORT_IDX_W-1:0] r_pick_index;
  gg_class_t r_pick_class;
  logic r_enq;
  logic r_ready;
  logic alloc_avail;
  qm_entry_t alloc_entry;

  // Dequeue
  logic grant_any;
  logic grant_valid;
  logic [SRC_IDX_W-1:0] grant_source;
  gg_port_t grant_port;
  gg_class_t grant_class;
  gg_cell_t grant_cell;
  qm_entry_t grant_entry;
  logic g1_valid_q;
  logic [SRC_IDX_W-1:0] g1_src_q;
  gg_class_t g1_class_q;
  gg_cell_t g1_cell_q;
  gg_desc_t desc_rd_data;
  gg_desc_t g1_desc;
  logic [NUM_SRC-1:0] copy_valid_q;
  gg_copy_t copy_q;

  // Counts seen by the checker
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_FULL_W-1:0] port_cells;
  logic [NUM_PORTS-1:0][ENTRY_W:0] port_entries;
  logic [ENTRY_W:0] used_entries;
  logic [ENTRY_W:0] free_entries;

  logic [INIT_W-1:0] init_count_q;
  logic init_done_q;

  if (NUM_SRC != NUM_PORTS && NUM_SRC != NUM_PORTS + gg_pmac_count(
          PMAC_PORTS
      )) begin : g_bad_sources
    $fatal(1, "NUM_SRC %0d: NUM_PORTS or NUM_PORTS plus the preemption ports", NUM_SRC);
  end

  gg_qm_cfg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_dcmd_valid   (csr_dcmd_valid),
      .csr_dcmd         (csr_dcmd),
      .qm_csr_rsp       (qm_csr_rsp),
      .cfg_prio_to_class(cfg_prio_to_class),
      .cfg_sq_map       (cfg_sq_map),
      .cfg_admit        (cfg_admit)
  );

  // Frame fields of the incoming item
  always_comb begin
    in_frame.in_port = ats_qm_item.eof.port;
    in_frame.head_cell = ats_qm_item.eof.head_cell;
    in_frame.tail_cell = ats_qm_item.eof.tail_cell;
    in_frame.cell_cnt = ats_qm_item.eof.cell_cnt;
    in_frame.len = ats_qm_item.eof.len;
    in_frame.drop = ats_qm_item.eof.drop;
    in_frame.vlan_tagged = ats_qm_item.eof.hdr.vlan_tagged;
    in_frame.stream_hit = ats_qm_item.fwd.stream_hit;
    in_frame.stream = ats_qm_item.fwd.stream;
    in_frame.dst_mask = ats_qm_item.fwd.dst_mask;
    in_frame.untag_mask = ats_qm_item.fwd.untag_mask;
    in_frame.vid = ats_qm_item.fwd.vid;
    in_frame.rx_prio = ats_qm_item.fwd.rx_prio;
    in_frame.prio = ats_qm_item.fwd.prio;
    in_frame.color = ats_qm_item.fwd.color;
    in_frame.elig = ats_qm_item.fwd.elig;
    in_frame.frer_en = ats_qm_item.fwd.frer_en;
    in_frame.rtag_stored = ats_qm_item.eof.hdr.rtag;
    in_frame.seq_valid = ats_qm_item.fwd.seq_valid;
    in_frame.seq = ats_qm_item.fwd.seq;
    in_frame.encode_mask = ats_qm_item.fwd.encode_mask;
    in_frame.sq_en = ats_qm_item.fwd.sq_en;
    in_frame.sq = ats_qm_item.fwd.sq;
    in_frame.pmac = ats_qm_item.eof.pmac;
    in_frame.header = ats_qm_item.eof.header;
    in_frame.cut = EN_CUT && ats_qm_item.fwd.cut;
    in_frame.announced = ats_qm_item.eof.announced;
  end

  // Admission bound and queued length of a cut-through copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_cells_q <= '0;
      cut_len_q   <= '0;
    end else begin
      cut_cells_q <= gg_cut_bound_cells(csr_qm_cfg.max_frame_len);
      cut_len_q   <= csr_qm_cfg.max_frame_len + LEN_W'(CUT_TAG_GROWTH);
    end
  end

  // Input queue, bypassed when empty. Header items take it too, so that each
  // returns its credit in order.
  assign in_is_frame = ats_qm_item.kind == ITEM_FRAME;
  assign s1_load = (!s1_valid_q || s1_fire) && (!inq_empty || in_is_frame);
  assign inq_pop = s1_load && !inq_empty;
  assign inq_push = in_is_frame && !(s1_load && inq_empty);
  assign s1_src = inq_empty ? in_frame : inq_head;

  // The queue is kept as two flop arrays, each within the synthesis limit
  // for inferred memories, that push and pop together.
  assign inq_push_data = in_frame;

  gg_fifo #(
      .WIDTH(INQ_LO_W),
      .DEPTH(QM_IN_CREDITS)
  ) u_inq_lo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (inq_push),
      .push_data(inq_push_data[INQ_LO_W-1:0]),
      .full     (inq_full),
      .pop      (inq_pop),
      .pop_data (inq_pop_data[INQ_LO_W-1:0]),
      .empty    (inq_empty),
      .count    (inq_count)
  );

  gg_fifo #(
      .WIDTH(INQ_HI_W),
      .DEPTH(QM_IN_CREDITS)
  ) u_inq_hi (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (inq_push),
      .push_data(inq_push_data[INQ_W-1:INQ_LO_W]),
      .full     (inq_hi_full),
      .pop      (inq_pop),
      .pop_data (inq_pop_data[INQ_W-1:INQ_LO_W]),
      .empty    (inq_hi_empty),
      .count    (inq_hi_count)
  );

  assign inq_head = qm_frame_t'(inq_pop_data);

  // Shaped queue of the ingress port and received priority, selected by
  // compare because the port field can pass NUM_PORTS. A recovery function's
  // own queue replaces the map's choice.
  always_comb begin
    s1_src_sq = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (s1_src.in_port == gg_port_t'(p)) begin
        s1_src_sq = cfg_sq_map[p*NUM_CLASSES+int'(s1_src.rx_prio)];
      end
    end
    if (s1_src.sq_en) begin
      s1_src_sq = s1_src.sq;
    end
  end

  assign s1_src_cells = (s1_src.header && s1_src.cut) ? cut_cells_q : s1_src.cell_cnt;

  // Class, shaped queue and extended E
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (!s1_valid_q || s1_fire) begin
      s1_valid_q <= s1_load;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s1_frame_q <= s1_src;
      s1_elig_q <= qm_extend(s1_src.elig, tb_now, tb_epoch);
      s1_sq_q <= s1_src_sq;
      s1_cells_q <= s1_src_cells;
      s1_len_q <= (s1_src.header && s1_src.cut) ? cut_len_q : s1_src.len;
      for (int p = 0; p < NUM_PORTS; p++) begin
        s1_class_q[p] <= cfg_prio_to_class[p][s1_src.prio*CLASS_W+:CLASS_W];
      end
    end
  end

  // Item kinds. A header item that is not cut through only returns its
  // credit. An EOF record finishes a cut-through frame only when its
  // interface holds one, else it is admitted as any frame.
  assign s1_skip = s1_frame_q.header && !s1_frame_q.cut;
  assign s1_cut_start = s1_frame_q.header && s1_frame_q.cut;
  assign s1_cut_end = !s1_frame_q.header && s1_frame_q.cut && !s1_frame_q.pmac && cut_active;

  if (EN_CUT) begin : g_cut
    gg_qm_cut #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_CELLS(NUM_CELLS)
    ) u_cut (
        .clk                (clk),
        .rst_n              (rst_n),
        .start_valid        (s1_fire && s1_cut_start && s1_to_queues),
        .start_port         (s1_frame_q.in_port),
        .start_head_cell    (s1_frame_q.head_cell),
        .start_copies       (s1_copies),
        .start_admitted     (s1_admitted),
        .start_refused      (s1_refused),
        .start_class        (s1_class_q),
        .start_cells        (s1_cells_q),
        .end_valid          (s1_fire && s1_cut_end),
        .query_port         (s1_frame_q.in_port),
        .query_active       (cut_active),
        .query_state        (cut_state),
        .write_valid        (s2_desc_valid_q && s2_end_q),
        .write_cell         (s2_desc_cell_q),
        .write_desc         (s2_desc_q),
        .open_valid         (cut_open_valid),
        .open_cell          (cut_open_cell),
        .read_cell          (g1_cell_q),
        .read_desc          (desc_rd_data),
        .read_done_desc     (g1_desc),
        .qm_tx_cut_end_valid(qm_tx_cut_end_valid),
        .qm_tx_cut_end      (qm_tx_cut_end)
    );
  end else begin : g_no_cut
    assign cut_active = 1'b0;
    assign cut_state = '0;
    assign cut_open_valid = '0;
    assign cut_open_cell = '0;
    assign g1_desc = desc_rd_data;
    assign qm_tx_cut_end_valid = 1'b0;
    assign qm_tx_cut_end = '0;
  end

  // The end of a cut-through frame gives back what each admitted copy took
  // above its real cell count. The difference wraps when the real count is
  // higher, so the count still comes out exact.
  assign cut_return_valid = s1_fire && s1_cut_end;
  assign cut_return_cells = CELL_CNT_FULL_W'(cut_state.cells) -
      CELL_CNT_FULL_W'(s1_frame_q.cell_cnt);

  // Egress admission
  assign s1_forward = s1_frame_q.drop == DROP_NONE;
  assign s1_dst = s1_frame_q.dst_mask[NUM_PORTS-1:0];

  gg_qm_admit #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_CELLS (NUM_CELLS),
      .NUM_SRC   (NUM_SRC),
      .PMAC_PORTS(PMAC_PORTS)
  ) u_admit (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_admit          (cfg_admit),
      .bm_qm_free_cells   (bm_qm_free_cells),
      .frame_valid        (s1_valid_q && s1_forward && !s1_skip && !s1_cut_end),
      .frame_dst          (s1_dst),
      .frame_class        (s1_class_q),
      .frame_cells        (s1_cells_q),
      .frame_cells_next   (s1_load ? s1_src_cells : s1_cells_q),
      .frame_commit       (s1_fire),
      .frame_admitted     (s1_admitted),
      .frame_copies       (s1_copies),
      .return_valid       (cut_return_valid),
      .return_ports       (cut_state.admitted[NUM_PORTS-1:0]),
      .return_class       (cut_state.tclass[NUM_PORTS-1:0]),
      .return_cells       (cut_return_cells),
      .tx_qm_release_valid(tx_qm_release_valid),
      .tx_qm_release      (tx_qm_release),
      .entry_release_valid(grant_valid),
      .entry_release_port (grant_port),
      .port_cells         (port_cells),
      .port_entries       (port_entries),
      .used_entries       (used_entries)
  );

  // A frame leaves the decode stage only when both the replicator and the
  // discard output can take it, so the stall does not wait on the admission
  // result. No item passes in the cycle of a counter event, to keep counter
  // events two cycles apart. A header item never discards, so it does not
  // wait for the walker and a cut-through start is not held up by discards.
  assign disc_free = !qm_bm_disc_valid || bm_qm_disc_ready;
  assign s1_fire = s1_valid_q && r_ready && (disc_free || s1_frame_q.header) &&
      !qm_csr_in_evt_valid;
  assign s1_refused = s1_dst & ~s1_admitted;
  assign s1_to_queues = s1_admitted != '0;
  assign s1_to_disc = !s1_to_queues && !s1_frame_q.header && !s1_cut_end &&
      s1_frame_q.cell_cnt != '0;
  assign s1_desc_write = s1_to_queues || s1_cut_end;

  // Descriptor
  always_comb begin
    s1_desc.tail_cell = s1_frame_q.tail_cell;
    s1_desc.cell_cnt = s1_frame_q.cell_cnt;
    s1_desc.len = s1_frame_q.len;
    s1_desc.elig = s1_elig_q;
    s1_desc.copies = s1_cut_end ? cut_state.copies : s1_copies;
    s1_desc.in_port = s1_frame_q.in_port;
    s1_desc.vid = s1_frame_q.vid;
    s1_desc.rx_prio = s1_frame_q.rx_prio;
    s1_desc.prio = s1_frame_q.prio;
    s1_desc.vlan_tagged = s1_frame_q.vlan_tagged;
    s1_desc.color = s1_frame_q.color;
    s1_desc.untag_mask = s1_frame_q.untag_mask;
    s1_desc.frer_en = s1_frame_q.frer_en;
    s1_desc.rtag_stored = s1_frame_q.rtag_stored;
    s1_desc.seq_valid = s1_frame_q.seq_valid;
    s1_desc.seq = s1_frame_q.seq;
    s1_desc.encode_mask = s1_frame_q.encode_mask;
    s1_desc.cut = s1_cut_start || s1_cut_end;
    s1_desc.pending = s1_cut_start;
    s1_desc.error = s1_cut_end && !s1_forward;
  end

  // Write the descriptor one cycle after admission. The copy count is the
  // admission sum, and each bit of the tiled RAM's write data has over 30
  // macro pins. The earliest grant of the frame comes three cycles later. The
  // end of a cut-through frame rewrites its descriptor in the same way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_desc_valid_q <= 1'b0;
      s2_end_q <= 1'b0;
    end else begin
      s2_desc_valid_q <= s1_fire && s1_desc_write;
      s2_end_q <= s1_fire && s1_cut_end;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_fire && s1_desc_write) begin
      s2_desc_cell_q <= s1_frame_q.head_cell[CELL_IDX_W-1:0];
      s2_desc_q <= s1_desc;
    end
  end

  gg_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(gg_desc_t))
  ) u_desc (
      .clk    (clk),
      .rd_en  (grant_any),
      .rd_addr(grant_cell[CELL_IDX_W-1:0]),
      .rd_data(desc_rd_data),
      .wr_en  (s2_desc_valid_q),
      .wr_addr(s2_desc_cell_q),
      .wr_data(s2_desc_q)
  );

  // Counter events, drops and discards
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_csr_in_evt_valid <= 1'b0;
      qm_csr_in_evt       <= '0;
      qm_csr_drop_valid   <= '0;
      qm_csr_drop_len     <= '0;
      qm_bm_disc_valid    <= 1'b0;
      qm_bm_disc          <= '0;
      disc_extra_q        <= 1'b0;
      qm_psfp_credit      <= 1'b0;
    end else begin
      qm_psfp_credit <= s1_load;
      qm_csr_in_evt_valid <= s1_fire && !s1_frame_q.header;
      if (s1_fire && !s1_frame_q.header) begin
        qm_csr_in_evt.in_port <= s1_frame_q.in_port;
        qm_csr_in_evt.len <= s1_frame_q.len;
        qm_csr_in_evt.drop <= s1_frame_q.drop;
        qm_csr_in_evt.stream_hit <= s1_frame_q.stream_hit;
        qm_csr_in_evt.stream <= s1_frame_q.stream;
        qm_csr_in_evt.color <= s1_frame_q.color;
        qm_csr_in_evt.pmac <= s1_frame_q.pmac;
        qm_csr_drop_len <= s1_frame_q.len;
      end
      if (s1_fire && s1_cut_end) begin
        qm_csr_drop_valid <= cut_state.refused[NUM_PORTS-1:0];
      end else if (s1_fire && s1_forward && !s1_frame_q.header) begin
        qm_csr_drop_valid <= s1_refused;
      end else begin
        qm_csr_drop_valid <= '0;
      end

      // The extra reference of a cut-through head cell goes in the cycle
      // after the descriptor write, which no frame can use for a discard
      // because the frame's counter event blocks the admission stage then.
      if (s1_fire && s1_to_disc) begin
        qm_bm_disc_valid <= 1'b1;
        qm_bm_disc.head_cell <= s1_frame_q.head_cell;
        qm_bm_disc.cell_cnt <= s1_frame_q.cell_cnt;
        qm_bm_disc.copies <= COPY_W'(1);
        qm_bm_disc.in_port <= s1_frame_q.in_port;
        disc_extra_q <= 1'b0;
      end else if (s2_desc_valid_q && s2_end_q) begin
        qm_bm_disc_valid <= 1'b1;
        qm_bm_disc.head_cell <= gg_cell_t'(s2_desc_cell_q);
        qm_bm_disc.cell_cnt <= CELL_CNT_W'(1);
        qm_bm_disc.copies <= s2_desc_q.copies + 1'b1;
        qm_bm_disc.in_port <= s2_desc_q.in_port;
        disc_extra_q <= 1'b1;
      end else if (bm_qm_disc_ready) begin
        qm_bm_disc_valid <= 1'b0;
      end
    end
  end

  // Replication, lowest port first. The lowest remaining port is kept in a register of its own,
  // loaded with the lowest bit of the next remaining set, because finding it in the cycle of the
  // enqueue left too little time for the head write decode.
  function automatic logic [NUM_PORTS-1:0] lowest(logic [NUM_PORTS-1:0] ports);
    return ports & (~ports + 1'b1);
  endfunction

  always_comb begin
    r_pick = r_pick_q;
    r_pick_index = '0;
    r_pick_class = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (r_pick[p]) begin
        r_pick_index = PORT_IDX_W'(p);
        r_pick_class = r_class_q[p];
      end
    end
  end

  assign r_enq   = r_remaining_q != '0 && alloc_avail;
  assign r_ready = (r_remaining_q & ~(r_enq ? r_pick : '0)) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_remaining_q <= '0;
      r_pick_q <= '0;
    end else if (s1_fire && s1_to_queues) begin
      r_remaining_q <= s1_admitted;
      r_pick_q <= lowest(s1_admitted);
    end else if (r_enq) begin
      r_remaining_q <= r_remaining_q & ~r_pick;
      r_pick_q <= lowest(r_remaining_q & ~r_pick);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_fire && s1_to_queues) begin
      r_class_q <= s1_class_q;
      r_sq_q <= s1_sq_q;
      r_rec_q.cell_index <= s1_frame_q.head_cell;
      r_rec_q.elig <= s1_elig_q;
      r_rec_q.len <= s1_len_q;
      r_rec_q.pending <= s1_cut_start;
      r_grow_q <= (s1_frame_q.frer_en && s1_frame_q.seq_valid && !s1_frame_q.rtag_stored) ?
          s1_frame_q.encode_mask[NUM_PORTS-1:0] : '0;
    end
  end

  // A copy that gains an R-TAG is queued with its length plus the tag, so
  // the selector's frame time and maximum SDU see the grown frame.
  always_comb begin
    r_enq_rec = r_rec_q;
    if ((r_pick & r_grow_q) != '0) begin
      r_enq_rec.len = r_rec_q.len + LEN_W'(RTAG_BYTES);
    end
  end

  gg_qm_freelist #(
      .POOL(POOL)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_avail(alloc_avail),
      .alloc_entry(alloc_entry),
      .alloc_take (r_enq),
      .free_valid (grant_valid),
      .free_entry (grant_entry),
      .free_count (free_entries)
  );

  gg_qm_queues #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_CELLS (NUM_CELLS),
      .NUM_SRC   (NUM_SRC),
      .PMAC_PORTS(PMAC_PORTS),
      .EN_CUT    (EN_CUT)
  ) u_queues (
      .clk               (clk),
      .rst_n             (rst_n),
      .enq_valid         (r_enq),
      .enq_port          (gg_port_t'(r_pick_index)),
      .enq_qid           (qm_qid(r_pick_class, r_sq_q)),
      .enq_entry         (alloc_entry),
      .enq_rec           (r_enq_rec),
      .txsel_qm_deq_valid(txsel_qm_deq_valid),
      .txsel_qm_deq      (txsel_qm_deq),
      .qm_txsel_head     (qm_txsel_head),
      .grant_any         (grant_any),
      .grant_valid       (grant_valid),
      .grant_source      (grant_source),
      .grant_port        (grant_port),
      .grant_class       (grant_class),
      .grant_cell        (grant_cell),
      .grant_entry       (grant_entry),
      .cut_open_valid    (cut_open_valid),
      .cut_open_cell     (cut_open_cell),
      .cut_end_valid     (qm_tx_cut_end_valid),
      .cut_end           (qm_tx_cut_end)
  );

  // Copy to the dequeuing source, two cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q   <= 1'b0;
      g1_src_q     <= '0;
      g1_class_q   <= '0;
      g1_cell_q    <= '0;
      copy_valid_q <= '0;
      copy_q       <= '0;
    end else begin
      g1_valid_q <= grant_valid;
      if (grant_valid) begin
        g1_src_q   <= grant_source;
        g1_class_q <= grant_class;
        g1_cell_q  <= grant_cell;
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        copy_valid_q[s] <= g1_valid_q && g1_src_q == SRC_IDX_W'(s);
      end
      if (g1_valid_q) begin
        copy_q.head_cell <= g1_cell_q;
        copy_q.tclass <= g1_class_q;
        copy_q.desc <= g1_desc;
      end
    end
  end

  assign qm_tx_copy_valid = copy_valid_q;
  assign qm_tx_copy = {NUM_SRC{copy_q}};

  // Initialization window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_count_q <= init_count_q + 1'b1;
      init_done_q  <= init_count_q == INIT_W'(INIT_CYCLES - 1);
    end
  end

  assign qm_init_done = init_done_q;

endmodule
