// Cut-through read order proof harness for gg_bm
module formal_bm_cut
  import gg_pkg::*;
#(
    parameter  int NUM_PORTS   = 4,
    parameter  int NUM_CELLS   = 16,
    parameter  int NUM_READERS = 2,
    parameter  int FRAME_CELLS = 4,
    parameter  int DATA_W      = 4,
    localparam int CIDX_W      = $clog2(NUM_CELLS),
    localparam int POS_W       = $clog2(FRAME_CELLS + 1),
    localparam int FRAME_W     = 3
) (
    input logic clk,

    // Writer timing and frame shape
    input logic                   alloc_go,
    input logic                   frame_go,
    input logic                   write_go,
    input logic                   write_last,
    input logic [ WORD_CNT_W-1:0] last_words,
    input logic [     DATA_W-1:0] write_data,
    input logic                   disc_go,
    // Reader timing
    input logic [NUM_READERS-1:0] read_go,
    input logic [NUM_READERS-1:0] read_urgent
);

  localparam int COPIES = NUM_READERS;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic                       bm_init_done;
  gg_rsp_t                    bm_csr_rsp;
  logic       [NUM_PORTS-1:0] alloc_req;
  logic       [NUM_PORTS-1:0] alloc_gnt;
  logic       [NUM_PORTS-1:0] alloc_ok;
  gg_cell_t   [NUM_PORTS-1:0] alloc_cell;
  logic       [NUM_PORTS-1:0] wr_req;
  gg_wr_req_t [NUM_PORTS-1:0] wr;
  logic       [NUM_PORTS-1:0] wr_gnt;
  gg_word_t   [NUM_PORTS-1:0] wr_data;
  logic       [NUM_PORTS-1:0] rd_req;
  gg_rd_req_t [NUM_PORTS-1:0] rd;
  logic       [NUM_PORTS-1:0] rd_gnt;
  logic       [NUM_PORTS-1:0] rd_valid;
  gg_word_t   [NUM_PORTS-1:0] rd_data;
  logic       [NUM_PORTS-1:0] link_valid;
  gg_cell_t   [NUM_PORTS-1:0] link;
  logic                       disc_valid;
  gg_disc_t                   disc;
  logic                       disc_ready;
  logic       [     CELL_W:0] free_cells;

  gg_bm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS),
      .EN_CUT   (1'b1)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .bm_init_done    (bm_init_done),
      .csr_dcmd_valid  (1'b0),
      .csr_dcmd        ('0),
      .bm_csr_rsp      (bm_csr_rsp),
      .rx_bm_alloc_req (alloc_req),
      .bm_rx_alloc_gnt (alloc_gnt),
      .bm_rx_alloc_ok  (alloc_ok),
      .bm_rx_alloc_cell(alloc_cell),
      .rx_bm_wr_req    (wr_req),
      .rx_bm_wr        (wr),
      .bm_rx_wr_gnt    (wr_gnt),
      .rx_bm_wr_data   (wr_data),
      .tx_bm_rd_req    (rd_req),
      .tx_bm_rd        (rd),
      .bm_tx_rd_gnt    (rd_gnt),
      .bm_tx_rd_valid  (rd_valid),
      .bm_tx_rd_data   (rd_data),
      .bm_tx_link_valid(link_valid),
      .bm_tx_link      (link),
      .qm_bm_disc_valid(disc_valid),
      .bm_qm_disc_ready(disc_ready),
      .qm_bm_disc      (disc),
      .bm_qm_free_cells(free_cells)
  );

  // Writer on port 0
  // Nothing is asked before initialization ends, so the state the proof starts from is known.
  // It keeps two spare cells like a receive unit: the cell being filled and the next one, whose
  // index goes into the link at the write op of every cell but the last.
  logic [1:0] spare_valid_q;
  logic [1:0][CIDX_W-1:0] spare_q;
  logic in_frame_q;
  logic [POS_W-1:0] written_q;
  logic [FRAME_W-1:0] frame_q;
  logic [CIDX_W-1:0] head_q;
  logic frame_start;
  logic frame_last;
  logic alloc_taken;
  gg_frontier_t frontier_q;
  logic [FRAME_W-1:0] frontier_frame_q;

  logic disc_pending_q;
  logic [CIDX_W-1:0] disc_head_q;
  logic [WORD_CNT_W-1:0] tail_words;

  assign frame_start = bm_init_done && !in_frame_q && !disc_pending_q && frame_go &&
      spare_valid_q[0];
  assign frame_last = write_last || written_q == POS_W'(FRAME_CELLS - 1);
  assign alloc_taken = alloc_gnt[0] && alloc_ok[0];
  assign tail_words = (last_words == '0 || last_words > WORD_CNT_W'(NUM_BANKS)) ?
      WORD_CNT_W'(NUM_BANKS) : last_words;

  always_comb begin
    alloc_req = '0;
    alloc_req[0] = bm_init_done && alloc_go && !spare_valid_q[1];
    wr_req = '0;
    wr = '0;
    wr_req[0] = in_frame_q && write_go && spare_valid_q[0] && (frame_last || spare_valid_q[1]);
    wr[0].cell_index = CELL_W'(spare_q[0]);
    wr[0].next_cell = CELL_W'(spare_q[1]);
    wr[0].link_en = !frame_last;
    wr[0].urgent = 1'b1;
    wr[0].words = frame_last ? tail_words : WORD_CNT_W'(NUM_BANKS);
    // The proof writes and compares only the low DATA_W bits of a word, because every bit takes
    // the same path. The simulation runs use whole words.
    wr_data = '0;
    wr_data[0] = gg_word_t'(write_data);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= '0;
      spare_q <= '0;
      in_frame_q <= 1'b0;
      written_q <= '0;
      frame_q <= '0;
      head_q <= '0;
    end else begin
      if (wr_gnt[0]) begin
        spare_valid_q <= {1'b0, spare_valid_q[1]};
        spare_q[0] <= spare_q[1];
        written_q <= written_q + 1'b1;
        if (frame_last) begin
          in_frame_q <= 1'b0;
        end
      end
      if (alloc_taken) begin
        if (wr_gnt[0] ? !spare_valid_q[1] : !spare_valid_q[0]) begin
          spare_valid_q[0] <= 1'b1;
          spare_q[0] <= CIDX_W'(alloc_cell[0]);
        end else begin
          spare_valid_q[1] <= 1'b1;
          spare_q[1] <= CIDX_W'(alloc_cell[0]);
        end
      end
      if (frame_start) begin
        in_frame_q <= 1'b1;
        written_q <= '0;
        frame_q <= frame_q + 1'b1;
        head_q <= spare_q[0];
      end
    end
  end

  // Frontier, from a flop as the receive unit publishes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier_q <= '0;
      frontier_frame_q <= '0;
    end else begin
      if (frame_start) begin
        frontier_q <= '0;
        frontier_q.active <= 1'b1;
        frontier_q.head_cell <= CELL_W'(spare_q[0]);
        frontier_frame_q <= frame_q + 1'b1;
      end
      if (wr_gnt[0]) begin
        frontier_q.cells <= frontier_q.cells + 1'b1;
        if (frame_last) begin
          frontier_q.ended <= 1'b1;
        end
      end
    end
  end

  // Extra reference of the head cell, dropped by a one-cell discard once the frame has ended
  assign disc_valid = disc_pending_q && disc_go;
  always_comb begin
    disc = '0;
    disc.head_cell = CELL_W'(disc_head_q);
    disc.cell_cnt = CELL_CNT_W'(1);
    disc.copies = COPY_W'(COPIES + 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disc_pending_q <= 1'b0;
      disc_head_q <= '0;
    end else if (wr_gnt[0] && frame_last) begin
      disc_pending_q <= 1'b1;
      disc_head_q <= head_q;
    end else if (disc_valid && disc_ready) begin
      disc_pending_q <= 1'b0;
    end
  end

  // Readers on ports 1 and up
  // Each reads every frame it sees start on the frontier, one cell at a time, and asks for cell
  // k only while the frontier, or the end it latched, shows k cells written.
  logic [NUM_READERS-1:0] reading_q;
  logic [NUM_READERS-1:0] link_wait_q;
  logic [NUM_READERS-1:0] ended_q;
  logic [NUM_READERS-1:0][FRAME_W-1:0] read_frame_q;
  logic [NUM_READERS-1:0][CIDX_W-1:0] read_cell_q;
  logic [NUM_READERS-1:0][POS_W-1:0] read_pos_q;
  logic [NUM_READERS-1:0][POS_W-1:0] known_cells_q;
  logic [NUM_READERS-1:0] on_frontier;
  logic [NUM_READERS-1:0][POS_W-1:0] visible_cells;
  logic [NUM_READERS-1:0] read_start;
  logic [NUM_READERS-1:0] read_done;

  always_comb begin
    rd_req = '0;
    rd = '0;
    for (int r = 0; r < NUM_READERS; r++) begin
      on_frontier[r] = frontier_q.active && frontier_frame_q == read_frame_q[r];
      visible_cells[r] = on_frontier[r] ? POS_W'(frontier_q.cells) : known_cells_q[r];
      read_done[r] = reading_q[r] && !link_wait_q[r] && read_pos_q[r] == visible_cells[r] &&
          (ended_q[r] || (on_frontier[r] && frontier_q.ended));
      read_start[r] = (!reading_q[r] || read_done[r]) && frontier_q.active &&
          frontier_frame_q != read_frame_q[r];
      rd_req[r+1] = read_go[r] && reading_q[r] && !link_wait_q[r] &&
          read_pos_q[r] < visible_cells[r];
      rd[r+1].cell_index = CELL_W'(read_cell_q[r]);
      rd[r+1].first = read_pos_q[r] == '0;
      rd[r+1].urgent = read_urgent[r];
      rd[r+1].words = WORD_CNT_W'(NUM_BANKS);
      rd[r+1].copies = COPY_W'((read_pos_q[r] == '0) ? COPIES + 1 : COPIES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= '0;
      link_wait_q <= '0;
      ended_q <= '0;
      read_frame_q <= '0;
      read_cell_q <= '0;
      read_pos_q <= '0;
      known_cells_q <= '0;
    end else begin
      for (int r = 0; r < NUM_READERS; r++) begin
        if (on_frontier[r]) begin
          known_cells_q[r] <= POS_W'(frontier_q.cells);
          ended_q[r] <= frontier_q.ended;
        end
        if (rd_gnt[r+1]) begin
          link_wait_q[r] <= 1'b1;
          read_pos_q[r]  <= read_pos_q[r] + 1'b1;
        end
        if (link_valid[r+1]) begin
          link_wait_q[r] <= 1'b0;
          read_cell_q[r] <= CIDX_W'(link[r+1]);
        end
        if (read_done[r]) begin
          reading_q[r] <= 1'b0;
        end
        if (read_start[r]) begin
          reading_q[r] <= 1'b1;
          ended_q[r] <= 1'b0;
          known_cells_q[r] <= '0;
          read_frame_q[r] <= frontier_frame_q;
          read_cell_q[r] <= CIDX_W'(frontier_q.head_cell);
          read_pos_q[r] <= '0;
        end
      end
    end
  end

  // Shadow of written cells
  // A cell records the frame and position of its write op from the grant, and each word its
  // data from the cycle the word is written. Allocation clears both.
  logic [NUM_CELLS-1:0] cell_written_q;
  logic [NUM_CELLS-1:0][FRAME_W-1:0] cell_frame_q;
  logic [NUM_CELLS-1:0][POS_W-1:0] cell_pos_q;
  logic [NUM_CELLS-1:0][WORD_CNT_W-1:0] cell_words_q;
  logic [NUM_CELLS-1:0][NUM_BANKS-1:0] word_written_q;
  logic [NUM_CELLS-1:0][NUM_BANKS-1:0][DATA_W-1:0] word_data_q;
  logic [NUM_BANKS-1:0] wr_stage_valid_q;
  logic [NUM_BANKS-1:0][CIDX_W-1:0] wr_stage_cell_q;
  logic [NUM_BANKS-1:0][WORD_CNT_W-1:0] wr_stage_words_q;
  logic [NUM_CELLS-1:0][NUM_BANKS-1:0] bank_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_written_q <= '0;
      cell_frame_q <= '0;
      cell_pos_q <= '0;
      cell_words_q <= '0;
      word_written_q <= '0;
      wr_stage_valid_q <= '0;
      wr_stage_cell_q <= '0;
      wr_stage_words_q <= '0;
      bank_written_q <= '0;
    end else begin
      wr_stage_valid_q <= {wr_stage_valid_q[NUM_BANKS-2:0], wr_gnt[0]};
      wr_stage_cell_q  <= {wr_stage_cell_q[NUM_BANKS-2:0], CIDX_W'(wr[0].cell_index)};
      wr_stage_words_q <= {wr_stage_words_q[NUM_BANKS-2:0], wr[0].words};

      // Word k of an op granted in cycle T is on the write data in cycle T + 1 + k
      for (int k = 0; k < NUM_BANKS; k++) begin
        if (wr_stage_valid_q[k] && wr_stage_words_q[k] > WORD_CNT_W'(k)) begin
          word_written_q[wr_stage_cell_q[k]][k] <= 1'b1;
        end
        if (dut.bank_en[k] && dut.bank_we[k]) begin
          bank_written_q[CIDX_W'(dut.bank_op_q[k].cell_index)][k] <= 1'b1;
        end
      end

      if (wr_gnt[0]) begin
        cell_written_q[CIDX_W'(wr[0].cell_index)] <= 1'b1;
        cell_frame_q[CIDX_W'(wr[0].cell_index)] <= frame_q;
        cell_pos_q[CIDX_W'(wr[0].cell_index)] <= written_q;
        cell_words_q[CIDX_W'(wr[0].cell_index)] <= wr[0].words;
      end

      if (alloc_taken) begin
        cell_written_q[CIDX_W'(alloc_cell[0])] <= 1'b0;
        word_written_q[CIDX_W'(alloc_cell[0])] <= '0;
        bank_written_q[CIDX_W'(alloc_cell[0])] <= '0;
      end
    end
  end

  // Word data, valid while its written flag is set
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      if (wr_stage_valid_q[k] && wr_stage_words_q[k] > WORD_CNT_W'(k)) begin
        word_data_q[wr_stage_cell_q[k]][k] <= write_data;
      end
    end
  end

  // Words each reader expects, from its grant: word k of an op granted in cycle T arrives in
  // cycle T + 3 + k
  localparam int READ_STAGES = 3 + NUM_BANKS - 1;

  logic [NUM_READERS-1:0][READ_STAGES-1:0] rd_stage_valid_q;
  logic [NUM_READERS-1:0][READ_STAGES-1:0][CIDX_W-1:0] rd_stage_cell_q;
  logic [NUM_READERS-1:0] expect_valid;
  logic [NUM_READERS-1:0][CIDX_W-1:0] expect_cell;
  logic [NUM_READERS-1:0][1:0] expect_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_stage_valid_q <= '0;
      rd_stage_cell_q  <= '0;
    end else begin
      for (int r = 0; r < NUM_READERS; r++) begin
        rd_stage_valid_q[r] <= {rd_stage_valid_q[r][READ_STAGES-2:0], rd_gnt[r+1]};
        rd_stage_cell_q[r]  <= {rd_stage_cell_q[r][READ_STAGES-2:0], read_cell_q[r]};
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      expect_valid[r] = 1'b0;
      expect_cell[r]  = '0;
      expect_word[r]  = '0;
      for (int k = 0; k < NUM_BANKS; k++) begin
        if (rd_stage_valid_q[r][2+k]) begin
          expect_valid[r] = 1'b1;
          expect_cell[r]  = rd_stage_cell_q[r][2+k];
          expect_word[r]  = 2'(k);
        end
      end
    end
  end

  // Properties
  logic p_read_after_write;
  logic p_bank_after_write;
  logic p_read_data;
  logic p_read_valid;

  always_comb begin
    p_read_after_write = 1'b1;
    p_read_valid = 1'b1;
    p_read_data = 1'b1;
    for (int r = 0; r < NUM_READERS; r++) begin
      if (rd_gnt[r+1] && !(cell_written_q[read_cell_q[r]] &&
          cell_frame_q[read_cell_q[r]] == read_frame_q[r] &&
          cell_pos_q[read_cell_q[r]] == read_pos_q[r])) begin
        p_read_after_write = 1'b0;
      end
      if (rd_valid[r+1] != expect_valid[r]) begin
        p_read_valid = 1'b0;
      end
      if (expect_valid[r] && word_written_q[expect_cell[r]][expect_word[r]] &&
          rd_data[r+1][DATA_W-1:0] != word_data_q[expect_cell[r]][expect_word[r]]) begin
        p_read_data = 1'b0;
      end
    end
    p_bank_after_write = 1'b1;
    for (int k = 0; k < NUM_BANKS; k++) begin
      if (dut.bank_en[k] && !dut.bank_we[k] &&
          !(cell_written_q[CIDX_W'(dut.bank_op_q[k].cell_index)] &&
          (cell_words_q[CIDX_W'(dut.bank_op_q[k].cell_index)] <= WORD_CNT_W'(k) ||
          bank_written_q[CIDX_W'(dut.bank_op_q[k].cell_index)][k]))) begin
        p_bank_after_write = 1'b0;
      end
    end
  end

  // Scenarios
  logic [NUM_READERS-1:0] write_just_granted_q;
  logic scenario_read_at_frontier;
  logic scenario_read_in_frame;
  logic scenario_data_later_cell;
  logic scenario_copies_adjacent;
  logic scenario_frame_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_just_granted_q <= '0;
    end else begin
      for (int r = 0; r < NUM_READERS; r++) begin
        write_just_granted_q[r] <= wr_gnt[0] && on_frontier[r] && reading_q[r];
      end
    end
  end

  always_comb begin
    scenario_read_at_frontier = 1'b0;
    scenario_read_in_frame = 1'b0;
    scenario_data_later_cell = 1'b0;
    scenario_frame_read = 1'b0;
    for (int r = 0; r < NUM_READERS; r++) begin
      if (rd_gnt[r+1] && write_just_granted_q[r] && read_pos_q[r] != '0 &&
          read_pos_q[r] + 1'b1 == visible_cells[r]) begin
        scenario_read_at_frontier = 1'b1;
      end
      if (rd_gnt[r+1] && read_pos_q[r] != '0 && on_frontier[r] && !frontier_q.ended) begin
        scenario_read_in_frame = 1'b1;
      end
      if (expect_valid[r] && word_written_q[expect_cell[r]][expect_word[r]] &&
          cell_pos_q[expect_cell[r]] != '0) begin
        scenario_data_later_cell = 1'b1;
      end
      if (read_done[r] && visible_cells[r] > POS_W'(1)) begin
        scenario_frame_read = 1'b1;
      end
    end
  end

  assign scenario_copies_adjacent = rd_stage_valid_q[0][0] && rd_gnt[2] &&
      rd_stage_cell_q[0][0] == read_cell_q[1];

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      p_read_after_write_imm : assert (p_read_after_write);
      p_bank_after_write_imm : assert (p_bank_after_write);
      p_read_valid_imm : assert (p_read_valid);
      p_read_data_imm : assert (p_read_data);
      c_read_at_frontier : cover (scenario_read_at_frontier);
      c_read_in_frame : cover (scenario_read_in_frame);
      c_data_later_cell : cover (scenario_data_later_cell);
      c_copies_adjacent : cover (scenario_copies_adjacent);
      c_frame_read : cover (scenario_frame_read);
    end
  end
`else
  for (genvar r = 0; r < NUM_READERS; r++) begin : g_reader
    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_gnt[r+1] |-> cell_written_q[read_cell_q[r]] &&
        cell_frame_q[read_cell_q[r]] == read_frame_q[r] &&
        cell_pos_q[read_cell_q[r]] == read_pos_q[r]);
    a_read_valid :
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid[r+1] == expect_valid[r]);
    a_read_data :
    assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid[r] && word_written_q[expect_cell[r]][expect_word[r]] |->
        rd_data[r+1][DATA_W-1:0] == word_data_q[expect_cell[r]][expect_word[r]]);
  end

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    a_bank_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      dut.bank_en[k] && !dut.bank_we[k] |->
        cell_written_q[CIDX_W'(dut.bank_op_q[k].cell_index)] &&
        (cell_words_q[CIDX_W'(dut.bank_op_q[k].cell_index)] <= WORD_CNT_W'(k) ||
        bank_written_q[CIDX_W'(dut.bank_op_q[k].cell_index)][k]));
  end

  // Cover hits, reported at the end of the run
  int unsigned c_read_at_frontier_hits = 0;
  int unsigned c_read_in_frame_hits = 0;
  int unsigned c_data_later_cell_hits = 0;
  int unsigned c_copies_adjacent_hits = 0;
  int unsigned c_frame_read_hits = 0;

  c_read_at_frontier_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_read_at_frontier)
    c_read_at_frontier_hits++;
  c_read_in_frame_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_read_in_frame)
    c_read_in_frame_hits++;
  c_data_later_cell_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_data_later_cell)
    c_data_later_cell_hits++;
  c_copies_adjacent_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_copies_adjacent)
    c_copies_adjacent_hits++;
  c_frame_read_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_frame_read) c_frame_read_hits++;

  function automatic int report_covers();
    int missed = 0;
    $display("%-24s %0d", "c_read_at_frontier", c_read_at_frontier_hits);
    missed += int'(c_read_at_frontier_hits == 0);
    $display("%-24s %0d", "c_read_in_frame", c_read_in_frame_hits);
    missed += int'(c_read_in_frame_hits == 0);
    $display("%-24s %0d", "c_data_later_cell", c_data_later_cell_hits);
    missed += int'(c_data_later_cell_hits == 0);
    $display("%-24s %0d", "c_copies_adjacent", c_copies_adjacent_hits);
    missed += int'(c_copies_adjacent_hits == 0);
    $display("%-24s %0d", "c_frame_read", c_frame_read_hits);
    missed += int'(c_frame_read_hits == 0);
    return missed;
  endfunction
`endif

endmodule
