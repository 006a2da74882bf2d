// Credit-based shaper of the eight classes of one port.
// Credit is kept in bits with 16 fraction bits and moves every clock cycle by
// the send slope while the class transmits and by the idle slope while it
// waits. A class may be selected when its credit, projected over the lead
// with the slope that applies, is not negative.
module gg_txsel_cbs
  import gg_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter int LEAD_CYCLES = 24
) (
    input logic clk,
    input logic rst_n,

    input  logic    csr_dcmd_valid,
    input  gg_cmd_t csr_dcmd,
    output gg_rsp_t cbs_csr_rsp,

    input  logic [NUM_CLASSES-1:0] class_waiting,
    input  logic [NUM_CLASSES-1:0] class_sending,
    input  logic [NUM_CLASSES-1:0] class_hidden,
    output logic [NUM_CLASSES-1:0] credit_ok
);

  localparam int SLOPE_W = 32;
  localparam int CREDIT_W = 48;
  localparam int LIMIT_W = 32;

  typedef struct packed {
    logic enable;
    logic signed [LIMIT_W-1:0] lo_credit;
    logic signed [LIMIT_W-1:0] hi_credit;
    logic signed [SLOPE_W-1:0] send_slope;
    logic [SLOPE_W-1:0] idle_slope;
  } cbs_entry_t;

  cbs_entry_t entry_q[NUM_CLASSES];
  logic signed [CREDIT_W-1:0] idle_lead_q[NUM_CLASSES];
  logic signed [CREDIT_W-1:0] send_lead_q[NUM_CLASSES];
  logic signed [CREDIT_W-1:0] hi_bound_q[NUM_CLASSES];
  logic signed [CREDIT_W-1:0] lo_bound_q[NUM_CLASSES];
  logic signed [CREDIT_W-1:0] idle_neg_q[NUM_CLASSES];
  logic signed [CREDIT_W-1:0] idle_wr;
  logic signed [CREDIT_W-1:0] send_wr;
  logic signed [CREDIT_W-1:0] credit_q[NUM_CLASSES];
  cbs_entry_t entry_wr;
  logic hit;
  gg_class_t wr_class;

  assign entry_wr = cbs_entry_t'(csr_dcmd.data[$bits(cbs_entry_t)-1:0]);
  assign hit = csr_dcmd_valid && csr_dcmd.table_id == TBL_CBS &&
      csr_dcmd.index[CMD_INDEX_W-1:CLASS_W] == (CMD_INDEX_W - CLASS_W)'(PORT_ID);
  assign wr_class = csr_dcmd.index[CLASS_W-1:0];

  assign idle_wr = CREDIT_W'($signed({1'b0, entry_wr.idle_slope}));
  assign send_wr = CREDIT_W'(entry_wr.send_slope);

  // Entry write and constants. The clamp bounds are moved by one step, so the
  // credit loop compares the old credit while it adds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        entry_q[c]     <= '0;
        idle_lead_q[c] <= '0;
        hi_bound_q[c]  <= '0;
        lo_bound_q[c]  <= '0;
        idle_neg_q[c]  <= '0;
        send_lead_q[c] <= '0;
      end
    end else if (hit && csr_dcmd.op == CMD_WRITE) begin
      entry_q[wr_class]     <= entry_wr;
      idle_lead_q[wr_class] <= idle_wr * LEAD_CYCLES;
      send_lead_q[wr_class] <= send_wr * LEAD_CYCLES;
      hi_bound_q[wr_class]  <= (CREDIT_W'(entry_wr.hi_credit) <<< TIME_FRAC_W) - idle_wr;
      lo_bound_q[wr_class]  <= (CREDIT_W'(entry_wr.lo_credit) <<< TIME_FRAC_W) - send_wr;
      idle_neg_q[wr_class]  <= -idle_wr;
    end
  end

  // Read-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbs_csr_rsp <= '0;
    end else begin
      cbs_csr_rsp.valid <= hit && csr_dcmd.op == CMD_READ;
      cbs_csr_rsp.data  <= (hit && csr_dcmd.op == CMD_READ) ? CMD_DATA_W'(entry_q[wr_class]) : '0;
    end
  end

  // Credit per class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic signed [CREDIT_W-1:0] idle_step;
    logic signed [CREDIT_W-1:0] send_step;
    logic signed [CREDIT_W-1:0] hi_limit;
    logic signed [CREDIT_W-1:0] lo_limit;
    logic signed [CREDIT_W-1:0] projected;

    assign idle_step = credit_q[c] + CREDIT_W'($signed({1'b0, entry_q[c].idle_slope}));
    assign send_step = credit_q[c] + CREDIT_W'(entry_q[c].send_slope);
    assign hi_limit  = CREDIT_W'(entry_q[c].hi_credit) <<< TIME_FRAC_W;
    assign lo_limit  = CREDIT_W'(entry_q[c].lo_credit) <<< TIME_FRAC_W;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[c] <= '0;
      end else if (!entry_q[c].enable) begin
        credit_q[c] <= '0;
      end else if (class_sending[c]) begin
        credit_q[c] <= (credit_q[c] < lo_bound_q[c]) ? lo_limit : send_step;
      end else if (class_waiting[c]) begin
        credit_q[c] <= (credit_q[c] > hi_bound_q[c]) ? hi_limit : idle_step;
      end else if (class_hidden[c]) begin
        credit_q[c] <= credit_q[c];
      end else if (credit_q[c] < 0) begin
        credit_q[c] <= (credit_q[c] > idle_neg_q[c]) ? '0 : idle_step;
      end else begin
        credit_q[c] <= '0;
      end
    end

    // Projection to the judged start
    assign projected = credit_q[c] + (class_sending[c] ? send_lead_q[c] : idle_lead_q[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_ok[c] <= 1'b1;
      end else begin
        credit_ok[c] <= !entry_q[c].enable || projected >= 0;
      end
    end
  end

endmodule
