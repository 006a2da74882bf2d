// Read grant bound proof harness for gg_bm_sched
module formal_sched
  import gg_pkg::*;
#(
    parameter  int NUM_SRC = 5,
    parameter  int NUM_PORTS = NUM_SRC,
    parameter  bit EN_CUT = 1'b1,
    localparam int SIDX_W  = $clog2(NUM_SRC),
    localparam int WAIT_W  = 7
) (
    input logic clk,

    input logic                     init_done,
    input logic       [NUM_SRC-1:0] wr_req,
    input gg_wr_req_t [NUM_SRC-1:0] wr,
    input logic       [NUM_SRC-1:0] rd_req,
    input gg_rd_req_t [NUM_SRC-1:0] rd,
    input logic                     walker_req
);

  localparam int BOUND = gg_urgent_read_bound(gg_bounded_sources(NUM_PORTS, NUM_SRC, EN_CUT));

  // Reset in the first cycle
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Scheduler
  logic [NUM_SRC-1:0] wr_gnt;
  logic [NUM_SRC-1:0] rd_gnt;
  logic sel_write;
  logic sel_read;
  logic sel_disc;
  logic [SIDX_W-1:0] write_source;
  logic [SIDX_W-1:0] read_source;
  gg_wr_req_t write_sel;
  gg_rd_req_t read_sel;

  gg_bm_sched #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_SRC    (NUM_SRC),
      .EN_CUT     (EN_CUT),
      .WALKER_WAIT(BM_WALKER_WAIT)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .rx_bm_wr_req(wr_req),
      .rx_bm_wr    (wr),
      .bm_rx_wr_gnt(wr_gnt),
      .tx_bm_rd_req(rd_req),
      .tx_bm_rd    (rd),
      .bm_tx_rd_gnt(rd_gnt),
      .walker_req  (walker_req),
      .sel_write   (sel_write),
      .sel_read    (sel_read),
      .sel_disc    (sel_disc),
      .write_source(write_source),
      .read_source (read_source),
      .write_sel   (write_sel),
      .read_sel    (read_sel)
  );

  // Spacing windows as the specification states them: a source granted an
  // op of w words is not eligible for the same kind before w cycles later
  logic [NUM_SRC-1:0][WORD_CNT_W-1:0] rd_window_q;
  logic [NUM_SRC-1:0][WORD_CNT_W-1:0] wr_window_q;
  logic [NUM_SRC-1:0] rd_eligible;
  logic [NUM_SRC-1:0] wr_eligible;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_window_q <= '0;
      wr_window_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (rd_gnt[s]) begin
          rd_window_q[s] <= rd[s].words - 1'b1;
        end else if (rd_window_q[s] != '0) begin
          rd_window_q[s] <= rd_window_q[s] - 1'b1;
        end
        if (wr_gnt[s]) begin
          wr_window_q[s] <= wr[s].words - 1'b1;
        end else if (wr_window_q[s] != '0) begin
          wr_window_q[s] <= wr_window_q[s] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      rd_eligible[s] = init_done && rd_req[s] && rd_window_q[s] == '0;
      wr_eligible[s] = init_done && wr_req[s] && wr_window_q[s] == '0;
    end
  end

  // Urgent waits. An eligible urgent continuing read, or an urgent write of
  // a network port's eMAC writer (sources 0 to NUM_PORTS - 2), starts its
  // wait at zero and counts every cycle it stays requested with the same
  // record and is not granted. A changed record starts a new wait.
  logic [NUM_SRC-1:0] urgent;
  logic [NUM_SRC-1:0] held;
  logic [NUM_SRC-1:0][WAIT_W-1:0] wait_cycles;
  logic [NUM_SRC-1:0] track_q;
  gg_rd_req_t [NUM_SRC-1:0] track_rec_q;
  logic [NUM_SRC-1:0][WAIT_W-1:0] wait_q;
  logic [NUM_SRC-1:0] urgent_write;
  logic [NUM_SRC-1:0] write_held;
  logic [NUM_SRC-1:0][WAIT_W-1:0] write_wait_cycles;
  logic [NUM_SRC-1:0] write_track_q;
  gg_wr_req_t [NUM_SRC-1:0] write_track_rec_q;
  logic [NUM_SRC-1:0][WAIT_W-1:0] write_wait_q;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      urgent[s] = rd_eligible[s] && rd[s].urgent && !rd[s].first;
      held[s] = track_q[s] && urgent[s] && rd[s] == track_rec_q[s];
      wait_cycles[s] = held[s] ? wait_q[s] : '0;
      urgent_write[s] = EN_CUT && s < NUM_PORTS - 1 && wr_eligible[s] && wr[s].urgent;
      write_held[s] = write_track_q[s] && urgent_write[s] && wr[s] == write_track_rec_q[s];
      write_wait_cycles[s] = write_held[s] ? write_wait_q[s] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q           <= '0;
      track_rec_q       <= '0;
      wait_q            <= '0;
      write_track_q     <= '0;
      write_track_rec_q <= '0;
      write_wait_q      <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        track_q[s] <= urgent[s] && !rd_gnt[s];
        if (urgent[s] && !rd_gnt[s]) begin
          track_rec_q[s] <= rd[s];
          if (wait_cycles[s] != '1) begin
            wait_q[s] <= wait_cycles[s] + 1'b1;
          end
        end
        write_track_q[s] <= urgent_write[s] && !wr_gnt[s];
        if (urgent_write[s] && !wr_gnt[s]) begin
          write_track_rec_q[s] <= wr[s];
          if (write_wait_cycles[s] != '1) begin
            write_wait_q[s] <= write_wait_cycles[s] + 1'b1;
          end
        end
      end
    end
  end

  // Properties
  logic p_urgent_bound;
  logic p_read_eligible;
  logic p_write_eligible;
  logic p_walker_requested;
  logic p_one_op;
  logic [2*NUM_SRC:0] ops;
  logic p_read_select;
  logic p_write_select;

  always_comb begin
    p_urgent_bound = 1'b1;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (urgent[s] && !rd_gnt[s] && wait_cycles[s] >= WAIT_W'(BOUND)) begin
        p_urgent_bound = 1'b0;
      end
      if (urgent_write[s] && !wr_gnt[s] && write_wait_cycles[s] >= WAIT_W'(BOUND)) begin
        p_urgent_bound = 1'b0;
      end
    end
  end

  assign p_read_eligible = (rd_gnt & ~rd_eligible) == '0;
  assign p_write_eligible = (wr_gnt & ~wr_eligible) == '0;
  assign p_walker_requested = !sel_disc || walker_req;
  assign ops = {rd_gnt, wr_gnt, sel_disc};
  assign p_one_op = (ops & (ops - 1'b1)) == '0;
  assign p_read_select = sel_read == (rd_gnt != '0) &&
      (!sel_read || (rd_gnt == NUM_SRC'(1) << read_source && read_sel == rd[read_source]));
  assign p_write_select = sel_write == (wr_gnt != '0) &&
      (!sel_write || (wr_gnt == NUM_SRC'(1) << write_source && write_sel == wr[write_source]));

  // Scenarios
  logic [NUM_SRC-1:0] first_ready;
  logic scenario_wait_bound;
  logic scenario_walker_ahead;
  logic scenario_first_behind;
  logic scenario_write_behind;
  logic scenario_write_wait_bound;
  logic scenario_write_ahead;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      first_ready[s] = rd_eligible[s] && rd[s].first;
    end
  end

  assign scenario_wait_bound = (urgent & rd_gnt) != '0 &&
      wait_cycles[read_source] == WAIT_W'(BOUND);
  assign scenario_walker_ahead = sel_disc && urgent != '0;
  assign scenario_first_behind = (urgent & rd_gnt) != '0 && first_ready != '0;
  assign scenario_write_behind = (urgent & rd_gnt) != '0 && (wr_eligible & ~urgent_write) != '0;
  assign scenario_write_wait_bound = (urgent_write & wr_gnt) != '0 &&
      write_wait_cycles[write_source] == WAIT_W'(BOUND);
  assign scenario_write_ahead = (urgent_write & wr_gnt) != '0 && first_ready != '0;

  // Environment rules: requests of 1 to 4 words, an initialization that ends
  // once, and a walker that asks only after it and never in the cycle after
  // its grant, because its next op waits for the link
  logic init_done_q;
  logic walker_taken_q;
  logic env_words;
  logic env_init;
  logic env_walker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q    <= 1'b0;
      walker_taken_q <= 1'b0;
    end else begin
      init_done_q    <= init_done;
      walker_taken_q <= sel_disc;
    end
  end

  always_comb begin
    env_words = 1'b1;
    for (int s = 0; s < NUM_SRC; s++) begin
      if ((rd_req[s] && (rd[s].words == '0 || rd[s].words > WORD_CNT_W'(4))) ||
          (wr_req[s] && (wr[s].words == '0 || wr[s].words > WORD_CNT_W'(4)))) begin
        env_words = 1'b0;
      end
    end
  end

  assign env_init   = !init_done_q || init_done;
  assign env_walker = !walker_req || (init_done && !walker_taken_q);

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assume (env_words);
      assume (env_init);
      assume (env_walker);
      p_urgent_bound_imm : assert (p_urgent_bound);
      p_read_eligible_imm : assert (p_read_eligible);
      p_write_eligible_imm : assert (p_write_eligible);
      p_walker_requested_imm : assert (p_walker_requested);
      p_one_op_imm : assert (p_one_op);
      p_read_select_imm : assert (p_read_select);
      p_write_select_imm : assert (p_write_select);
      c_wait_bound : cover (scenario_wait_bound);
      c_walker_ahead : cover (scenario_walker_ahead);
      c_first_behind : cover (scenario_first_behind);
      c_write_behind : cover (scenario_write_behind);
      if (EN_CUT) begin
        c_write_wait_bound : cover (scenario_write_wait_bound);
        c_write_ahead : cover (scenario_write_ahead);
      end
    end
  end
`else
  a_env :
  assert property (@(posedge clk) disable iff (!rst_n) env_words && env_init && env_walker);

  // The bound as a sequence: from any cycle in which an urgent read is
  // eligible and not granted, it is granted, dropped or changed within BOUND
  // more cycles
  gg_rd_req_t [NUM_SRC-1:0] rd_last_q;
  logic [NUM_SRC-1:0] rd_changed;

  always_ff @(posedge clk) rd_last_q <= rd;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      rd_changed[s] = rd[s] != rd_last_q[s];
    end
  end

  gg_wr_req_t [NUM_SRC-1:0] wr_last_q;
  logic [NUM_SRC-1:0] wr_changed;

  always_ff @(posedge clk) wr_last_q <= wr;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      wr_changed[s] = wr[s] != wr_last_q[s];
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_source
    a_urgent_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      urgent[s] && !rd_gnt[s] |=> ##[0:BOUND-1] (rd_gnt[s] || !rd_req[s] || rd_changed[s]));
    a_urgent_write_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      urgent_write[s] && !wr_gnt[s] |=> ##[0:BOUND-1] (wr_gnt[s] || !wr_req[s] || wr_changed[s]));
  end

  a_read_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_gnt & ~rd_eligible) == '0);
  a_write_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_gnt & ~wr_eligible) == '0);
  a_walker_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sel_disc |-> walker_req);
  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rd_gnt, wr_gnt, sel_disc}));
  a_read_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_read |-> rd_gnt == NUM_SRC'(1) << read_source && read_sel == rd[read_source]);
  a_write_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_write |-> wr_gnt == NUM_SRC'(1) << write_source && write_sel == wr[write_source]);
  a_no_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sel_read && !sel_write |-> rd_gnt == '0 && wr_gnt == '0);

  int unsigned c_wait_bound_hits = 0;
  int unsigned c_walker_ahead_hits = 0;
  int unsigned c_first_behind_hits = 0;
  int unsigned c_write_behind_hits = 0;
  int unsigned c_write_wait_bound_hits = 0;
  int unsigned c_write_ahead_hits = 0;
  int unsigned longest_wait = 0;
  int unsigned longest_write_wait = 0;

  c_wait_bound_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_wait_bound) c_wait_bound_hits++;
  c_walker_ahead_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_walker_ahead) c_walker_ahead_hits++;
  c_first_behind_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_first_behind) c_first_behind_hits++;
  c_write_behind_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_write_behind) c_write_behind_hits++;
  c_write_wait_bound_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_write_wait_bound)
    c_write_wait_bound_hits++;
  c_write_ahead_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_write_ahead) c_write_ahead_hits++;

  always @(posedge clk) begin
    if (rst_n && (urgent & rd_gnt) != '0 && int'(wait_cycles[read_source]) > longest_wait) begin
      longest_wait <= int'(wait_cycles[read_source]);
    end
    if (rst_n && (urgent_write & wr_gnt) != '0 &&
        int'(write_wait_cycles[write_source]) > longest_write_wait) begin
      longest_write_wait <= int'(write_wait_cycles[write_source]);
    end
  end

  function automatic int report_covers();
    int missed = 0;
    $display("%-24s %0d (bound %0d)", "longest urgent wait", longest_wait, BOUND);
    $display("%-24s %0d", "c_wait_bound", c_wait_bound_hits);
    missed += int'(c_wait_bound_hits == 0);
    $display("%-24s %0d", "c_walker_ahead", c_walker_ahead_hits);
    missed += int'(c_walker_ahead_hits == 0);
    $display("%-24s %0d", "c_first_behind", c_first_behind_hits);
    missed += int'(c_first_behind_hits == 0);
    $display("%-24s %0d", "c_write_behind", c_write_behind_hits);
    missed += int'(c_write_behind_hits == 0);
    if (EN_CUT) begin
      $display("%-24s %0d (bound %0d)", "longest urgent write", longest_write_wait, BOUND);
      $display("%-24s %0d", "c_write_wait_bound", c_write_wait_bound_hits);
      missed += int'(c_write_wait_bound_hits == 0);
      $display("%-24s %0d", "c_write_ahead", c_write_ahead_hits);
      missed += int'(c_write_ahead_hits == 0);
    end
    return missed;
  endfunction
`endif

endmodule
