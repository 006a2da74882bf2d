// Cell reader of one port's transmit path.
// We walk a copy's cell chain from its head cell, one buffer read per cell,
// and ask for a cell only when the word FIFO has room for all of its words,
// counting the words still in flight from the buffer. A cut-through copy that
// is still open reads only the cells that its writer's frontier shows written,
// and its end gives the cells and bytes left behind the cells read so far.
module gg_tx_read
  import gg_pkg::*;
#(
    parameter int FIFO_WORDS = 16,
    parameter int URGENT_WORDS = 8,
    localparam int WCNT_W = $clog2(FIFO_WORDS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                      setup_push,
    input gg_cell_t                  setup_head,
    input logic     [CELL_CNT_W-1:0] setup_cells,
    input gg_len_t                   setup_len,
    input logic     [    COPY_W-1:0] setup_copies,
    input gg_port_t                  setup_port,
    input logic                      setup_open,
    input logic                      rd_cut,

    input logic                     cut_end_valid,
    input gg_len_t                  cut_end_len,
    input logic    [CELL_CNT_W-1:0] cut_end_cells,
    input logic    [CELL_CNT_W-1:0] cut_written,

    input logic [WCNT_W-1:0] word_count,

    output logic       tx_bm_rd_req,
    output gg_rd_req_t tx_bm_rd,
    input  logic       bm_tx_rd_gnt,
    input  logic       bm_tx_rd_valid,
    input  logic       bm_tx_link_valid,
    input  gg_cell_t   bm_tx_link,

    output logic                  rd_active_q,
    output logic                  rd_open_q,
    output logic [CELL_CNT_W-1:0] rd_index_q,
    output logic [     LEN_W-1:0] rd_granted_q,
    output logic                  rd_grant,
    output logic [    WCNT_W-1:0] inflight_q,
    output logic                  word_discard
);

  gg_cell_t rd_cell_q;
  logic [CELL_CNT_W-1:0] rd_cells_left_q;
  gg_len_t rd_bytes_left_q;
  logic rd_first_q;
  logic rd_link_wait_q;
  logic [COPY_W-1:0] rd_copies_q;
  gg_port_t rd_in_port_q;
  logic [CELL_CNT_W-1:0] skip_links_q;
  logic [CELL_CNT_W-1:0] rd_index_next;
  logic rd_written;
  logic [WORD_CNT_W-1:0] rd_words;
  logic [WCNT_W:0] room;
  logic [WCNT_W:0] level;
  logic rd_last_cell;
  logic rd_wait_q;
  logic link_take;
  logic rd_empty;
  logic [FIFO_WORDS-1:0] discard_q;
  logic [FIFO_WORDS-1:0] discard_next;

  // Every cell that the frontier shows written before the end is full. It
  // holds the frame's last bytes only when storing stopped on the first beat
  // of the cell taken after it, which leaves that cell without a byte and
  // counted with the end. We still read the empty cell, to release it, with
  // one word that is dropped on its return.
  assign rd_empty = !rd_open_q && rd_bytes_left_q == '0;
  assign rd_words = (rd_open_q || rd_bytes_left_q >= LEN_W'(CELL_BYTES)) ?
      WORD_CNT_W'(WORDS_PER_CELL) :
      rd_empty ? WORD_CNT_W'(1) : WORD_CNT_W'((rd_bytes_left_q + LEN_W'(WORD_BYTES - 1)) >> 5);
  assign level = (WCNT_W + 1)'(word_count) + (WCNT_W + 1)'(inflight_q);
  assign room = (WCNT_W + 1)'(FIFO_WORDS) - level;
  // A read granted in the cycle the end arrives can be the last stored cell
  // of an errored frame, so the end's cell count decides there
  assign rd_last_cell = rd_open_q ?
      (cut_end_valid && (CELL_CNT_W + 1)'(rd_index_q) + 1'b1 == (CELL_CNT_W + 1)'(cut_end_cells)) :
      rd_cells_left_q == CELL_CNT_W'(1);
  // The frontier shows the last cell in the cycle its end reaches the
  // reader, and that cell's words are known only in the next cycle, so no new
  // read goes out in that cycle. A read that already waits stays up, because
  // a request must not be withdrawn before its grant. It is of a cell counted
  // before the end, which is full.
  assign rd_written = !rd_open_q || rd_wait_q || (rd_index_q < cut_written && !cut_end_valid);
  assign rd_index_next = rd_index_q + CELL_CNT_W'(rd_grant);
  assign rd_grant = tx_bm_rd_req && bm_tx_rd_gnt;
  assign link_take = bm_tx_link_valid && skip_links_q == '0;

  // The head cell of a cut-through frame holds one reference more than its
  // copies until gg_qm drops it, and every continuing read of a cut-through
  // copy is urgent so that the start rule's bound holds.
  assign tx_bm_rd_req = rd_active_q && !rd_link_wait_q && rd_written &&
      room >= (WCNT_W + 1)'(rd_words);
  assign tx_bm_rd = '{
          cell_index: rd_cell_q,
          first: rd_first_q,
          urgent: !rd_first_q && (rd_cut || level < (WCNT_W + 1)'(URGENT_WORDS)),
          words: rd_words,
          copies: rd_copies_q + COPY_W'(rd_first_q && rd_cut),
          in_port: rd_in_port_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q     <= 1'b0;
      rd_cell_q       <= '0;
      rd_cells_left_q <= '0;
      rd_bytes_left_q <= '0;
      rd_first_q      <= 1'b0;
      rd_link_wait_q  <= 1'b0;
      rd_copies_q     <= '0;
      rd_in_port_q    <= '0;
      rd_granted_q    <= '0;
      rd_open_q       <= 1'b0;
      rd_index_q      <= '0;
    end else begin
      if (setup_push) begin
        rd_active_q     <= 1'b1;
        rd_cell_q       <= setup_head;
        rd_cells_left_q <= setup_cells;
        rd_bytes_left_q <= setup_len;
        rd_first_q      <= 1'b1;
        rd_link_wait_q  <= 1'b0;
        rd_copies_q     <= setup_copies;
        rd_in_port_q    <= setup_port;
        rd_granted_q    <= '0;
        rd_open_q       <= setup_open;
        rd_index_q      <= '0;
      end else if (rd_grant) begin
        rd_active_q     <= !rd_last_cell;
        rd_link_wait_q  <= !rd_last_cell;
        rd_first_q      <= 1'b0;
        rd_cells_left_q <= rd_cells_left_q - 1'b1;
        rd_bytes_left_q <= rd_last_cell ? '0 : rd_bytes_left_q - LEN_W'(CELL_BYTES);
        rd_granted_q    <= rd_granted_q + (rd_empty ? '0 : LEN_W'(rd_words));
      end else if (link_take && rd_link_wait_q) begin
        rd_link_wait_q <= 1'b0;
        rd_cell_q      <= bm_tx_link;
      end

      if (!setup_push) begin
        rd_index_q <= rd_index_next;
      end

      // The end of an open copy gives the cells and bytes left behind the
      // cells read so far
      if (cut_end_valid) begin
        rd_open_q       <= 1'b0;
        rd_cells_left_q <= cut_end_cells - rd_index_next;
        rd_bytes_left_q <= cut_end_len - (LEN_W'(rd_index_next) << $clog2(CELL_BYTES));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q <= 1'b0;
    end else begin
      rd_wait_q <= tx_bm_rd_req && !bm_tx_rd_gnt;
    end
  end

  // Links of last cells are not needed and are skipped in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_links_q <= '0;
    end else if ((rd_grant && rd_last_cell) != (bm_tx_link_valid && skip_links_q != '0)) begin
      skip_links_q <= (rd_grant && rd_last_cell) ? skip_links_q + 1'b1 : skip_links_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (rd_grant || bm_tx_rd_valid) begin
      inflight_q <= inflight_q + (rd_grant ? WCNT_W'(rd_words) : '0) - WCNT_W'(bm_tx_rd_valid);
    end
  end

  // Words in flight to drop, oldest at bit 0
  always_comb begin
    discard_next = bm_tx_rd_valid ? discard_q >> 1 : discard_q;
    if (rd_grant && rd_empty) begin
      discard_next = discard_next | (FIFO_WORDS'(1) << (inflight_q - WCNT_W'(bm_tx_rd_valid)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= '0;
    end else if (rd_grant || bm_tx_rd_valid) begin
      discard_q <= discard_next;
    end
  end

  assign word_discard = discard_q[0];

endmodule
