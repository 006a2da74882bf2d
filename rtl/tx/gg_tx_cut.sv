// Write frontier and end of the cut-through copy that a transmit port reads.
// We follow the writer's frontier from the copy's setup, count its cells
// written and take the frame's end from the frontier or from gg_qm's end
// broadcast, whichever shows it first. The first beat of the copy is held
// until the frontier leads it by the grant bounds and the transmit pipeline.
module gg_tx_cut
  import gg_pkg::*;
  import gg_tx_pkg::*;
#(
    parameter int NUM_SRC = 13,
    // Grant bound of the buffer's bounded class, in cycles
    parameter int BOUND = 28
) (
    input logic      clk,
    input logic      rst_n,
    input gg_etime_t now_ext,

    input logic                  load,
    input logic                  load_open,
    input gg_cell_t              load_head,
    input gg_port_t              load_port,
    input logic                  load_quarter,
    input logic      [TPB_W-1:0] tpb,

    input gg_frontier_t [NUM_SRC-1:0] rx_tx_frontier,
    input logic                       cut_end_valid,
    input gg_cut_end_t                cut_end,

    input  logic [CELL_CNT_W-1:0] granted,
    output logic                  open,
    output logic [CELL_CNT_W-1:0] written,
    output logic                  ready,
    output logic                  end_valid,
    output gg_len_t               end_len,
    output logic [CELL_CNT_W-1:0] end_cells,
    output logic                  end_error
);

  // Two bound waits and nine cycles of frontier, read and transmit pipeline
  localparam int LEAD_CYCLES = 2 * BOUND + 9;
  localparam gg_time_t CYCLE_TIME = gg_time_t'(3125 << TIME_FRAC_W) / gg_time_t'(1000);
  localparam gg_time_t LEAD_TIME = gg_time_t'(LEAD_CYCLES) * CYCLE_TIME;
  localparam int SRC_W = $clog2(NUM_SRC);

  logic open_q;
  gg_cell_t head_q;
  gg_port_t port_q;
  logic quarter_q;
  logic [CELL_CNT_W-1:0] written_q;
  logic seen_q;
  gg_etime_t deadline_q;
  logic ready_q;

  // Frontier of the copy's writer
  logic track;
  gg_cell_t track_head;
  gg_port_t track_port;
  gg_frontier_t front;
  logic front_match;
  logic front_end;
  logic bcast_end;
  logic [CELL_CNT_W-1:0] need;
  logic [CELL_CNT_W-1:0] written_next;

  assign track = load ? load_open : open_q;
  assign track_head = load ? load_head : head_q;
  assign track_port = load ? load_port : port_q;
  assign front = rx_tx_frontier[SRC_W'(track_port)];
  assign front_match = (front.active || front.ended) && front.head_cell == track_head;
  assign front_end = track && front_match && front.ended;
  assign bcast_end = track && cut_end_valid && cut_end.head_cell == track_head;
  assign need = (load ? load_quarter : quarter_q) ? CELL_CNT_W'(1) : CELL_CNT_W'(2);
  assign written_next = (track && front_match) ? front.cells : (load ? '0 : written_q);

  // Wait after the needed cells are written, K x 3.125 ns less the time the
  // egress takes for the bytes already ahead of the next cell. Each cell the
  // frontier shows beyond the needed ones is another 128 bytes ahead, so a
  // copy set up behind its writer waits less, and with three more it never
  // waits at any rate we run. The ready flag is registered, so we compare
  // with a deadline 3 ns early, which is less than one cycle at any rate trim.
  localparam gg_time_t EARLY_TIME = gg_time_t'(3) << TIME_FRAC_W;
  localparam int EXTRA_MAX = 3;

  gg_time_t [1:0][EXTRA_MAX:0] wait_table_q;
  logic select_quarter;
  logic [CELL_CNT_W-1:0] extra_cells;
  logic [1:0] extra_index;

  for (genvar quarter = 0; quarter < 2; quarter++) begin : g_wait_case
    for (genvar extra = 0; extra <= EXTRA_MAX; extra++) begin : g_wait_extra
      gg_time_t ahead_time;

      assign ahead_time = (quarter != 0 ? (gg_time_t'(tpb) << 6) + (gg_time_t'(tpb) << 5) :
          gg_time_t'(tpb) << 7) + gg_time_t'(extra) * (gg_time_t'(tpb) << 7) + EARLY_TIME;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_table_q[quarter][extra] <= LEAD_TIME;
        end else begin
          wait_table_q[quarter][extra] <= (LEAD_TIME > ahead_time) ? LEAD_TIME - ahead_time : '0;
        end
      end
    end
  end

  assign select_quarter = load ? load_quarter : quarter_q;
  assign extra_cells = written_next - need;
  assign extra_index = (extra_cells > CELL_CNT_W'(EXTRA_MAX)) ? 2'(EXTRA_MAX) : extra_cells[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      head_q     <= '0;
      port_q     <= '0;
      quarter_q  <= 1'b0;
      written_q  <= '0;
      seen_q     <= 1'b0;
      deadline_q <= '0;
      ready_q    <= 1'b0;
      end_valid  <= 1'b0;
      end_len    <= '0;
      end_cells  <= '0;
      end_error  <= 1'b0;
    end else begin
      if (load) begin
        head_q    <= load_head;
        port_q    <= load_port;
        quarter_q <= load_quarter;
      end

      open_q    <= track && !front_end && !bcast_end;
      written_q <= written_next;

      if (track && (load || !seen_q) && written_next >= need) begin
        seen_q     <= 1'b1;
        deadline_q <= now_ext + ETIME_W'(wait_table_q[select_quarter][extra_index]);
      end else if (load) begin
        seen_q <= 1'b0;
      end
      ready_q <= !load && seen_q && !gg_etime_after(deadline_q, now_ext) && granted >= need;

      end_valid <= front_end || bcast_end;
      if (bcast_end) begin
        end_len   <= gg_stored_len(cut_end.len, cut_end.cell_cnt);
        end_cells <= cut_end.cell_cnt;
        end_error <= cut_end.error;
      end else if (front_end) begin
        end_len   <= gg_stored_len(front.len, front.cells);
        end_cells <= front.cells;
        end_error <= front.error;
      end
    end
  end

  logic unused_tail;

  assign unused_tail = ^cut_end.tail_cell;
  assign open = open_q;
  assign written = written_q;
  assign ready = ready_q;

endmodule
