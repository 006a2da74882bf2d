// Shadow ownership model of the cell buffer, with the conservation properties
module gg_bm_shadow
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int NUM_CELLS = 16,
    parameter int FREE_STAGE = 3,
    localparam int CIDX_W = $clog2(NUM_CELLS),
    localparam int PIDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic       [NUM_PORTS-1:0]      alloc_gnt,
    input  logic       [NUM_PORTS-1:0]      alloc_ok,
    input  gg_cell_t   [NUM_PORTS-1:0]      alloc_cell,
    input  logic       [NUM_PORTS-1:0][2:0] new_copies,
    input  logic       [   COPY_W-1:0]      alloc_count,
    input  logic       [NUM_PORTS-1:0]      wr_req,
    input  gg_wr_req_t [NUM_PORTS-1:0]      wr,
    input  logic       [NUM_PORTS-1:0]      wr_gnt,
    input  logic       [NUM_PORTS-1:0]      rd_req,
    input  gg_rd_req_t [NUM_PORTS-1:0]      rd,
    input  logic       [NUM_PORTS-1:0]      rd_gnt,
    input  logic                            disc_valid,
    input  gg_disc_t                        disc,
    input  logic                            disc_ready,
    input  logic                            walker_gnt,
    input  logic       [   CIDX_W-1:0]      walker_cell,
    input  logic       [     CELL_W:0]      free_cells,
    input  logic                            list_fetch,
    input  logic       [     CIDX_W:0]      list_count,
    input  logic                            list_push,
    input  logic       [   CIDX_W-1:0]      list_cell,
    output logic                            env_ok
);

  // Per-cell shadow state
  logic [NUM_CELLS-1:0] held_q;
  logic [NUM_CELLS-1:0] used_q;
  logic [NUM_CELLS-1:0] pool_q;
  logic [NUM_CELLS-1:0] written_q;
  logic [NUM_CELLS-1:0][PIDX_W-1:0] owner_q;
  logic [NUM_CELLS-1:0][2:0] copies_q;
  logic [NUM_CELLS-1:0][2:0] claimed_q;
  logic [NUM_CELLS-1:0][2:0] ops_q;
  logic [NUM_CELLS-1:0][CIDX_W-1:0] link_q;
  logic [NUM_CELLS-1:0] link_valid_q;

  logic [CELL_W:0] free_q;
  logic [FREE_STAGE-1:0] free_pipe_q;
  logic [FREE_STAGE-1:0][CIDX_W-1:0] free_cell_pipe_q;
  logic free_due;
  logic [CIDX_W-1:0] free_due_cell;

  // A freeing op granted in cycle T updates the free list in cycle T + FREE_STAGE
  assign free_due = free_pipe_q[FREE_STAGE-1];
  assign free_due_cell = free_cell_pipe_q[FREE_STAGE-1];

  logic [1:0] walk_left_q;
  logic walk_step_q;
  logic [1:0][CIDX_W-1:0] walk_cells_q;

  // Legal requests
  function automatic logic copies_match(logic [COPY_W-1:0] given, logic [2:0] held_copies);
    return given == COPY_W'(held_copies) || (given == '0 && held_copies == 3'd1);
  endfunction

  function automatic logic cell_in_range(gg_cell_t index);
    return index < CELL_W'(NUM_CELLS);
  endfunction

  logic [NUM_PORTS-1:0] wr_legal;
  logic [NUM_PORTS-1:0] rd_legal;
  logic [NUM_PORTS-1:0] copies_legal;
  logic disc_legal;
  logic [CIDX_W-1:0] disc_head;
  logic [CIDX_W-1:0] disc_next;

  assign disc_head = CIDX_W'(disc.head_cell);
  assign disc_next = link_q[disc_head];

  // A frame offered for discard is complete, so no writer touches its cells
  function automatic logic disc_names(gg_cell_t index);
    return disc_valid && disc.cell_cnt != '0 && (CIDX_W'(index) == disc_head ||
        (disc.cell_cnt == 8'd2 && CIDX_W'(index) == disc_next));
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      copies_legal[p] = new_copies[p] != '0 && new_copies[p] <= 3'(NUM_PORTS);
      wr_legal[p] = !wr_req[p] || (cell_in_range(wr[p].cell_index) &&
          !disc_names(wr[p].cell_index) && !(wr[p].link_en && disc_names(wr[p].next_cell)) &&
          held_q[CIDX_W'(wr[p].cell_index)] &&
          owner_q[CIDX_W'(wr[p].cell_index)] == PIDX_W'(p) &&
          claimed_q[CIDX_W'(wr[p].cell_index)] == '0 &&
          wr[p].words != '0 && wr[p].words <= 3'd4 &&
          (!wr[p].link_en || (cell_in_range(wr[p].next_cell) &&
          wr[p].next_cell != wr[p].cell_index &&
          held_q[CIDX_W'(wr[p].next_cell)] &&
          owner_q[CIDX_W'(wr[p].next_cell)] == PIDX_W'(p) &&
          claimed_q[CIDX_W'(wr[p].next_cell)] == '0)));
      rd_legal[p] = !rd_req[p] || (cell_in_range(rd[p].cell_index) &&
          !disc_names(rd[p].cell_index) &&
          held_q[CIDX_W'(rd[p].cell_index)] && written_q[CIDX_W'(rd[p].cell_index)] &&
          claimed_q[CIDX_W'(rd[p].cell_index)] < copies_q[CIDX_W'(rd[p].cell_index)] &&
          copies_match(rd[p].copies, copies_q[CIDX_W'(rd[p].cell_index)]) &&
          rd[p].in_port == PORT_W'(owner_q[CIDX_W'(rd[p].cell_index)]) &&
          rd[p].words != '0 && rd[p].words <= 3'd4);
    end
    disc_legal = !disc_valid || disc.cell_cnt == '0 ||
        (disc.cell_cnt <= 8'd2 && cell_in_range(disc.head_cell) &&
        held_q[disc_head] && written_q[disc_head] &&
        claimed_q[disc_head] < copies_q[disc_head] &&
        copies_match(disc.copies, copies_q[disc_head]) &&
        disc.in_port == PORT_W'(owner_q[disc_head]) &&
        (disc.cell_cnt == 8'd1 || (link_valid_q[disc_head] && disc_next != disc_head &&
        held_q[disc_next] && written_q[disc_next] &&
        claimed_q[disc_next] < copies_q[disc_next] &&
        copies_match(disc.copies, copies_q[disc_next]) &&
        disc.in_port == PORT_W'(owner_q[disc_next]))));
  end

  assign env_ok = !rst_n || (&wr_legal && &rd_legal && &copies_legal && disc_legal);

  // Events of this cycle
  logic alloc_any;
  logic [PIDX_W-1:0] alloc_port;
  logic [CIDX_W-1:0] alloc_index;
  logic op_any;
  logic [CIDX_W-1:0] op_cell;
  logic op_frees;
  logic disc_take;

  always_comb begin
    alloc_port = '0;
    op_any = walker_gnt;
    op_cell = walker_cell;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (alloc_gnt[p]) begin
        alloc_port = PIDX_W'(p);
      end
      if (rd_gnt[p]) begin
        op_any  = 1'b1;
        op_cell = CIDX_W'(rd[p].cell_index);
      end
    end
    alloc_any = (alloc_gnt & alloc_ok) != '0;
    alloc_index = CIDX_W'(alloc_cell[alloc_port]);
    op_frees = op_any && ops_q[op_cell] + 3'd1 == copies_q[op_cell];
    disc_take = disc_valid && disc_ready && disc.cell_cnt != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      used_q <= '0;
      pool_q <= '0;
      written_q <= '0;
      owner_q <= '0;
      copies_q <= '0;
      claimed_q <= '0;
      ops_q <= '0;
      link_q <= '0;
      link_valid_q <= '0;
      free_q <= (CELL_W + 1)'(NUM_CELLS);
      free_pipe_q <= '0;
      free_cell_pipe_q <= '0;
      walk_left_q <= '0;
      walk_step_q <= 1'b0;
      walk_cells_q <= '0;
    end else begin
      free_q <= free_q - (CELL_W + 1)'(alloc_any) + (CELL_W + 1)'(free_due);
      free_pipe_q <= {free_pipe_q[FREE_STAGE-2:0], op_frees};
      free_cell_pipe_q <= {free_cell_pipe_q[FREE_STAGE-2:0], op_cell};

      // Writes and links
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wr_gnt[p]) begin
          written_q[CIDX_W'(wr[p].cell_index)] <= 1'b1;
          if (wr[p].link_en) begin
            link_q[CIDX_W'(wr[p].cell_index)] <= CIDX_W'(wr[p].next_cell);
            link_valid_q[CIDX_W'(wr[p].cell_index)] <= 1'b1;
          end
        end
      end

      // Claims by readers and discards
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rd_gnt[p]) begin
          claimed_q[CIDX_W'(rd[p].cell_index)] <= claimed_q[CIDX_W'(rd[p].cell_index)] + 3'd1;
        end
      end
      if (disc_take) begin
        claimed_q[disc_head] <= claimed_q[disc_head] + 3'd1;
        if (disc.cell_cnt == 8'd2) begin
          claimed_q[disc_next] <= claimed_q[disc_next] + 3'd1;
        end
        walk_left_q <= 2'(disc.cell_cnt);
        walk_step_q <= 1'b0;
        walk_cells_q <= {disc_next, disc_head};
      end

      // Ops and frees
      if (op_any) begin
        ops_q[op_cell] <= ops_q[op_cell] + 3'd1;
        if (op_frees) begin
          held_q[op_cell] <= 1'b0;
        end
      end
      if (walker_gnt) begin
        walk_left_q <= walk_left_q - 2'd1;
        walk_step_q <= 1'b1;
      end
      if (list_push) begin
        pool_q[list_cell] <= 1'b1;
      end

      // Allocation
      if (alloc_any) begin
        held_q[alloc_index] <= 1'b1;
        used_q[alloc_index] <= 1'b1;
        pool_q[alloc_index] <= 1'b0;
        written_q[alloc_index] <= 1'b0;
        owner_q[alloc_index] <= alloc_port;
        copies_q[alloc_index] <= new_copies[alloc_port];
        claimed_q[alloc_index] <= '0;
        ops_q[alloc_index] <= '0;
        link_valid_q[alloc_index] <= 1'b0;
      end
    end
  end

  // Scenarios that the properties must see
  logic scenario_alloc_beside_held;
  logic scenario_last_of_copies;
  logic scenario_walker_second;
  logic scenario_count_rise;
  logic scenario_alloc_reused;

  assign scenario_alloc_beside_held = alloc_any && held_q != '0;
  assign scenario_last_of_copies = list_push && copies_q[list_cell] > 3'd1;
  assign scenario_walker_second = walker_gnt && walk_step_q;
  assign scenario_count_rise = free_due && !alloc_any;
  assign scenario_alloc_reused = alloc_any && used_q[alloc_index];

  // Properties
  logic p_alloc_free;
  logic p_alloc_count_zero;
  logic p_free_count;
  logic p_free_exact;
  logic p_free_cell;
  logic p_list_once;
  logic p_list_no_underflow;
  logic p_list_bound;
  logic p_walker_path;

  assign p_alloc_free = !alloc_any || (alloc_cell[alloc_port] < CELL_W'(NUM_CELLS) &&
      !held_q[alloc_index] && (pool_q[alloc_index] || !used_q[alloc_index]));
  assign p_alloc_count_zero = !alloc_any || alloc_count == '0;
  assign p_free_count = free_cells == free_q;
  assign p_free_exact = list_push == free_due;
  assign p_free_cell = !list_push || list_cell == free_due_cell;
  assign p_list_once = !list_push || (!pool_q[list_cell] && !held_q[list_cell]);
  assign p_list_no_underflow = !list_fetch || list_count != '0;
  assign p_list_bound = list_count <= (CIDX_W + 1)'(NUM_CELLS);
  assign p_walker_path = !walker_gnt ||
      (walk_left_q != '0 && walker_cell == walk_cells_q[walk_step_q]);

`ifdef FORMAL
  always_comb begin
    assume (env_ok);
    if (rst_n) begin
      assert (p_alloc_free);
      assert (p_alloc_count_zero);
      assert (p_free_count);
      assert (p_free_exact);
      assert (p_free_cell);
      assert (p_list_once);
      assert (p_list_no_underflow);
      assert (p_list_bound);
      assert (p_walker_path);
      c_alloc_beside_held: cover (scenario_alloc_beside_held);
      c_last_of_copies: cover (scenario_last_of_copies);
      c_walker_second: cover (scenario_walker_second);
      c_count_rise: cover (scenario_count_rise);
`ifdef WARM_START
      c_alloc_reused: cover (scenario_alloc_reused);
`endif
    end
  end
`else
  a_env_legal: assert property (@(posedge clk) disable iff (!rst_n) env_ok);
  a_alloc_free: assert property (@(posedge clk) disable iff (!rst_n)
    alloc_any |-> !held_q[alloc_index] && (pool_q[alloc_index] || !used_q[alloc_index]));
  a_alloc_count_zero: assert property (@(posedge clk) disable iff (!rst_n)
    alloc_any |-> alloc_count == '0);
  a_free_count: assert property (@(posedge clk) disable iff (!rst_n) free_cells == free_q);
  a_free_exact: assert property (@(posedge clk) disable iff (!rst_n)
    op_frees |-> ##FREE_STAGE list_push && list_cell == $past(op_cell, FREE_STAGE));
  a_free_only_last: assert property (@(posedge clk) disable iff (!rst_n)
    list_push |-> $past(op_frees, FREE_STAGE));
  a_list_once: assert property (@(posedge clk) disable iff (!rst_n)
    list_push |-> !pool_q[list_cell] && !held_q[list_cell]);
  a_list_no_underflow: assert property (@(posedge clk) disable iff (!rst_n)
    list_fetch |-> list_count != '0);
  a_list_bound: assert property (@(posedge clk) disable iff (!rst_n)
    list_count <= (CIDX_W + 1)'(NUM_CELLS));
  a_walker_path: assert property (@(posedge clk) disable iff (!rst_n)
    walker_gnt |-> walk_left_q != '0 && walker_cell == walk_cells_q[walk_step_q]);

  // Cover hits, reported at the end of the run
  int unsigned c_alloc_beside_held_hits = 0;
  int unsigned c_last_of_copies_hits = 0;
  int unsigned c_walker_second_hits = 0;
  int unsigned c_count_rise_hits = 0;
  int unsigned c_alloc_reused_hits = 0;

  c_alloc_beside_held_sva: cover property (@(posedge clk) disable iff (!rst_n)
    scenario_alloc_beside_held)
    c_alloc_beside_held_hits++;
  c_last_of_copies_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_last_of_copies)
    c_last_of_copies_hits++;
  c_walker_second_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_walker_second)
    c_walker_second_hits++;
  c_count_rise_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_count_rise)
    c_count_rise_hits++;
  c_alloc_reused_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_alloc_reused)
    c_alloc_reused_hits++;

  function automatic int report_covers();
    int missed = 0;
    $display("%-24s %0d", "c_alloc_beside_held", c_alloc_beside_held_hits);
    missed += int'(c_alloc_beside_held_hits == 0);
    $display("%-24s %0d", "c_last_of_copies", c_last_of_copies_hits);
    missed += int'(c_last_of_copies_hits == 0);
    $display("%-24s %0d", "c_walker_second", c_walker_second_hits);
    missed += int'(c_walker_second_hits == 0);
    $display("%-24s %0d", "c_count_rise", c_count_rise_hits);
    missed += int'(c_count_rise_hits == 0);
    $display("%-24s %0d", "c_alloc_reused", c_alloc_reused_hits);
    missed += int'(c_alloc_reused_hits == 0);
    return missed;
  endfunction
`endif

endmodule
