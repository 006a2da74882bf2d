// Cell buffer. We start at most one cell op per cycle, and each op walks across the four banks
// one bank per cycle, so ops never meet on a bank. Read and walker ops update the cell's read
// count three cycles after their grant, with the counts of the two ops ahead forwarded. Cells are
// handed out from a small ready queue, filled from a never-used counter after reset and from the
// free list RAM once that counter has run out.
module gg_bm
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_SRC = NUM_PORTS,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0,
    parameter int NUM_CELLS = 4096,
    parameter bit EN_CUT = 1'b1
) (
    input  logic    clk,
    input  logic    rst_n,
    output logic    bm_init_done,
    input  logic    csr_dcmd_valid,
    input  gg_cmd_t csr_dcmd,
    output gg_rsp_t bm_csr_rsp,

    input  logic       [NUM_SRC-1:0] rx_bm_alloc_req,
    output logic       [NUM_SRC-1:0] bm_rx_alloc_gnt,
    output logic       [NUM_SRC-1:0] bm_rx_alloc_ok,
    output gg_cell_t   [NUM_SRC-1:0] bm_rx_alloc_cell,
    input  logic       [NUM_SRC-1:0] rx_bm_wr_req,
    input  gg_wr_req_t [NUM_SRC-1:0] rx_bm_wr,
    output logic       [NUM_SRC-1:0] bm_rx_wr_gnt,
    input  gg_word_t   [NUM_SRC-1:0] rx_bm_wr_data,

    input  logic       [NUM_SRC-1:0] tx_bm_rd_req,
    input  gg_rd_req_t [NUM_SRC-1:0] tx_bm_rd,
    output logic       [NUM_SRC-1:0] bm_tx_rd_gnt,
    output logic       [NUM_SRC-1:0] bm_tx_rd_valid,
    output gg_word_t   [NUM_SRC-1:0] bm_tx_rd_data,
    output logic       [NUM_SRC-1:0] bm_tx_link_valid,
    output gg_cell_t   [NUM_SRC-1:0] bm_tx_link,

    input  logic                qm_bm_disc_valid,
    output logic                bm_qm_disc_ready,
    input  gg_disc_t            qm_bm_disc,
    output logic     [CELL_W:0] bm_qm_free_cells
);

  localparam int CIDX_W = $clog2(NUM_CELLS);
  localparam int PIDX_W = $clog2(NUM_PORTS);
  localparam int SIDX_W = $clog2(NUM_SRC);
  localparam int WALKER_WAIT = BM_WALKER_WAIT;
  localparam int READY_DEPTH = 4;
  localparam int READY_CNT_W = $clog2(READY_DEPTH + 1);
  localparam int INIT_CYCLES = gg_init_cycles(NUM_CELLS);
  localparam int INIT_W = $clog2(INIT_CYCLES + 1);

  typedef enum logic [1:0] {
    OP_WRITE = 2'd0,
    OP_READ  = 2'd1,
    OP_DISC  = 2'd2
  } op_kind_e;

  typedef struct packed {
    logic valid;
    op_kind_e kind;
    logic [SIDX_W-1:0] source;
    logic [CIDX_W-1:0] cell_index;
    logic [CIDX_W-1:0] next;
    logic link_en;
    logic [WORD_CNT_W-1:0] words;
    logic [COPY_W-1:0] copies;
    gg_port_t in_port;
  } op_t;

  // Initialization
  logic [INIT_W-1:0] init_count_q;
  logic init_done_q;
  logic init_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_count_q <= init_count_q + 1'b1;
      init_done_q  <= init_count_q == INIT_W'(INIT_CYCLES - 1);
    end
  end

  assign init_clear   = !init_done_q && (init_count_q < INIT_W'(NUM_CELLS));
  assign bm_init_done = init_done_q;

  // Admission
  logic alloc_ok;
  logic ready_empty;
  logic ready_full;
  logic [CIDX_W-1:0] ready_cell;
  logic free_s3;
  logic [PIDX_W-1:0] free_port_s3;
  logic [NUM_PORTS-1:0] free_onehot_s3;

  gg_bm_admit #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SRC   (NUM_SRC),
      .PMAC_PORTS(PMAC_PORTS),
      .NUM_CELLS (NUM_CELLS)
  ) u_admit (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_dcmd_valid  (csr_dcmd_valid),
      .csr_dcmd        (csr_dcmd),
      .bm_csr_rsp      (bm_csr_rsp),
      .rx_bm_alloc_req (rx_bm_alloc_req),
      .bm_rx_alloc_gnt (bm_rx_alloc_gnt),
      .bm_rx_alloc_ok  (bm_rx_alloc_ok),
      .ready_empty     (ready_empty),
      .alloc_ok        (alloc_ok),
      .free_s3         (free_s3),
      .free_onehot_s3  (free_onehot_s3),
      .bm_qm_free_cells(bm_qm_free_cells)
  );

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      bm_rx_alloc_cell[s] = CELL_W'(ready_cell);
    end
  end

  // Ready cells and free list
  logic [CIDX_W:0] fresh_q;
  logic fresh_avail;
  logic [READY_CNT_W-1:0] ready_count;
  logic fetch_pending_q;
  logic refill_room;
  logic fresh_push;
  logic fetch;
  logic [CIDX_W-1:0] list_rd_ptr_q;
  logic [CIDX_W-1:0] list_wr_ptr_q;
  logic [CIDX_W:0] list_count_q;
  logic [CIDX_W-1:0] list_rd_data;
  logic [CIDX_W-1:0] free_cell_s3;

  function automatic logic [CIDX_W-1:0] next_ptr(logic [CIDX_W-1:0] ptr);
    return (ptr == CIDX_W'(NUM_CELLS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign fresh_avail = fresh_q != (CIDX_W + 1)'(NUM_CELLS);
  assign refill_room = (ready_count + READY_CNT_W'(fetch_pending_q)) < READY_CNT_W'(READY_DEPTH);
  assign fresh_push = refill_room && fresh_avail;
  assign fetch = refill_room && !fresh_avail && list_count_q != '0;

  gg_fifo #(
      .WIDTH(CIDX_W),
      .DEPTH(READY_DEPTH)
  ) u_ready (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fresh_push || fetch_pending_q),
      .push_data(fetch_pending_q ? list_rd_data : fresh_q[CIDX_W-1:0]),
      .full     (ready_full),
      .pop      (alloc_ok),
      .pop_data (ready_cell),
      .empty    (ready_empty),
      .count    (ready_count)
  );

  gg_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CIDX_W)
  ) u_free_list (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(list_rd_ptr_q),
      .rd_data(list_rd_data),
      .wr_en  (free_s3),
      .wr_addr(list_wr_ptr_q),
      .wr_data(free_cell_s3)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
      fetch_pending_q <= 1'b0;
      list_rd_ptr_q <= '0;
      list_wr_ptr_q <= '0;
      list_count_q <= '0;
    end else begin
      fetch_pending_q <= fetch;
      if (fresh_push) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (fetch) begin
        list_rd_ptr_q <= next_ptr(list_rd_ptr_q);
      end
      if (free_s3) begin
        list_wr_ptr_q <= next_ptr(list_wr_ptr_q);
      end
      if (fetch != free_s3) begin
        list_count_q <= free_s3 ? list_count_q + 1'b1 : list_count_q - 1'b1;
      end
    end
  end

  // Op scheduler
  logic sel_write;
  logic sel_read;
  logic sel_disc;
  logic walker_req;
  logic [SIDX_W-1:0] write_source;
  logic [SIDX_W-1:0] read_source;
  gg_wr_req_t write_sel;
  gg_rd_req_t read_sel;
  logic unused_class;

  assign unused_class = ^{read_sel.first, read_sel.urgent, write_sel.urgent};

  gg_bm_sched #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_SRC    (NUM_SRC),
      .EN_CUT     (EN_CUT),
      .WALKER_WAIT(WALKER_WAIT)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done_q),
      .rx_bm_wr_req(rx_bm_wr_req),
      .rx_bm_wr    (rx_bm_wr),
      .bm_rx_wr_gnt(bm_rx_wr_gnt),
      .tx_bm_rd_req(tx_bm_rd_req),
      .tx_bm_rd    (tx_bm_rd),
      .bm_tx_rd_gnt(bm_tx_rd_gnt),
      .walker_req  (walker_req),
      .sel_write   (sel_write),
      .sel_read    (sel_read),
      .sel_disc    (sel_disc),
      .write_source(write_source),
      .read_source (read_source),
      .write_sel   (write_sel),
      .read_sel    (read_sel)
  );

  // Discard walker
  logic walker_active_q;
  logic walker_wait_q;
  logic walker_link;
  logic [CIDX_W-1:0] walker_cell_q;
  logic [CIDX_W-1:0] walker_cell;
  logic [CELL_CNT_W-1:0] walker_left_q;
  logic [COPY_W-1:0] walker_copies_q;
  gg_port_t walker_in_port_q;
  logic disc_take;
  logic [CIDX_W-1:0] link_rd_data;
  op_t [NUM_BANKS-1:0] bank_op_q;

  assign bm_qm_disc_ready = init_done_q && !walker_active_q;
  assign disc_take = qm_bm_disc_valid && bm_qm_disc_ready;

  // The link of the cell just walked leaves the RAM two cycles after the grant. We request
  // with it straight away and keep it in case the slot goes to someone else.
  assign walker_link = walker_wait_q && bank_op_q[1].valid && bank_op_q[1].kind == OP_DISC;
  assign walker_req = walker_active_q && (!walker_wait_q || walker_link);
  assign walker_cell = walker_link ? link_rd_data : walker_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_active_q <= 1'b0;
      walker_wait_q <= 1'b0;
      walker_cell_q <= '0;
      walker_left_q <= '0;
      walker_copies_q <= '0;
      walker_in_port_q <= '0;
    end else begin
      if (disc_take && qm_bm_disc.cell_cnt != '0) begin
        walker_active_q <= 1'b1;
        walker_cell_q <= CIDX_W'(qm_bm_disc.head_cell);
        walker_left_q <= qm_bm_disc.cell_cnt;
        walker_copies_q <= qm_bm_disc.copies;
        walker_in_port_q <= qm_bm_disc.in_port;
      end

      if (walker_link) begin
        walker_wait_q <= 1'b0;
        walker_cell_q <= link_rd_data;
      end
      if (sel_disc) begin
        walker_left_q <= walker_left_q - 1'b1;
        if (walker_left_q == CELL_CNT_W'(1)) begin
          walker_active_q <= 1'b0;
        end else begin
          walker_wait_q <= 1'b1;
        end
      end
    end
  end

  // Op selection
  op_t op_next;

  always_comb begin
    op_next = '0;
    if (sel_write) begin
      op_next.valid = 1'b1;
      op_next.kind = OP_WRITE;
      op_next.source = write_source;
      op_next.cell_index = CIDX_W'(write_sel.cell_index);
      op_next.next = CIDX_W'(write_sel.next_cell);
      op_next.link_en = write_sel.link_en;
      op_next.words = write_sel.words;
    end else if (sel_read) begin
      op_next.valid = 1'b1;
      op_next.kind = OP_READ;
      op_next.source = read_source;
      op_next.cell_index = CIDX_W'(read_sel.cell_index);
      op_next.words = read_sel.words;
      op_next.copies = read_sel.copies;
      op_next.in_port = read_sel.in_port;
    end else if (sel_disc) begin
      op_next.valid = 1'b1;
      op_next.kind = OP_DISC;
      op_next.cell_index = walker_cell;
      op_next.copies = walker_copies_q;
      op_next.in_port = walker_in_port_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_op_q <= '0;
    end else begin
      bank_op_q[0] <= op_next;
      for (int k = 1; k < NUM_BANKS; k++) begin
        bank_op_q[k] <= bank_op_q[k-1];
      end
    end
  end

  // Data banks
  logic [NUM_BANKS-1:0] bank_en;
  logic [NUM_BANKS-1:0] bank_we;
  gg_word_t [NUM_BANKS-1:0] bank_wdata;
  gg_word_t [NUM_BANKS-1:0] bank_rdata;
  logic [NUM_BANKS-1:0] bank_rd_d1_q;
  logic [NUM_BANKS-1:0][SIDX_W-1:0] bank_source_d1_q;
  logic [NUM_BANKS-1:0] word_valid_q;
  logic [NUM_BANKS-1:0][SIDX_W-1:0] word_source_q;
  gg_word_t [NUM_BANKS-1:0] word_q;

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    assign bank_en[k] = bank_op_q[k].valid && bank_op_q[k].kind != OP_DISC &&
        bank_op_q[k].words > WORD_CNT_W'(k);
    assign bank_we[k] = bank_op_q[k].kind == OP_WRITE;
    always_comb begin
      bank_wdata[k] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (bank_op_q[k].source == SIDX_W'(s)) begin
          bank_wdata[k] = rx_bm_wr_data[s];
        end
      end
    end

    gg_ram_1p #(
        .DEPTH(NUM_CELLS),
        .WIDTH(WORD_W)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[k]),
        .we   (bank_we[k]),
        .addr (bank_op_q[k].cell_index),
        .wdata(bank_wdata[k]),
        .rdata(bank_rdata[k])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_rd_d1_q[k] <= 1'b0;
        bank_source_d1_q[k] <= '0;
        word_valid_q[k] <= 1'b0;
        word_source_q[k] <= '0;
      end else begin
        bank_rd_d1_q[k] <= bank_en[k] && !bank_we[k];
        bank_source_d1_q[k] <= bank_op_q[k].source;
        word_valid_q[k] <= bank_rd_d1_q[k];
        word_source_q[k] <= bank_source_d1_q[k];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_rd_d1_q[k]) begin
        word_q[k] <= bank_rdata[k];
      end
    end
  end

  // Links
  logic link_rd_en;
  logic link_wr_en;
  logic link_valid_q;
  logic [SIDX_W-1:0] link_source_q;
  logic [CIDX_W-1:0] link_q;

  assign link_rd_en = bank_op_q[0].valid && bank_op_q[0].kind != OP_WRITE;
  assign link_wr_en = bank_op_q[0].valid && bank_op_q[0].kind == OP_WRITE && bank_op_q[0].link_en;

  gg_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CIDX_W)
  ) u_link (
      .clk    (clk),
      .rd_en  (link_rd_en),
      .rd_addr(bank_op_q[0].cell_index),
      .rd_data(link_rd_data),
      .wr_en  (link_wr_en),
      .wr_addr(bank_op_q[0].cell_index),
      .wr_data(bank_op_q[0].next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_source_q <= '0;
      link_q <= '0;
    end else begin
      link_valid_q <= bank_op_q[1].valid && bank_op_q[1].kind == OP_READ;
      if (bank_op_q[1].valid && bank_op_q[1].kind == OP_READ) begin
        link_source_q <= bank_op_q[1].source;
        link_q <= link_rd_data;
      end
    end
  end

  // Read data and links to the readers
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      bm_tx_rd_valid[s] = 1'b0;
      bm_tx_rd_data[s]  = '0;
      for (int k = 0; k < NUM_BANKS; k++) begin
        if (word_valid_q[k] && word_source_q[k] == SIDX_W'(s)) begin
          bm_tx_rd_valid[s] = 1'b1;
          bm_tx_rd_data[s]  = bm_tx_rd_data[s] | word_q[k];
        end
      end
      bm_tx_link_valid[s] = link_valid_q && link_source_q == SIDX_W'(s);
      bm_tx_link[s] = CELL_W'(link_q);
    end
  end

  // Read counts
  logic count_rd_en;
  logic [COPY_W-1:0] count_rd_data;
  logic [COPY_W-1:0] count_rd_q;
  logic count_op_s2_q;
  logic [CIDX_W-1:0] count_cell_s2_q;
  logic [CIDX_W-1:0] count_cell_s3_q;
  logic count_op_s3;
  logic count_op_s4_q;
  logic [CIDX_W-1:0] count_cell_s4_q;
  logic [COPY_W-1:0] count_new_s4_q;
  logic [COPY_W-1:0] count_new_s5_q;
  logic match_s4_q;
  logic match_s5_q;
  logic [COPY_W-1:0] count_old_s3;
  logic [COPY_W-1:0] count_inc_s3;
  logic [COPY_W-1:0] copies_s3;
  logic [COPY_W-1:0] count_new_s3;
  logic count_wr_en;
  logic [CIDX_W-1:0] count_wr_addr;

  assign count_rd_en = bank_op_q[0].valid && bank_op_q[0].kind != OP_WRITE;
  assign count_op_s3 = bank_op_q[2].valid && bank_op_q[2].kind != OP_WRITE;

  // The count path keeps its own copies of the cell index, because the index in the op register
  // also drives the address pins of a data bank and cost 1.7 ns before buffering. They load only
  // for count ops, so synthesis cannot merge them back into the op register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_op_s2_q   <= 1'b0;
      count_cell_s2_q <= '0;
      count_cell_s3_q <= '0;
    end else begin
      count_op_s2_q <= count_rd_en;
      if (count_rd_en) begin
        count_cell_s2_q <= bank_op_q[0].cell_index;
      end
      if (count_op_s2_q) begin
        count_cell_s3_q <= count_cell_s2_q;
      end
    end
  end

  // The RAM read is registered before use, so the two ops ahead have not written their counts
  // yet when this one read. Their results are forwarded, the nearer one first. The cell compares
  // are made a cycle early, against the ops that will then be one and two stages ahead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_s4_q <= 1'b0;
      match_s5_q <= 1'b0;
    end else begin
      match_s4_q <= count_op_s3 && count_cell_s3_q == count_cell_s2_q;
      match_s5_q <= count_op_s4_q && count_cell_s4_q == count_cell_s2_q;
    end
  end

  always_comb begin
    if (match_s4_q) begin
      count_old_s3 = count_new_s4_q;
    end else if (match_s5_q) begin
      count_old_s3 = count_new_s5_q;
    end else begin
      count_old_s3 = count_rd_q;
    end
  end

  assign count_inc_s3 = count_old_s3 + 1'b1;
  assign copies_s3 = (bank_op_q[2].copies == '0) ? COPY_W'(1) : bank_op_q[2].copies;
  assign free_s3 = count_op_s3 && count_inc_s3 >= copies_s3;
  assign count_new_s3 = free_s3 ? '0 : count_inc_s3;
  assign free_cell_s3 = bank_op_q[2].cell_index;
  assign free_port_s3 = PIDX_W'(bank_op_q[2].in_port);
  assign count_wr_en = count_op_s3 || init_clear;
  assign count_wr_addr = init_clear ? CIDX_W'(init_count_q) : count_cell_s3_q;

  gg_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(COPY_W)
  ) u_count (
      .clk    (clk),
      .rd_en  (count_rd_en),
      .rd_addr(bank_op_q[0].cell_index),
      .rd_data(count_rd_data),
      .wr_en  (count_wr_en),
      .wr_addr(count_wr_addr),
      .wr_data(init_clear ? '0 : count_new_s3)
  );

  // Ingress port of the op at stage 3, decoded a cycle early
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_onehot_s3 <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        free_onehot_s3[p] <= PIDX_W'(bank_op_q[1].in_port) == PIDX_W'(p);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_rd_q <= '0;
      count_op_s4_q <= 1'b0;
      count_cell_s4_q <= '0;
      count_new_s4_q <= '0;
      count_new_s5_q <= '0;
    end else begin
      if (count_op_s2_q) begin
        count_rd_q <= count_rd_data;
      end
      count_op_s4_q   <= count_op_s3;
      count_cell_s4_q <= count_cell_s3_q;
      count_new_s4_q  <= count_new_s3;
      count_new_s5_q  <= count_new_s4_q;
    end
  end

endmodule
