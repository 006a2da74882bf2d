// Egress admission of frame copies. Every destination port of a frame is
// checked at once against its cell count in the frame's class and its queue
// entry count, each allowed a reserve plus a power-of-two share of what is
// free. Counts rise when a frame is admitted and fall on transmit release
// (cells, from either channel of the port), on the return of a cut-through
// frame's unused bound (cells) and on dequeue (entries).
module gg_qm_admit
  import gg_pkg::*;
  import gg_qm_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_CELLS = 4096,
    parameter int NUM_SRC = NUM_PORTS,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0
) (
    input logic clk,
    input logic rst_n,

    input qm_admit_t [NUM_PORTS-1:0] cfg_admit,
    input logic      [     CELL_W:0] bm_qm_free_cells,

    input  logic                       frame_valid,
    input  logic      [ NUM_PORTS-1:0] frame_dst,
    input  gg_class_t [ NUM_PORTS-1:0] frame_class,
    input  logic      [CELL_CNT_W-1:0] frame_cells,
    input  logic      [CELL_CNT_W-1:0] frame_cells_next,
    input  logic                       frame_commit,
    output logic      [ NUM_PORTS-1:0] frame_admitted,
    output logic      [    COPY_W-1:0] frame_copies,

    input logic                            return_valid,
    input logic      [      NUM_PORTS-1:0] return_ports,
    input gg_class_t [      NUM_PORTS-1:0] return_class,
    input logic      [CELL_CNT_FULL_W-1:0] return_cells,

    input logic        [NUM_SRC-1:0] tx_qm_release_valid,
    input gg_release_t [NUM_SRC-1:0] tx_qm_release,

    input logic     entry_release_valid,
    input gg_port_t entry_release_port,

    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_FULL_W-1:0] port_cells,
    output logic [NUM_PORTS-1:0][ENTRY_W:0] port_entries,
    output logic [ENTRY_W:0] used_entries
);

  localparam int POOL = 2 * NUM_CELLS;
  localparam int CNT_W = CELL_CNT_FULL_W;
  localparam int THR_W = CNT_W + 2;
  localparam int BUDGET_W = THR_W + 1;
  localparam int ENT_W = ENTRY_W + 1;
  localparam int ENT_THR_W = ENT_W + 1;

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CNT_W-1:0] cells_q;
  logic [NUM_PORTS-1:0][ENT_W-1:0] entries_q;
  logic [ENT_W-1:0] used_q;
  logic [NUM_PORTS-1:0][BUDGET_W-1:0] cell_budget_q;
  logic [NUM_PORTS-1:0][ENT_THR_W-1:0] entry_thr_q;

  logic [ENT_W-1:0] free_entries;
  logic pool_ok;
  logic [NUM_PORTS-1:0] cell_ok;
  logic [NUM_PORTS-1:0] entry_ok;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] release_hit;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CNT_W-1:0] release_cells;

  assign free_entries = ENT_W'(POOL) - used_q;

  // A frame never takes more copies than NUM_PORTS, so keeping that many
  // entries spare makes the free list impossible to underflow.
  assign pool_ok = used_q <= ENT_W'(POOL - NUM_PORTS);

  // Dynamic thresholds, one cycle behind the free counts. The cell threshold
  // is kept less the cell count of the frame that the next cycle checks, so
  // the check compares the class count alone and needs no adder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_budget_q <= '0;
      entry_thr_q   <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        cell_budget_q[p] <= BUDGET_W'(cfg_admit[p].cell_reserve) +
            BUDGET_W'(bm_qm_free_cells >> cfg_admit[p].cell_shift) - BUDGET_W'(frame_cells_next);
        entry_thr_q[p] <= ENT_THR_W'(cfg_admit[p].entry_reserve) +
            ENT_THR_W'(free_entries >> cfg_admit[p].entry_shift);
      end
    end
  end

  // Copy checks
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cell_ok[p]  = $signed(BUDGET_W'(cells_q[p][frame_class[p]])) <= $signed(cell_budget_q[p]);
      entry_ok[p] = ENT_THR_W'(entries_q[p]) < entry_thr_q[p];
    end
    frame_admitted = (frame_valid && pool_ok) ? (frame_dst & cell_ok & entry_ok) : '0;
    frame_copies   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      frame_copies = frame_copies + COPY_W'(frame_admitted[p]);
    end
  end

  // Releases of each port and class. Both channels of a preemption port
  // can release in the same cycle, also in the same class.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_release
    localparam int PMAC_SRC = qm_pmac_source(NUM_PORTS, NUM_SRC, PMAC_PORTS, p);

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      logic express_hit;
      logic [CNT_W-1:0] express_cells;

      assign express_hit   = tx_qm_release_valid[p] && tx_qm_release[p].tclass == gg_class_t'(c);
      assign express_cells = express_hit ? CNT_W'(tx_qm_release[p].cell_cnt) : '0;

      if (PMAC_SRC >= 0) begin : g_pmac
        logic pmac_hit;

        assign pmac_hit = tx_qm_release_valid[PMAC_SRC] &&
            tx_qm_release[PMAC_SRC].tclass == gg_class_t'(c);
        assign release_hit[p][c] = express_hit || pmac_hit;
        assign release_cells[p][c] = express_cells +
            (pmac_hit ? CNT_W'(tx_qm_release[PMAC_SRC].cell_cnt) : '0);
      end else begin : g_express
        assign release_hit[p][c]   = express_hit;
        assign release_cells[p][c] = express_cells;
      end
    end
  end

  // Counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_q   <= '0;
      entries_q <= '0;
      used_q    <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          logic add;
          logic give_back;
          add = frame_commit && frame_admitted[p] && frame_class[p] == gg_class_t'(c);
          give_back = return_valid && return_ports[p] && return_class[p] == gg_class_t'(c);
          if (add || release_hit[p][c] || give_back) begin
            cells_q[p][c] <= cells_q[p][c] + (add ? CNT_W'(frame_cells) : '0) -
                release_cells[p][c] - (give_back ? return_cells : '0);
          end
        end
        if ((frame_commit && frame_admitted[p]) ||
            (entry_release_valid && entry_release_port == gg_port_t'(p))) begin
          entries_q[p] <= entries_q[p] + ENT_W'(frame_commit && frame_admitted[p]) -
              ENT_W'(entry_release_valid && entry_release_port == gg_port_t'(p));
        end
      end
      if (frame_commit || entry_release_valid) begin
        used_q <= used_q + (frame_commit ? ENT_W'(frame_copies) : '0) - ENT_W'(entry_release_valid);
      end
    end
  end

  assign port_cells   = cells_q;
  assign port_entries = entries_q;
  assign used_entries = used_q;

endmodule
