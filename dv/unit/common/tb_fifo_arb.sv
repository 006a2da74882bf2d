// Shared FIFO and round-robin arbiter against reference models
module tb_fifo_arb;

  localparam int CYCLES = 20000;
  localparam int WIDTH = 8;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;

  int errors = 0;
  int checks = 0;

  // FIFOs of one entry, an odd depth and a power of two
  localparam int FIFOS = 3;
  localparam int FIFO_DEPTH[FIFOS] = '{1, 3, 4};

  logic [FIFOS-1:0] push;
  logic [FIFOS-1:0] pop;
  logic [FIFOS-1:0] full;
  logic [FIFOS-1:0] empty;
  logic [WIDTH-1:0] push_data[FIFOS];
  logic [WIDTH-1:0] pop_data[FIFOS];
  int count[FIFOS];

  for (genvar i = 0; i < FIFOS; i++) begin : g_fifo
    localparam int CNT_W = $clog2(FIFO_DEPTH[i] + 1);
    logic [CNT_W-1:0] fifo_count;

    gg_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(FIFO_DEPTH[i])
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push[i]),
        .push_data(push_data[i]),
        .full     (full[i]),
        .pop      (pop[i]),
        .pop_data (pop_data[i]),
        .empty    (empty[i]),
        .count    (fifo_count)
    );

    assign count[i] = int'(fifo_count);
  end

  // Arbiters of one, three and five requesters
  localparam int ARBS = 3;
  localparam int ARB_N[ARBS] = '{1, 3, 5};
  localparam int MAX_N = 5;

  logic [MAX_N-1:0] req[ARBS];
  logic [MAX_N-1:0] gnt[ARBS];
  logic [ARBS-1:0] advance;
  logic [ARBS-1:0] gnt_valid;
  int gnt_index[ARBS];

  for (genvar i = 0; i < ARBS; i++) begin : g_arb
    localparam int N = ARB_N[i];
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
    logic [N-1:0] arb_gnt;
    logic [IDX_W-1:0] arb_index;

    gg_rr_arb #(
        .N(N)
    ) u_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (req[i][N-1:0]),
        .advance  (advance[i]),
        .gnt      (arb_gnt),
        .gnt_index(arb_index),
        .gnt_valid(gnt_valid[i])
    );

    assign gnt[i] = MAX_N'(arb_gnt);
    assign gnt_index[i] = int'(arb_index);
  end

  // Reference state
  logic [WIDTH-1:0] queue[FIFOS][$];
  int last_winner[ARBS];
  int full_pushes[FIFOS];
  int empty_pops[FIFOS];
  int both_full[FIFOS];
  int wraps[ARBS];

  function automatic int expected_winner(int i);
    for (int k = last_winner[i] + 1; k < ARB_N[i]; k++) if (req[i][k]) return k;
    for (int k = 0; k < ARB_N[i]; k++) if (req[i][k]) return k;
    return -1;
  endfunction

  task automatic check_outputs();
    for (int i = 0; i < FIFOS; i++) begin
      int size = queue[i].size();
      if (full[i] !== (size == FIFO_DEPTH[i]) || empty[i] !== (size == 0) || count[i] != size) begin
        $error("FIFO of depth %0d holding %0d: full %b empty %b count %0d", FIFO_DEPTH[i], size, full[i],
               empty[i], count[i]);
        errors++;
      end else if (size > 0 && pop_data[i] !== queue[i][0]) begin
        $error("FIFO of depth %0d: head %h, expected %h", FIFO_DEPTH[i], pop_data[i], queue[i][0]);
        errors++;
      end
      checks++;
    end
    for (int i = 0; i < ARBS; i++) begin
      int winner = expected_winner(i);
      logic [MAX_N-1:0] expected_gnt = (winner < 0) ? '0 : MAX_N'(1) << winner;
      if (gnt[i] !== expected_gnt || gnt_valid[i] !== (winner >= 0) ||
          (winner >= 0 && gnt_index[i] != winner)) begin
        $error("arbiter of %0d: requests %b after winner %0d, grant %b index %0d valid %b", ARB_N[i],
               req[i], last_winner[i], gnt[i], gnt_index[i], gnt_valid[i]);
        errors++;
      end
      checks++;
    end
  endtask

  // The reference takes the inputs of each edge as the design does
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < FIFOS; i++) begin
        automatic bit can_pop = queue[i].size() > 0;
        automatic bit can_push = queue[i].size() < FIFO_DEPTH[i];
        if (push[i] && !can_push) full_pushes[i]++;
        if (pop[i] && !can_pop) empty_pops[i]++;
        if (push[i] && pop[i] && !can_push) both_full[i]++;
        if (pop[i] && can_pop) void'(queue[i].pop_front());
        if (push[i] && can_push) queue[i].push_back(push_data[i]);
      end
      for (int i = 0; i < ARBS; i++) begin
        automatic int winner = expected_winner(i);
        if (advance[i] && winner >= 0) begin
          if (winner <= last_winner[i]) wraps[i]++;
          last_winner[i] = winner;
        end
      end
    end
  end

  // Stimulus in phases that favour filling or draining, so full and empty
  // are both met often
  initial begin
    push = '0;
    pop = '0;
    advance = '0;
    foreach (req[i]) req[i] = '0;
    foreach (push_data[i]) push_data[i] = '0;
    foreach (last_winner[i]) last_winner[i] = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      automatic int fill_percent = ((cycle / 200) % 2) ? 80 : 25;
      @(negedge clk);
      check_outputs();
      for (int i = 0; i < FIFOS; i++) begin
        push[i] = $urandom_range(99) < fill_percent;
        pop[i] = $urandom_range(99) >= fill_percent;
        if ($urandom_range(9) == 0) begin
          push[i] = 1'b1;
          pop[i] = 1'b1;
        end
        push_data[i] = WIDTH'($urandom);
      end
      for (int i = 0; i < ARBS; i++) begin
        req[i] = MAX_N'($urandom) & ((MAX_N'(1) << ARB_N[i]) - 1'b1);
        advance[i] = $urandom_range(3) != 0;
      end

      // reset in mid-traffic, after which every FIFO is empty and every
      // arbiter starts again from requester 0
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        foreach (queue[i]) queue[i] = {};
        foreach (last_winner[i]) last_winner[i] = -1;
        @(negedge clk);
        check_outputs();
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    check_outputs();

    foreach (full_pushes[i])
      if (full_pushes[i] < 100 || empty_pops[i] < 100 || both_full[i] < 10) begin
        $error("FIFO of depth %0d: %0d pushes when full, %0d pops when empty, %0d of both", FIFO_DEPTH[i],
               full_pushes[i], empty_pops[i], both_full[i]);
        errors++;
      end
    foreach (wraps[i])
      if (ARB_N[i] > 1 && wraps[i] < 100) begin
        $error("arbiter of %0d: priority wrapped %0d times", ARB_N[i], wraps[i]);
        errors++;
      end
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
