// Flop FIFO with the head word visible while not empty
module gg_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,
    input  logic             pop,
    output logic [WIDTH-1:0] pop_data,
    output logic             empty,
    output logic [CNT_W-1:0] count
);

  logic [CNT_W-1:0] count_q;
  logic do_push;
  logic do_pop;

  assign do_push = push && !full;
  assign do_pop = pop && !empty;
  assign full = count_q == CNT_W'(DEPTH);
  assign empty = count_q == '0;
  assign count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (do_push != do_pop) begin
      count_q <= do_push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Storage
  if (DEPTH == 1) begin : g_single
    // One entry needs no pointers, and a one-bit pointer would index past the array
    logic [WIDTH-1:0] word_q;

    always_ff @(posedge clk) begin
      if (do_push) begin
        word_q <= push_data;
      end
    end

    assign pop_data = word_q;
  end else begin : g_ring
    localparam int PTR_W = $clog2(DEPTH);

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [PTR_W-1:0] wr_ptr_q;
    logic [PTR_W-1:0] rd_ptr_q;

    function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
      return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
    endfunction

    always_ff @(posedge clk) begin
      if (do_push) begin
        mem_q[wr_ptr_q] <= push_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (do_push) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (do_pop) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
      end
    end

    // Read port. Below a power of two the pointer can name words past the
    // array, so we select with a one-hot mux and no index ever reaches out.
    if (DEPTH == 2 ** PTR_W) begin : g_read_index
      assign pop_data = mem_q[rd_ptr_q];
    end else begin : g_read_select
      always_comb begin
        pop_data = '0;
        for (int i = 0; i < DEPTH; i++) begin
          pop_data |= mem_q[i] & {WIDTH{rd_ptr_q == PTR_W'(i)}};
        end
      end
    end
  end

endmodule
