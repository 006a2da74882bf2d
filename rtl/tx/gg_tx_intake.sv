// Copy queue of one transmit port, completing pending copies from the end broadcast
module gg_tx_intake
  import gg_pkg::*;
#(
    parameter bit EN_CUT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic     push,
    input  gg_copy_t push_data,
    output logic     full,
    input  logic     pop,
    output gg_copy_t pop_data,
    output logic     empty,
    output logic     [1:0] count,

    input logic        cut_end_valid,
    input gg_cut_end_t cut_end
);

  localparam int DEPTH = 2;

  gg_copy_t entry_q[DEPTH];
  logic [1:0] count_q;
  logic do_push;
  logic do_pop;

  assign do_push = push && !full;
  assign do_pop = pop && !empty;
  assign full = count_q == 2'(DEPTH);
  assign empty = count_q == '0;
  assign count = count_q;
  assign pop_data = entry_q[0];

  // A copy that is handed over in the cycle of its end broadcast takes the
  // end on the way in
  function automatic gg_copy_t complete(gg_copy_t copy);
    gg_copy_t result;
    result = copy;
    if (EN_CUT && cut_end_valid && copy.desc.pending && copy.head_cell == cut_end.head_cell) begin
      result.desc.pending = 1'b0;
      result.desc.len = cut_end.len;
      result.desc.tail_cell = cut_end.tail_cell;
      result.desc.cell_cnt = cut_end.cell_cnt;
      result.desc.error = cut_end.error;
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (do_push != do_pop) begin
      count_q <= do_push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Entry 0 is the head
  always_ff @(posedge clk) begin
    if (do_pop) begin
      entry_q[0] <= (count_q == 2'd2) ? complete(entry_q[1]) : complete(push_data);
    end else if (do_push && count_q == '0) begin
      entry_q[0] <= complete(push_data);
    end else begin
      entry_q[0] <= complete(entry_q[0]);
    end

    if (do_push && count_q == 2'd1 && !do_pop) begin
      entry_q[1] <= complete(push_data);
    end else begin
      entry_q[1] <= complete(entry_q[1]);
    end
  end

endmodule
