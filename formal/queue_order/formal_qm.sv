// Queue order proof harness for gg_qm
module formal_qm
  import gg_pkg::*;
  import gg_qm_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int NUM_CELLS = 16
) (
    input logic                         clk,
    input logic                         frame_valid,
    input gg_item_t                     item_free,
    input logic     [             19:0] elig_ahead,
    input logic     [              3:0] now_step,
    input logic                         cmd_valid,
    input gg_cmd_t                      cmd,
    input logic     [       CELL_W:0]   free_cells,
    input logic                         disc_ready,
    input logic     [NUM_PORTS-1:0]     deq_valid,
    input gg_deq_t  [NUM_PORTS-1:0]     deq,
    input logic     [              3:0] first,
    input logic     [              3:0] second,
    input logic     [              1:0] port
);

  localparam int CIDX_W = $clog2(NUM_CELLS);

  logic qm_init_done;

  // Tracked frames, by their order of arrival, and the egress port watched.
  // The solver picks them once and holds them.
  logic [CIDX_W-1:0] first_held_q;
  logic [CIDX_W-1:0] second_held_q;
  logic [1:0] port_held_q;
  logic held_q;

  always_ff @(posedge clk) begin
    held_q        <= qm_init_done;
    first_held_q  <= first;
    second_held_q <= second;
    port_held_q   <= port;
  end

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  gg_time_t now_q;
  logic [CIDX_W:0] seq_q;
  gg_item_t item;
  logic frame_in;
  logic cmd_in;
  logic [NUM_PORTS-1:0] deq_in;

  // Nothing is offered before initialization ends, so the state at that point
  // is known and the proof can start from it.
  assign frame_in = qm_init_done && frame_valid;
  assign cmd_in = qm_init_done && cmd_valid;
  assign deq_in = qm_init_done ? deq_valid : '0;

  logic frame_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      seq_q <= '0;
      frame_last_q <= 1'b0;
    end else if (qm_init_done) begin
      frame_last_q <= frame_in;
      now_q <= now_q + TIME_W'(now_step);
      if (frame_in) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // Each frame gets its arrival number as head cell, so head cells are unique
  always_comb begin
    item = item_free;
    item.kind = frame_in ? ITEM_FRAME : ITEM_NOP;
    item.eof.head_cell = CELL_W'(seq_q[CIDX_W-1:0]);
    item.fwd.elig = now_q + TIME_W'(elig_ahead);
    item.eof.header = 1'b0;
    item.eof.announced = 1'b0;
    item.fwd.cut = 1'b0;

    // Fields that only pass through are held at zero, and E, L and the
    // destinations are kept narrow, to keep the solver within its depth
`ifdef FORMAL
    item.eof.tail_cell = '0;
    item.eof.len = LEN_W'(item_free.eof.len[5:0]);
    item.eof.hdr = '0;
    item.fwd.stream_hit = 1'b0;
    item.fwd.stream = '0;
    item.fwd.dst_mask[MAX_PORTS-1:NUM_PORTS] = '0;
    item.fwd.untag_mask = '0;
    item.fwd.vid = '0;
    item.fwd.color = COLOR_GREEN;
    item.fwd.elig = now_q + TIME_W'(elig_ahead[7:0]);
`endif
  end

  gg_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head;
  logic qm_psfp_credit;
  logic disc_valid;
  gg_disc_t disc;
  logic [NUM_PORTS-1:0] copy_valid;
  gg_copy_t [NUM_PORTS-1:0] copy;
  logic evt_valid;
  gg_in_evt_t evt;
  logic [NUM_PORTS-1:0] drop_valid;
  gg_len_t drop_len;
  gg_rsp_t rsp;
  logic cut_end_valid;
  gg_cut_end_t cut_end;

  gg_qm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .EN_CUT   (1'b0)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .qm_init_done       (qm_init_done),
      .tb_now             (now_q),
      .tb_epoch           ('0),
      .csr_qm_cfg         ('0),
      .csr_dcmd_valid     (cmd_in),
      .csr_dcmd           (cmd),
      .qm_csr_rsp         (rsp),
      .ats_qm_item        (item),
      .qm_psfp_credit     (qm_psfp_credit),
      .qm_bm_disc_valid   (disc_valid),
      .bm_qm_disc_ready   (disc_ready),
      .qm_bm_disc         (disc),
      .bm_qm_free_cells   (free_cells),
      .qm_txsel_head      (head),
      .txsel_qm_deq_valid (deq_in),
      .txsel_qm_deq       (deq),
      .qm_tx_copy_valid   (copy_valid),
      .qm_tx_copy         (copy),
      .tx_qm_release_valid('0),
      .tx_qm_release      ('0),
      .qm_csr_in_evt_valid(evt_valid),
      .qm_csr_in_evt      (evt),
      .qm_csr_drop_valid  (drop_valid),
      .qm_csr_drop_len    (drop_len),
      .qm_tx_cut_end_valid(cut_end_valid),
      .qm_tx_cut_end      (cut_end)
  );

  // Shaped queue of each frame, from a shadow of TBL_SQ_MAP
  logic [NUM_PORTS*8-1:0][SQ_W-1:0] sq_map_q;
  logic sq_write;

  assign sq_write = cmd_in && cmd.op == CMD_WRITE && cmd.table_id == TBL_SQ_MAP &&
      cmd.index < CMD_INDEX_W'(NUM_PORTS * 8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_map_q <= '0;
    end else if (sq_write) begin
      sq_map_q[cmd.index[$clog2(NUM_PORTS*8)-1:0]] <= cmd.data[SQ_W-1:0];
    end
  end

  qm_frame_t frame;

  always_comb begin
    frame = '0;
    frame.in_port = item.eof.port;
    frame.head_cell = item.eof.head_cell;
    frame.drop = item.eof.drop;
    frame.len = item.eof.len;
    frame.dst_mask = item.fwd.dst_mask;
    frame.rx_prio = item.fwd.rx_prio;
    frame.prio = item.fwd.prio;
    frame.elig = item.fwd.elig;
  end

  logic [NUM_PORTS-1:0][PORT_QUEUES-1:0] leaf_valid;
  gg_etime_t [NUM_PORTS-1:0][PORT_QUEUES-1:0] leaf_elig;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < PORT_QUEUES; q++) begin
        leaf_valid[p][q] = dut.u_queues.head_valid_q[p][q];
        leaf_elig[p][q]  = dut.u_queues.head_q[p][q].rec.elig;
      end
    end
  end

  // Highest E a shaped queue head can carry. In the proof local time moves at
  // most 15 units a cycle and E lies at most 255 units ahead, so E stays
  // below 512 to depth 18. Simulation runs offer E up to 2^20 units ahead.
`ifdef FORMAL
  localparam int LEAF_RANGE = 512;
`else
  localparam int LEAF_RANGE = 1 << 24;
`endif

  gg_qm_shadow #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_CELLS (NUM_CELLS),
      .LEAF_RANGE(LEAF_RANGE)
  ) u_shadow (
      .clk        (clk),
      .rst_n      (rst_n),
      .first      (first),
      .second     (second),
      .port       (port),
      .frame_valid(frame_in),
      .frame      (frame),
      .frame_sq   (sq_map_q[{item.eof.port[1:0], item.fwd.rx_prio}]),
      .frame_elig ('0),
      .deq_valid  (deq_in),
      .evt_valid  (evt_valid),
      .drop_valid (drop_valid),
      .copy_valid (copy_valid),
      .copy       (copy),
      .head       (head),
      .leaf_valid (leaf_valid),
      .leaf_elig  (leaf_elig)
  );

  // Environment
  logic [NUM_PORTS-1:0][2:0] deq_age_q;
  logic [NUM_PORTS-1:0] deq_legal;
  logic frame_legal;
  logic cmd_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_age_q <= '1;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (deq_in[p]) begin
          deq_age_q[p] <= '0;
        end else if (deq_age_q[p] != '1) begin
          deq_age_q[p] <= deq_age_q[p] + 3'd1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      deq_legal[p] = !deq_in[p] || (head[p][deq[p].tclass].valid &&
          deq_age_q[p] >= 3'(QM_HEAD_LAT - 1) &&
          (deq[p].tclass != gg_class_t'(ATS_CLASS_LO) && deq[p].tclass != gg_class_t'(ATS_CLASS_HI) ||
          deq[p].shaped_queue == head[p][deq[p].tclass].shaped_queue));
    end
  end

  // At most NUM_CELLS - 1 frames, each with its own head cell and at most one
  // every two cycles; table writes only before the first frame
  assign frame_legal = !frame_in || (seq_q < (CIDX_W + 1)'(NUM_CELLS - 1) && !frame_last_q &&
      item.eof.port < PORT_W'(NUM_PORTS) && item.eof.cell_cnt != '0 &&
      item.eof.cell_cnt <= 8'd4);
  assign cmd_legal = !cmd_in || (cmd.op == CMD_WRITE && cmd.table_id == TBL_SQ_MAP &&
      seq_q == '0);

`ifdef FORMAL
  always_comb begin
    if (qm_init_done) begin
      assume (first < second);
      assume (!held_q || (first == first_held_q && second == second_held_q &&
          port == port_held_q));
      assume (free_cells <= (CELL_W + 1)'(NUM_CELLS));
      assume (frame_legal);
      assume (cmd_legal);
      assume (&deq_legal);
    end
  end
`else
  a_env: assert property (@(posedge clk) disable iff (!qm_init_done)
    first < second && free_cells <= (CELL_W + 1)'(NUM_CELLS) && frame_legal && cmd_legal &&
    &deq_legal);
`endif

endmodule
