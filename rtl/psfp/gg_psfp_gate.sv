// Stream gates. Each gate runs its own control list engine on gPTP time. We
// keep the state before the last change and the local time of that change,
// so a frame can be judged by the state in force at its last beat. The sweep
// marks a change older than the horizon as settled, after which the change
// time is no longer compared.
module gg_psfp_gate
  import gg_pkg::*;
  import gg_psfp_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input gg_time_t     tb_now,
    input gg_ptp_time_t tb_ptp_now,

    // Clearing after reset
    input logic                  init_busy,
    input logic [SG_INDEX_W-1:0] init_index,

    // Ordered item at the filter's second stage. Only its command, sweep and
    // time fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_item_t item_s1,
    /* verilator lint_on UNUSEDSIGNAL */

    // Gate view for a frame
    input  logic          [SGATE_W-1:0] view_gate,
    output psfp_sg_view_t               view,

    // Read-back, one cycle after item_s1
    output logic [CMD_DATA_W-1:0] gate_rsp_s2
);

  localparam int GATE_DATA_W = $bits(psfp_sgate_t) - 1;
  localparam logic [CMD_INDEX_W-1:0] GCL_INDEX_LIMIT = CMD_INDEX_W'(NUM_SGATES * SGATE_LIST);

  logic cmd_sgate;
  logic cmd_gcl;
  logic cmd_write;
  logic cmd_read;
  logic sweep_hit;
  logic [SGATE_W-1:0] cmd_gate;
  logic [SGATE_W-1:0] gcl_gate;
  logic [SG_INDEX_W-1:0] gcl_entry;
  // The reserved bits of the gate entry are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  psfp_sgate_t cmd_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  psfp_sgate_entry_t cmd_entry;
  gg_time_t sweep_bound;

  logic admin_wr_en;
  logic [SGATE_W-1:0] admin_wr_addr;
  logic [GATE_DATA_W-1:0] admin_wr_data;
  logic [GATE_DATA_W-1:0] admin_rd_data;

  logic [NUM_SGATES-1:0] config_pending;
  logic [NUM_SGATES-1:0] oper_enable;
  logic [NUM_SGATES-1:0] gate_change;
  psfp_sg_state_t [NUM_SGATES-1:0] gate_state;
  psfp_sg_state_t [NUM_SGATES-1:0] list_rd_state;
  logic [NUM_SGATES-1:0][31:0] list_rd_interval;
  // Stream gates need neither the entry index nor its end time
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SGATES-1:0][SG_INDEX_W-1:0] oper_index;
  logic [NUM_SGATES-1:0][63:0] gate_end_time;
  /* verilator lint_on UNUSEDSIGNAL */

  psfp_sg_state_t [NUM_SGATES-1:0] last_state_q;
  psfp_sg_state_t [NUM_SGATES-1:0] prev_state_q;
  gg_time_t [NUM_SGATES-1:0] change_time_q;
  logic [NUM_SGATES-1:0] settled_q;

  logic rsp_sgate_q;
  logic rsp_gcl_q;
  logic [SGATE_W-1:0] rsp_gate_q;

  // Command decode
  assign cmd_write = item_s1.kind == ITEM_CMD && item_s1.cmd.op == CMD_WRITE;
  assign cmd_read = item_s1.kind == ITEM_CMD && item_s1.cmd.op == CMD_READ;
  assign cmd_sgate = item_s1.cmd.table_id == TBL_SGATE &&
        item_s1.cmd.index < CMD_INDEX_W'(NUM_SGATES);
  assign cmd_gcl = item_s1.cmd.table_id == TBL_SGATE_GCL && item_s1.cmd.index < GCL_INDEX_LIMIT;
  assign cmd_gate = SGATE_W'(item_s1.cmd.index);
  assign gcl_gate = SGATE_W'(item_s1.cmd.index >> SG_INDEX_W);
  assign gcl_entry = SG_INDEX_W'(item_s1.cmd.index);
  assign cmd_cfg = psfp_sgate_t'(item_s1.cmd.data[$bits(psfp_sgate_t)-1:0]);
  assign cmd_entry = psfp_sgate_entry_t'(item_s1.cmd.data[$bits(psfp_sgate_entry_t)-1:0]);

  // Admin parameters as written, for read-back
  assign admin_wr_en = init_busy || (cmd_write && cmd_sgate);
  assign admin_wr_addr = init_busy ? SGATE_W'(init_index) : cmd_gate;
  assign admin_wr_data = init_busy ? '0 : item_s1.cmd.data[GATE_DATA_W:1];

  gg_ram_1r1w #(
      .DEPTH(NUM_SGATES),
      .WIDTH(GATE_DATA_W)
  ) u_admin (
      .clk    (clk),
      .rd_en  (cmd_read && cmd_sgate),
      .rd_addr(cmd_gate),
      .rd_data(admin_rd_data),
      .wr_en  (admin_wr_en),
      .wr_addr(admin_wr_addr),
      .wr_data(admin_wr_data)
  );

  // Engines
  for (genvar g = 0; g < NUM_SGATES; g++) begin : g_gate
    logic list_wr_en;
    logic list_rd_en;
    logic config_change;

    assign list_wr_en = init_busy || (cmd_write && cmd_gcl && gcl_gate == SGATE_W'(g));
    assign list_rd_en = cmd_read && cmd_gcl && gcl_gate == SGATE_W'(g);
    assign config_change = !init_busy && cmd_write && cmd_sgate && cmd_gate == SGATE_W'(g) &&
          cmd_cfg.config_change;

    gg_gcl #(
        .DEPTH  (SGATE_LIST),
        .STATE_W(SG_STATE_W)
    ) u_gcl (
        .clk             (clk),
        .rst_n           (rst_n),
        .ptp_now         (tb_ptp_now),
        .list_wr_en      (list_wr_en),
        .list_wr_index   (init_busy ? init_index : gcl_entry),
        .list_wr_state   (init_busy ? '0 : cmd_entry.state),
        .list_wr_interval(init_busy ? '0 : cmd_entry.interval),
        .list_rd_en      (list_rd_en),
        .list_rd_index   (gcl_entry),
        .list_rd_state   (list_rd_state[g]),
        .list_rd_interval(list_rd_interval[g]),
        .config_change   (config_change),
        .admin_enable    (cmd_cfg.enable),
        .admin_init_state(cmd_cfg.init_state),
        .admin_base_time (cmd_cfg.base_time),
        .admin_cycle_time(cmd_cfg.cycle_time),
        .admin_length    (cmd_cfg.length),
        .config_pending  (config_pending[g]),
        .oper_enable     (oper_enable[g]),
        .oper_index      (oper_index[g]),
        .gate_state      (gate_state[g]),
        .gate_end_time   (gate_end_time[g]),
        .gate_change     (gate_change[g])
    );
  end

  // Change tracking
  assign sweep_bound = item_s1.now - SWEEP_HORIZON;
  assign sweep_hit   = item_s1.kind == ITEM_SWEEP && item_s1.sweep_index < CMD_INDEX_W'(NUM_SGATES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_state_q <= '0;
      prev_state_q <= '0;
      change_time_q <= '0;
      settled_q <= '1;
    end else begin
      last_state_q <= gate_state;
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (gate_change[g]) begin
          prev_state_q[g]  <= last_state_q[g];
          change_time_q[g] <= tb_now;
          settled_q[g]     <= 1'b0;
        end else if (sweep_hit && item_s1.sweep_index[SGATE_W-1:0] == SGATE_W'(g) && gg_time_after(
                sweep_bound, change_time_q[g]
            )) begin
          settled_q[g] <= 1'b1;
        end
      end
    end
  end

  assign view = '{
          state: gate_state[view_gate],
          prev_state: prev_state_q[view_gate],
          change_time: change_time_q[view_gate],
          settled: settled_q[view_gate]
      };

  // Read-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_sgate_q <= 1'b0;
      rsp_gcl_q   <= 1'b0;
      rsp_gate_q  <= '0;
    end else begin
      rsp_sgate_q <= cmd_read && cmd_sgate;
      rsp_gcl_q   <= cmd_read && cmd_gcl;
      rsp_gate_q  <= cmd_sgate ? cmd_gate : gcl_gate;
    end
  end

  always_comb begin
    gate_rsp_s2 = '0;
    if (rsp_sgate_q) begin
      gate_rsp_s2[GATE_DATA_W:1] = admin_rd_data;
      gate_rsp_s2[128] = config_pending[rsp_gate_q];
      gate_rsp_s2[129] = oper_enable[rsp_gate_q];
      gate_rsp_s2[134:130] = gate_state[rsp_gate_q];
    end else if (rsp_gcl_q) begin
      gate_rsp_s2[31:0]  = list_rd_interval[rsp_gate_q];
      gate_rsp_s2[36:32] = list_rd_state[rsp_gate_q];
    end
  end

endmodule
