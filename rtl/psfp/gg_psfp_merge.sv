// Merge of frame records and commits into the ingress pipeline. Every cycle
// with last-beat pulses pushes one port mask onto the order FIFO, and a
// commit accepted in that cycle rides on the same entry behind the frames.
// We issue the head entry's sources in port order as their records arrive,
// a port's eMAC ahead of its pMAC, a frame at most every other cycle and only
// against a queue credit, and fill the remaining cycles with commits and
// sweep ops.
module gg_psfp_merge
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_SRC = NUM_PORTS,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0,
    parameter int SWEEP_COUNT = 512,
    parameter int EOF_DEPTH = 4,
    parameter int CMD_DEPTH = 4,
    parameter int SRC_DEPTH = RX_RECORD_DEPTH,
    // Every order entry holds a pulse whose record has not gone, or a commit.
    // A source holds up to SRC_DEPTH records of its own and EOF_DEPTH in our
    // queue, and its pulses cannot be held back, so this is the most we hold.
    localparam int ORDER_DEPTH = NUM_SRC * (SRC_DEPTH + EOF_DEPTH) + CMD_DEPTH
) (
    input logic     clk,
    input logic     rst_n,
    input logic     init_done,
    input gg_time_t tb_now,

    input  logic    [NUM_SRC-1:0] rx_psfp_last,
    input  logic    [NUM_SRC-1:0] rx_psfp_eof_valid,
    output logic    [NUM_SRC-1:0] psfp_rx_eof_ready,
    input  gg_eof_t [NUM_SRC-1:0] rx_psfp_eof,

    input  logic    csr_psfp_cmd_valid,
    output logic    psfp_csr_cmd_ready,
    input  gg_cmd_t csr_psfp_cmd,

    input  logic     qm_psfp_credit,
    output gg_item_t psfp_lkp_item
);

  localparam int EOF_W = $bits(gg_eof_t);
  localparam int ORDER_W = NUM_SRC + 1;
  localparam int COMMIT_W = $bits(gg_cmd_t) + TIME_W;
  localparam int CREDIT_W = $clog2(QM_IN_CREDITS + 1);
  localparam int SWEEP_W = (SWEEP_COUNT > 1) ? $clog2(SWEEP_COUNT) : 1;
  // A forced sweep after seven quiet cycles keeps the gap at eight or less,
  // because a frame can delay it by one cycle only.
  localparam int SWEEP_FORCE = 7;
  localparam int SWEEP_FILL = 4;
  localparam int GAP_W = 3;

  typedef struct packed {
    logic commit;
    logic [NUM_SRC-1:0] slots;
  } order_t;

  // Issue slot of a source: the ports in ascending order, each port's pMAC
  // right behind its eMAC
  function automatic int slot_of(int source);
    int port;
    int slot;
    port = (source < NUM_PORTS) ? source : gg_pmac_port(PMAC_PORTS, source - NUM_PORTS);
    slot = port + int'(source >= NUM_PORTS);
    for (int q = 0; q < MAX_PORTS; q++) begin
      if (PMAC_PORTS[q] && q < port) begin
        slot++;
      end
    end
    return slot;
  endfunction

  typedef struct packed {
    gg_cmd_t  cmd;
    gg_time_t accepted;
  } commit_t;

  // EOF record queues. The counts are not needed because full and empty say
  // all the issue logic uses.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SRC-1:0][$clog2(EOF_DEPTH+1)-1:0] eof_count;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic [$clog2(CMD_DEPTH+1)-1:0] commit_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_SRC-1:0] slot_last;
  logic [NUM_SRC-1:0] eof_full;
  logic [NUM_SRC-1:0] eof_empty;
  logic [NUM_SRC-1:0] eof_pop;
  gg_eof_t [NUM_SRC-1:0] eof_head;

  // Order and commit FIFOs
  logic order_push;
  order_t order_push_data;
  logic order_full;
  logic order_pop;
  order_t order_head;
  logic order_empty;
  logic commit_push;
  commit_t commit_push_data;
  logic commit_full;
  logic commit_pop;
  commit_t commit_head;
  logic commit_empty;
  logic cmd_accept;

  // Issue state
  logic [NUM_SRC-1:0] issued_q;
  logic [NUM_SRC-1:0] remaining;
  logic [NUM_SRC-1:0] next_slot_onehot;
  logic next_ready;
  gg_eof_t next_record;
  logic [CREDIT_W-1:0] credits_q;
  logic frame_last_q;
  logic [GAP_W-1:0] sweep_gap_q;
  logic [SWEEP_W-1:0] sweep_index_q;
  logic issue_frame;
  logic issue_commit;
  logic issue_sweep;
  logic commit_due;
  gg_item_t item_d;

  // Record queues, kept in slot order
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_eof
    localparam int SLOT = slot_of(s);

    assign slot_last[SLOT] = rx_psfp_last[s];
    assign psfp_rx_eof_ready[s] = init_done && !eof_full[SLOT];

    gg_fifo #(
        .WIDTH(EOF_W),
        .DEPTH(EOF_DEPTH)
    ) u_eof_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (rx_psfp_eof_valid[s]),
        .push_data(rx_psfp_eof[s]),
        .full     (eof_full[SLOT]),
        .pop      (eof_pop[SLOT]),
        .pop_data (eof_head[SLOT]),
        .empty    (eof_empty[SLOT]),
        .count    (eof_count[SLOT])
    );
  end

  // Order entry for this cycle
  assign cmd_accept = csr_psfp_cmd_valid && psfp_csr_cmd_ready;
  assign order_push = (slot_last != '0) || cmd_accept;
  assign order_push_data = '{commit: cmd_accept, slots: slot_last};
  assign commit_push = cmd_accept;
  assign commit_push_data = '{cmd: csr_psfp_cmd, accepted: tb_now};
  assign psfp_csr_cmd_ready = init_done && !commit_full;

  gg_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (order_push),
      .push_data(order_push_data),
      .full     (order_full),
      .pop      (order_pop),
      .pop_data (order_head),
      .empty    (order_empty),
      .count    (order_count)
  );

  gg_fifo #(
      .WIDTH(COMMIT_W),
      .DEPTH(CMD_DEPTH)
  ) u_commit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (commit_push),
      .push_data(commit_push_data),
      .full     (commit_full),
      .pop      (commit_pop),
      .pop_data (commit_head),
      .empty    (commit_empty),
      .count    (commit_count)
  );

  // Lowest slot of the head entry still to go
  assign remaining = order_empty ? '0 : order_head.slots & ~issued_q;
  assign next_slot_onehot = remaining & (~remaining + 1'b1);

  always_comb begin
    next_record = '0;
    for (int i = 0; i < NUM_SRC; i++) begin
      if (next_slot_onehot[i]) begin
        next_record = next_record | eof_head[i];
      end
    end
  end

  assign next_ready = (next_slot_onehot & ~eof_empty) != '0;

  // Issue choice
  assign issue_frame = init_done && next_ready && !frame_last_q && credits_q != '0;
  assign commit_due = !order_empty && remaining == '0 && order_head.commit;
  assign issue_sweep = init_done && !issue_frame &&
      (sweep_gap_q >= GAP_W'(SWEEP_FORCE - 1) ||
       (!commit_due && sweep_gap_q >= GAP_W'(SWEEP_FILL - 1)));
  assign issue_commit = init_done && commit_due && !issue_frame && !issue_sweep;

  assign eof_pop = issue_frame ? next_slot_onehot : '0;
  assign commit_pop = issue_commit;
  assign order_pop = (issue_frame && remaining == next_slot_onehot && !order_head.commit) ||
      issue_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (order_pop) begin
      issued_q <= '0;
    end else if (issue_frame) begin
      issued_q <= issued_q | next_slot_onehot;
    end
  end

  // Credits for the queue manager's input queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(QM_IN_CREDITS);
    end else if (issue_frame != qm_psfp_credit) begin
      credits_q <= issue_frame ? credits_q - 1'b1 : credits_q + 1'b1;
    end
  end

  // Sweep cadence and index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_last_q  <= 1'b0;
      sweep_gap_q   <= '0;
      sweep_index_q <= '0;
    end else begin
      frame_last_q <= issue_frame;
      if (issue_sweep) begin
        sweep_gap_q   <= '0;
        sweep_index_q <= (sweep_index_q == SWEEP_W'(SWEEP_COUNT - 1)) ? '0 : sweep_index_q + 1'b1;
      end else if (init_done && sweep_gap_q != '1) begin
        sweep_gap_q <= sweep_gap_q + 1'b1;
      end
    end
  end

  // Item out
  always_comb begin
    item_d = '0;
    item_d.now = tb_now;
    if (issue_frame) begin
      item_d.kind = ITEM_FRAME;
      item_d.eof  = next_record;
    end else if (issue_commit) begin
      item_d.kind = ITEM_CMD;
      item_d.cmd = commit_head.cmd;
      item_d.eof.t_eof = commit_head.accepted;
    end else if (issue_sweep) begin
      item_d.kind = ITEM_SWEEP;
      item_d.sweep_index = CMD_INDEX_W'(sweep_index_q);
    end else begin
      item_d.kind = ITEM_NOP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psfp_lkp_item <= '0;
    end else begin
      psfp_lkp_item <= item_d;
    end
  end

endmodule
