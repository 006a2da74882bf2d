// Class activity that the credit-based shaper of one port works on.
// A class waits while its head is valid, kept over a hidden head or committed,
// and sends from the cycle after its first beat to its estimated end. The
// shaper turns these flags into one credit check for each class.
module gg_txsel_credit
  import gg_pkg::*;
  import gg_tx_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter bit EN_CBS = 1'b1,
    parameter int LEAD_CYCLES = 24,
    parameter int NUM_SRC = MAX_PORTS
) (
    input logic clk,
    input logic rst_n,

    input  logic    csr_dcmd_valid,
    input  gg_cmd_t csr_dcmd,
    output gg_rsp_t cbs_csr_rsp,

    input gg_etime_t                   now_q,
    input gg_head_t  [NUM_CLASSES-1:0] head_q,

    input logic      commit,
    input gg_class_t winner,
    input logic      commit_p,
    input gg_class_t class_p,
    input logic      txsel_qm_deq_valid,
    input gg_class_t deq_class,
    input logic      txsel_qm_deq_valid_p,
    input gg_class_t deq_class_p,

    input logic      pending_q,
    input gg_class_t pending_class_q,
    input logic      pending_p_q,
    input gg_class_t pending_class_p_q,

    input logic      start_seen_q,
    input gg_class_t tx_txsel_busy_class,
    input gg_etime_t tx_txsel_busy_end,
    input logic      start_seen_p_q,
    input gg_class_t busy_class_p,
    input gg_etime_t busy_end_p,

    output logic [NUM_CLASSES-1:0] credit_ok
);

  logic [NUM_CLASSES-1:0] class_waiting;
  logic [NUM_CLASSES-1:0] class_sending;
  logic [NUM_CLASSES-1:0] charge_on_q;
  logic [NUM_CLASSES-1:0] charge_left;
  gg_etime_t charge_end_q[NUM_CLASSES];

  // After a dequeue gg_qm hides the port's heads until they are up to date,
  // which takes up to QM_HEAD_LAT + NUM_SRC - 1 cycles. We hold the credit
  // of the dequeued class over that gap, so a hidden head is not taken for an
  // empty queue.
  localparam int HIDE_CYCLES = QM_HEAD_LAT + NUM_SRC - 1;
  localparam int HIDE_W = $clog2(HIDE_CYCLES + 1);

  logic [HIDE_W-1:0] hide_left_q;
  gg_class_t hide_class_q;
  logic [HIDE_W-1:0] hide_left_p_q;
  gg_class_t hide_class_p_q;
  logic [NUM_CLASSES-1:0] class_hidden;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hide_left_p_q  <= '0;
      hide_class_p_q <= '0;
    end else if (txsel_qm_deq_valid_p) begin
      hide_left_p_q  <= HIDE_W'(HIDE_CYCLES);
      hide_class_p_q <= deq_class_p;
    end else if (hide_left_p_q != '0) begin
      hide_left_p_q <= hide_left_p_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hide_left_q  <= '0;
      hide_class_q <= '0;
    end else if (txsel_qm_deq_valid) begin
      hide_left_q  <= HIDE_W'(HIDE_CYCLES);
      hide_class_q <= deq_class;
    end else if (hide_left_q != '0) begin
      hide_left_q <= hide_left_q - 1'b1;
    end
  end

  // A head leaves its queue only by our dequeue, so a class whose head was
  // valid still waits while gg_qm hides it after another class's dequeue, and
  // earns the idle slope as IEEE 802.1Q gives it. The dequeued class may be
  // empty now, so its stale head is not counted and its credit holds as above.
  logic [NUM_CLASSES-1:0] head_kept_q;
  logic [NUM_CLASSES-1:0] class_just_dequeued;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cbs_state
    assign class_hidden[c] = (hide_left_q != '0 && hide_class_q == gg_class_t'(c)) ||
        (hide_left_p_q != '0 && hide_class_p_q == gg_class_t'(c));
    assign class_just_dequeued[c] = (commit && winner == gg_class_t'(c)) ||
        (commit_p && class_p == gg_class_t'(c)) ||
        (txsel_qm_deq_valid && deq_class == gg_class_t'(c)) ||
        (txsel_qm_deq_valid_p && deq_class_p == gg_class_t'(c)) || class_hidden[c];
    assign class_waiting[c] = head_q[c].valid || head_kept_q[c] ||
        (pending_q && pending_class_q == gg_class_t'(c)) ||
        (pending_p_q && pending_class_p_q == gg_class_t'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_kept_q[c] <= 1'b0;
      end else begin
        head_kept_q[c] <= !class_just_dequeued[c] && (head_q[c].valid || head_kept_q[c]);
      end
    end

    assign charge_left[c] = charge_on_q[c] && gg_etime_after(charge_end_q[c], now_q);
    assign class_sending[c] = charge_left[c] ||
        (start_seen_q && tx_txsel_busy_class == gg_class_t'(c)) ||
        (start_seen_p_q && busy_class_p == gg_class_t'(c));
  end

  // A class is charged from the cycle after its first beat to its estimated
  // end, also when the next frame starts before that end. Drains never start
  // a charge.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_charge
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        charge_on_q[c]  <= 1'b0;
        charge_end_q[c] <= '0;
      end else if (start_seen_q && tx_txsel_busy_class == gg_class_t'(c)) begin
        charge_on_q[c]  <= 1'b1;
        charge_end_q[c] <= tx_txsel_busy_end;
      end else if (start_seen_p_q && busy_class_p == gg_class_t'(c)) begin
        charge_on_q[c]  <= 1'b1;
        charge_end_q[c] <= busy_end_p;
      end else if (charge_on_q[c] && !charge_left[c]) begin
        charge_on_q[c] <= 1'b0;
      end
    end
  end

  if (EN_CBS) begin : g_cbs
    gg_txsel_cbs #(
        .PORT_ID    (PORT_ID),
        .LEAD_CYCLES(LEAD_CYCLES)
    ) u_cbs (
        .clk           (clk),
        .rst_n         (rst_n),
        .csr_dcmd_valid(csr_dcmd_valid),
        .csr_dcmd      (csr_dcmd),
        .cbs_csr_rsp   (cbs_csr_rsp),
        .class_waiting (class_waiting),
        .class_sending (class_sending),
        .class_hidden  (class_hidden),
        .credit_ok     (credit_ok)
    );
  end else begin : g_no_cbs
    assign credit_ok = '1;

    logic unused_cbs;
    assign unused_cbs = ^{class_waiting, class_sending, class_hidden, csr_dcmd.data};
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cbs_csr_rsp <= '0;
      end else begin
        cbs_csr_rsp.valid <= csr_dcmd_valid && csr_dcmd.op == CMD_READ &&
            csr_dcmd.table_id == TBL_CBS &&
            csr_dcmd.index[CMD_INDEX_W-1:CLASS_W] == (CMD_INDEX_W - CLASS_W)'(PORT_ID);
      end
    end
  end

endmodule
