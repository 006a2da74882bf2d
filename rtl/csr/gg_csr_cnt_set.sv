// One counter set of eight 64-bit counters per entry, kept in a live RAM and
// a snapshot RAM. Ops run through a three-stage read-modify-write pipeline
// whose last two results are forwarded to the value stage, so ops to one entry
// in adjacent cycles each see the one before. The first op of an entry that
// carries the current phase copies the value ahead of its update into the
// snapshot RAM.
module gg_csr_cnt_set #(
    parameter  int DEPTH    = 512,
    parameter  int COUNTERS = 8,
    parameter  int ADD_W    = 1,
    localparam int ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W    = 64
) (
    input logic clk,
    input logic rst_n,

    input logic              clear,
    input logic [ADDR_W-1:0] clear_addr,
    input logic              phase,

    input logic                           op_valid,
    input logic                           op_phase,
    input logic [  ADDR_W-1:0]            op_addr,
    input logic [COUNTERS-1:0][ADD_W-1:0] op_add,

    input  logic                           rd_en,
    input  logic [  ADDR_W-1:0]            rd_addr,
    output logic [COUNTERS-1:0][CNT_W-1:0] rd_data
);

  typedef logic [COUNTERS-1:0][CNT_W-1:0] entry_t;

  typedef struct packed {
    logic                           valid;
    logic                           phase;
    logic [ADDR_W-1:0]              addr;
    logic [COUNTERS-1:0][ADD_W-1:0] add;
  } op_t;

  // Pipeline registers
  op_t op_s0;
  op_t op_s1_q;
  op_t op_s2_q;

  assign op_s0 = '{valid: op_valid, phase: op_phase, addr: op_addr, add: op_add};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1_q <= '0;
      op_s2_q <= '0;
    end else begin
      op_s1_q <= op_s0;
      op_s2_q <= op_s1_q;
    end
  end

  // Live counters
  entry_t              live_rd_data;
  entry_t              value_q;
  entry_t              value_new;
  entry_t              last_q;
  logic   [ADDR_W-1:0] last_addr_q;
  logic                last_valid_q;

  gg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_live (
      .clk    (clk),
      .rd_en  (op_s0.valid),
      .rd_addr(op_s0.addr),
      .rd_data(live_rd_data),
      .wr_en  (clear || op_s2_q.valid),
      .wr_addr(clear ? clear_addr : op_s2_q.addr),
      .wr_data(clear ? '0 : value_new)
  );

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      value_new[c] = value_q[c] + CNT_W'(op_s2_q.add[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= op_s2_q.valid;
    end
  end

  // Value stage with forwarding from the two ops ahead
  always_ff @(posedge clk) begin
    if (op_s1_q.valid) begin
      if (op_s2_q.valid && op_s2_q.addr == op_s1_q.addr) begin
        value_q <= value_new;
      end else if (last_valid_q && last_addr_q == op_s1_q.addr) begin
        value_q <= last_q;
      end else begin
        value_q <= live_rd_data;
      end
    end
    if (op_s2_q.valid) begin
      last_q      <= value_new;
      last_addr_q <= op_s2_q.addr;
    end
  end

  // Snapshot copy
  logic [2**ADDR_W-1:0] copied_q;
  logic                 copy;

  assign copy = op_s2_q.valid && op_s2_q.phase == phase && copied_q[op_s2_q.addr] != phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copied_q <= '0;
    end else if (copy) begin
      copied_q[op_s2_q.addr] <= phase;
    end
  end

  gg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_snap (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (clear || copy),
      .wr_addr(clear ? clear_addr : op_s2_q.addr),
      .wr_data(clear ? '0 : value_q)
  );

endmodule
