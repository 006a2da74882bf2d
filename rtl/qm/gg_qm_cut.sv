// Cut-through frames in flight, one per network receive interface. The
// header item's admission result is kept until its EOF record completes the
// frame, so the cells returned and the copies refused never depend on
// configuration committed in between. After the descriptor write of the end,
// the end is broadcast, and descriptor reads still in flight are completed
// from the write and from the broadcast.
module gg_qm_cut
  import gg_pkg::*;
  import gg_qm_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_CELLS = 4096
) (
    input logic clk,
    input logic rst_n,

    // Header item with an admitted copy
    input logic                       start_valid,
    input gg_port_t                   start_port,
    input gg_cell_t                   start_head_cell,
    input logic      [    COPY_W-1:0] start_copies,
    input logic      [ NUM_PORTS-1:0] start_admitted,
    input logic      [ NUM_PORTS-1:0] start_refused,
    input gg_class_t [ NUM_PORTS-1:0] start_class,
    input logic      [CELL_CNT_W-1:0] start_cells,

    // EOF record that ends the frame, and the frame kept for its port
    input  logic     end_valid,
    input  gg_port_t query_port,
    output logic     query_active,
    output qm_cut_t  query_state,

    // Descriptor write of the end, one cycle after the EOF record
    input logic                             write_valid,
    input logic     [$clog2(NUM_CELLS)-1:0] write_cell,
    // Only the end fields and the ingress port are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_desc_t                         write_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Frames whose end is not yet known, seen by the head loads
    output logic     [NUM_PORTS-1:0] open_valid,
    output gg_cell_t [NUM_PORTS-1:0] open_cell,

    // Descriptor read for a copy, one cycle after its grant
    input  gg_cell_t read_cell,
    input  gg_desc_t read_desc,
    output gg_desc_t read_done_desc,

    output logic        qm_tx_cut_end_valid,
    output gg_cut_end_t qm_tx_cut_end
);

  // The host port never cuts through
  localparam int CUT_IFS = NUM_PORTS - 1;
  localparam int CELL_IDX_W = $clog2(NUM_CELLS);

  logic [CUT_IFS-1:0] active_q;
  logic [CUT_IFS-1:0] open_q;
  qm_cut_t [CUT_IFS-1:0] state_q;
  qm_cut_t start_state;

  always_comb begin
    start_state = '0;
    start_state.head_cell = start_head_cell;
    start_state.copies = start_copies;
    start_state.admitted = gg_pmask_t'(start_admitted);
    start_state.refused = gg_pmask_t'(start_refused);
    for (int p = 0; p < NUM_PORTS; p++) begin
      start_state.tclass[p] = start_class[p];
    end
    start_state.cells = start_cells;
  end

  // A frame is active until its EOF record passes admission, and open for
  // the head loads until its descriptor write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      open_q   <= '0;
    end else begin
      for (int i = 0; i < CUT_IFS; i++) begin
        if (start_valid && start_port == gg_port_t'(i)) begin
          active_q[i] <= 1'b1;
          open_q[i]   <= 1'b1;
        end else begin
          if (end_valid && query_port == gg_port_t'(i)) begin
            active_q[i] <= 1'b0;
          end
          if (write_valid && write_desc.in_port == gg_port_t'(i)) begin
            open_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < CUT_IFS; i++) begin
      if (start_valid && start_port == gg_port_t'(i)) begin
        state_q[i] <= start_state;
      end
    end
  end

  // Interface of the frame in the admission stage, by compare because the
  // port field can pass the interface count
  always_comb begin
    query_active = 1'b0;
    query_state  = '0;
    for (int i = 0; i < CUT_IFS; i++) begin
      if (query_port == gg_port_t'(i)) begin
        query_active = active_q[i];
        query_state  = state_q[i];
      end
    end
  end

  always_comb begin
    open_valid = '0;
    open_cell  = '0;
    for (int i = 0; i < CUT_IFS; i++) begin
      open_valid[i] = open_q[i];
      open_cell[i]  = state_q[i].head_cell;
    end
  end

  // End broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_tx_cut_end_valid <= 1'b0;
      qm_tx_cut_end <= '0;
    end else begin
      qm_tx_cut_end_valid <= write_valid;
      if (write_valid) begin
        qm_tx_cut_end.head_cell <= gg_cell_t'(write_cell);
        qm_tx_cut_end.tail_cell <= write_desc.tail_cell;
        qm_tx_cut_end.cell_cnt <= write_desc.cell_cnt;
        qm_tx_cut_end.len <= write_desc.len;
        qm_tx_cut_end.error <= write_desc.error;
      end
    end
  end

  // A descriptor read in the cycle before the write, or in the cycle of the
  // write, returns the pending descriptor. We patch the end in from the write
  // and from the broadcast, so every copy handed on from the cycle of the
  // broadcast on is complete.
  always_comb begin
    read_done_desc = read_desc;
    if (write_valid && write_cell == read_cell[CELL_IDX_W-1:0]) begin
      read_done_desc.tail_cell = write_desc.tail_cell;
      read_done_desc.cell_cnt = write_desc.cell_cnt;
      read_done_desc.len = write_desc.len;
      read_done_desc.error = write_desc.error;
      read_done_desc.pending = 1'b0;
    end else if (qm_tx_cut_end_valid && qm_tx_cut_end.head_cell == read_cell) begin
      read_done_desc.tail_cell = qm_tx_cut_end.tail_cell;
      read_done_desc.cell_cnt = qm_tx_cut_end.cell_cnt;
      read_done_desc.len = qm_tx_cut_end.len;
      read_done_desc.error = qm_tx_cut_end.error;
      read_done_desc.pending = 1'b0;
    end
  end

endmodule
