// Cut-through part of a receive port. We turn the last beat of a cut-through frame's first cell
// into a header item, keep the reception bound of such a frame and end it when the bound runs
// out, and publish the write frontier of every frame with a cell. Only the eMAC unit of a
// network port builds it, and elsewhere the outputs are tied off.
module gg_rx_cut
  import gg_pkg::*;
#(
    parameter bit CUT_UNIT = 1'b0,
    parameter int TAG_W = CELL_CNT_W + 2,
    parameter int HEADER_BEAT = 15,
    localparam int BEAT_IDX_W = LEN_W - 3
) (
    input logic clk,
    input logic rst_n,
    input gg_len_t max_frame_len,
    input logic [TPB_W-1:0] txsel_rx_tpb,
    input gg_time_t tb_now,
    input logic ready_q,
    input logic in_frame_q,
    input logic beat_take,
    input logic [BEAT_IDX_W-1:0] beat_idx,
    input logic frame_cut,
    input logic frame_cut_q,
    input logic first_take,
    input logic next_take,
    input gg_cell_t spare_cell,
    input gg_cell_t head_cell_q,
    input logic eof_push,
    input gg_eof_t eof_new,
    input logic front_end,
    input gg_len_t front_len,
    input logic front_error,
    input logic [TAG_W-1:0] record_tag,
    input logic [TAG_W-1:0] ops_pushed_q,
    input logic [TAG_W-1:0] ops_granted_q,
    input logic wr_take,
    input logic op_last,

    output logic         bound_end,
    output logic         header_push,
    output gg_eof_t      header_new,
    output logic         announced_q,
    output logic         frontier_load,
    output gg_frontier_t rx_tx_frontier,
    output logic         rx_csr_bound_evt
);

  // Header item
  // It is made at the last beat of the first cell when the next cell has been taken, so the
  // frame is longer than one cell and no refusal is known yet.
  assign header_push = frame_cut && next_take && beat_idx == BEAT_IDX_W'(HEADER_BEAT);

  always_comb begin
    header_new = eof_new;
    header_new.head_cell = head_cell_q;
    header_new.tail_cell = '0;
    header_new.cell_cnt = '0;
    header_new.len = '0;
    header_new.header = 1'b1;
    header_new.announced = 1'b0;
    header_new.drop = DROP_NONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announced_q <= 1'b0;
    end else if (header_push) begin
      announced_q <= 1'b1;
    end else if (eof_push) begin
      announced_q <= 1'b0;
    end
  end

  // Reception bound
  if (CUT_UNIT) begin : g_bound
    localparam int TPB_HALF_W = (TPB_W + 1) / 2;
    localparam int PART_W = LEN_W + TPB_HALF_W;

    logic [PART_W-1:0] span_low_q;
    logic [PART_W-1:0] span_high_q;
    logic [TIME_W-1:0] span_q;
    logic [PART_W+TPB_HALF_W:0] span_sum;
    gg_time_t deadline_q;
    gg_time_t deadline_left;
    logic bound_due;
    logic expired_q;
    logic bound_evt_q;

    // The span max_frame_len x tpb + allowance is recomputed all the time in two stages, with
    // the multiply split in halves of tpb, so a new rate or length applies two cycles late
    assign span_sum = (PART_W + TPB_HALF_W + 1)'(span_low_q) +
        ((PART_W + TPB_HALF_W + 1)'(span_high_q) << TPB_HALF_W) +
        (PART_W + TPB_HALF_W + 1)'(64'(CUT_RX_ALLOW_NS) << TIME_FRAC_W);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        span_low_q  <= '0;
        span_high_q <= '0;
        span_q      <= '0;
      end else begin
        span_low_q  <= PART_W'(max_frame_len) * PART_W'(txsel_rx_tpb[TPB_HALF_W-1:0]);
        span_high_q <= PART_W'(max_frame_len) * PART_W'(txsel_rx_tpb[TPB_W-1:TPB_HALF_W]);
        // Keep the span below half the wrap, so the deadline compare stays valid
        if (span_sum[PART_W+TPB_HALF_W:TIME_W-2] != '0) begin
          span_q <= {2'b00, {(TIME_W - 2) {1'b1}}};
        end else begin
          span_q <= TIME_W'(span_sum);
        end
      end
    end

    // As with the pMAC limit, the result is kept so that a wrap of local time cannot undo it
    assign deadline_left = deadline_q - tb_now;
    assign bound_due = in_frame_q && frame_cut_q && (expired_q || deadline_left[TIME_W-1]);
    assign bound_end = bound_due && ready_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deadline_q  <= '0;
        expired_q   <= 1'b0;
        bound_evt_q <= 1'b0;
      end else begin
        if (beat_take && !in_frame_q) begin
          deadline_q <= tb_now + span_q;
        end
        if (beat_take && !in_frame_q) begin
          expired_q <= 1'b0;
        end else if (in_frame_q) begin
          expired_q <= bound_due;
        end
        bound_evt_q <= bound_end;
      end
    end

    assign rx_csr_bound_evt = bound_evt_q;
  end else begin : g_no_bound
    assign bound_end = 1'b0;
    assign rx_csr_bound_evt = 1'b0;
  end

  // Write frontier
  // Ops are counted as they are queued and granted, so a frame's granted cells are the grant
  // count less the op count at its first cell, up to the op count at its end. The frontier
  // holds an ended frame for at least a cycle. A frame that starts while the one shown has not
  // yet been shown ended waits, and a third frame that starts meanwhile replaces it.
  // An op without a link is the frame's last. A frame that fills its last allowed cell, or finds
  // no spare for the next, queues that op a beat or more before it stops, so we hold the cell
  // back from the count until the end is shown with it.
  if (CUT_UNIT) begin : g_frontier
    typedef struct packed {
      logic active;
      gg_cell_t head_cell;
      logic [TAG_W-1:0] start;
      logic known;
      logic closed;
      logic [TAG_W-1:0] stop;
      gg_len_t len;
      logic error;
    } frame_view_t;

    frame_view_t shown_q;
    frame_view_t shown_next;
    frame_view_t newest_q;
    logic newer_q;
    logic newer_next;
    logic end_cells;
    logic current_shown;
    logic can_switch;
    logic [TAG_W-1:0] granted_next;
    logic [TAG_W-1:0] lag_start;
    logic [TAG_W-1:0] lag_stop;
    logic [CELL_CNT_W-1:0] held_cells;
    logic done;
    gg_frontier_t frontier_q;
    gg_frontier_t frontier_next;

    assign end_cells = front_end;
    assign can_switch = !frontier_q.active || frontier_q.ended;
    assign frontier_load = can_switch && (first_take || newer_q);
    assign current_shown = !(newer_q && !can_switch) && !(first_take && !can_switch);

    always_comb begin
      shown_next = shown_q;
      newer_next = newer_q;
      if (first_take && can_switch) begin
        shown_next.active = 1'b1;
        shown_next.head_cell = spare_cell;
        shown_next.start = ops_pushed_q;
        shown_next.known = end_cells;
        shown_next.closed = 1'b0;
        newer_next = 1'b0;
      end else if (first_take) begin
        newer_next = 1'b1;
      end else if (newer_q && can_switch) begin
        shown_next = newest_q;
        newer_next = 1'b0;
        if (end_cells) begin
          shown_next.known = 1'b1;
        end
      end else if (end_cells && !newer_q) begin
        shown_next.known = 1'b1;
      end
      if (op_last && current_shown) begin
        shown_next.closed = 1'b1;
        shown_next.stop   = record_tag;
      end
      if (end_cells && current_shown) begin
        shown_next.stop  = record_tag;
        shown_next.len   = front_len;
        shown_next.error = front_error;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shown_q  <= '0;
        newest_q <= '0;
        newer_q  <= 1'b0;
      end else begin
        shown_q <= shown_next;
        newer_q <= newer_next;
        if (first_take) begin
          newest_q.active <= 1'b1;
          newest_q.head_cell <= spare_cell;
          newest_q.start <= ops_pushed_q;
          newest_q.known <= 1'b0;
          newest_q.closed <= 1'b0;
        end
        if (op_last) begin
          newest_q.closed <= 1'b1;
          newest_q.stop   <= record_tag;
        end
        if (end_cells) begin
          newest_q.known <= 1'b1;
          newest_q.stop  <= record_tag;
          newest_q.len   <= front_len;
          newest_q.error <= front_error;
        end
      end
    end

    assign granted_next = ops_granted_q + TAG_W'(wr_take);
    assign lag_start = granted_next - shown_next.start;
    assign lag_stop = granted_next - shown_next.stop;
    assign held_cells = CELL_CNT_W'(shown_next.stop - shown_next.start) - 1'b1;
    assign done = shown_next.known && !lag_stop[TAG_W-1];

    always_comb begin
      frontier_next = '0;
      frontier_next.active = shown_next.active;
      frontier_next.head_cell = shown_next.head_cell;
      if (done) begin
        frontier_next.cells = CELL_CNT_W'(shown_next.stop - shown_next.start);
        frontier_next.ended = 1'b1;
        frontier_next.len   = shown_next.len;
        frontier_next.error = shown_next.error;
      end else if (shown_next.closed && !lag_stop[TAG_W-1]) begin
        frontier_next.cells = held_cells;
      end else if (!lag_start[TAG_W-1]) begin
        frontier_next.cells = CELL_CNT_W'(lag_start);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frontier_q <= '0;
      end else begin
        frontier_q <= frontier_next;
      end
    end

    assign rx_tx_frontier = frontier_q;
  end else begin : g_no_frontier
    assign rx_tx_frontier = '0;
    assign frontier_load  = 1'b0;
  end

  // Inputs that only the cut-through unit reads
  if (!CUT_UNIT) begin : g_no_cut
    logic unused_cut;

    assign unused_cut = ^{
            max_frame_len,
            txsel_rx_tpb,
            tb_now,
            ready_q,
            in_frame_q,
            beat_take,
            frame_cut_q,
            first_take,
            spare_cell,
            record_tag,
            ops_pushed_q,
            ops_granted_q,
            wr_take,
            op_last,
            front_end,
            front_len,
            front_error
        };
  end

endmodule
