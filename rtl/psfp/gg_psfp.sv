// Merge, stream filters, stream gates and flow meters of the ingress path.
// The merge issues frames, commits and sweep ops in EOF order to the lookup,
// and the items come back to the filter and gate stages. From there they go
// out to gg_frer and return FRER_LAT cycles later to the meter, which leaves
// them on the way to the shaper eight cycles after they came in.
module gg_psfp
  import gg_pkg::*;
  import gg_psfp_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_SRC = NUM_PORTS,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0,
    parameter int NUM_INST = 512,
    parameter bit EN_SGATE = 1'b1,
    parameter bit EN_CUT = 1'b1
) (
    input  logic         clk,
    // The bound checker samples the reset for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic         psfp_init_done,
    input  gg_time_t     tb_now,
    // Read by the stream gates only
    /* verilator lint_off UNUSEDSIGNAL */
    input  gg_ptp_time_t tb_ptp_now,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic    [NUM_SRC-1:0] rx_psfp_last,
    input  logic    [NUM_SRC-1:0] rx_psfp_eof_valid,
    output logic    [NUM_SRC-1:0] psfp_rx_eof_ready,
    input  gg_eof_t [NUM_SRC-1:0] rx_psfp_eof,

    input  logic    csr_psfp_cmd_valid,
    output logic    psfp_csr_cmd_ready,
    input  gg_cmd_t csr_psfp_cmd,

    output gg_item_t psfp_lkp_item,
    input  gg_item_t lkp_psfp_item,
    output gg_item_t psfp_ats_item,
    input  logic     qm_psfp_credit,

    output psfp_stage_t psfp_frer_stage,
    input  psfp_stage_t frer_psfp_stage,
    input  logic        frer_psfp_stream_en,

    input gg_cut_cfg_t csr_cut_cfg,

    output gg_rsp_t psfp_csr_rsp
);

  localparam int IDX_W = $clog2(NUM_INST);
  localparam int INIT_W = $clog2(INIT_MIN_CYCLES + 1);
  localparam int SWEEP_COUNT = (NUM_INST > NUM_SGATES) ? NUM_INST : NUM_SGATES;
  localparam int METER_CFG_W = $bits(psfp_meter_cfg_t);
  localparam int MERGE_EOF_DEPTH = 4;

  logic [INIT_W-1:0] init_count_q;
  logic init_busy;
  logic init_done_q;

  // Without stream gates only the command and sweep fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  gg_item_t item_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic meter_rd_s1;
  gg_inst_t meter_id_s1;
  // Left open in the build without stream gates
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SGATE_W-1:0] view_gate;
  /* verilator lint_on UNUSEDSIGNAL */
  psfp_sg_view_t view;
  psfp_stage_t stage_s2;
  logic [CMD_DATA_W-1:0] filter_rsp_s2;
  logic [CMD_DATA_W-1:0] gate_rsp_s2;
  logic [CMD_DATA_W-1:0] meter_rsp_s2;
  logic read_s1;
  logic read_s2_q;
  logic meter_read_s1;
  logic meter_read_s2_q;

  // Meter inputs behind gg_frer
  typedef struct packed {
    gg_item_t item;
    logic rd;
    gg_inst_t id;
  } meter_rd_t;

  meter_rd_t meter_rd_new;
  meter_rd_t [FRER_LAT-1:0] meter_rd_q;
  gg_item_t meter_item_s1;
  psfp_stage_t meter_stage_s2;

  // RAM clearing after reset
  assign init_busy = !init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_count_q == INIT_W'(INIT_MIN_CYCLES - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign psfp_init_done = init_done_q;

  gg_psfp_merge #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_SRC    (NUM_SRC),
      .PMAC_PORTS (PMAC_PORTS),
      .SWEEP_COUNT(SWEEP_COUNT),
      .EOF_DEPTH  (MERGE_EOF_DEPTH)
  ) u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done_q),
      .tb_now            (tb_now),
      .rx_psfp_last      (rx_psfp_last),
      .rx_psfp_eof_valid (rx_psfp_eof_valid),
      .psfp_rx_eof_ready (psfp_rx_eof_ready),
      .rx_psfp_eof       (rx_psfp_eof),
      .csr_psfp_cmd_valid(csr_psfp_cmd_valid),
      .psfp_csr_cmd_ready(psfp_csr_cmd_ready),
      .csr_psfp_cmd      (csr_psfp_cmd),
      .qm_psfp_credit    (qm_psfp_credit),
      .psfp_lkp_item     (psfp_lkp_item)
  );

  gg_psfp_filter #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (NUM_INST),
      .EN_CUT   (EN_CUT)
  ) u_filter (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_busy          (init_busy),
      .init_index         (IDX_W'(init_count_q)),
      .lkp_psfp_item      (lkp_psfp_item),
      .csr_cut_cfg        (csr_cut_cfg),
      .frer_psfp_stream_en(frer_psfp_stream_en),
      .item_s1            (item_s1),
      .meter_rd_s1        (meter_rd_s1),
      .meter_id_s1        (meter_id_s1),
      .view_gate          (view_gate),
      .view               (view),
      .stage_s2           (stage_s2),
      .filter_rsp_s2      (filter_rsp_s2)
  );

  // Stream gates, or gates that are always open
  if (EN_SGATE) begin : g_gate
    gg_psfp_gate u_gate (
        .clk        (clk),
        .rst_n      (rst_n),
        .tb_now     (tb_now),
        .tb_ptp_now (tb_ptp_now),
        .init_busy  (init_busy),
        .init_index (SG_LIST_ADDR_W'(init_count_q)),
        .item_s1    (item_s1),
        .view_gate  (view_gate),
        .view       (view),
        .gate_rsp_s2(gate_rsp_s2)
    );
  end else begin : g_no_gate
    assign view = '{state: SG_OPEN, prev_state: SG_OPEN, change_time: '0, settled: 1'b1};
    assign gate_rsp_s2 = '0;
  end

  // Replication and elimination sit between the gate and the meter. We
  // delay the meter's RAM read by the same FRER_LAT cycles, so its stages,
  // and the bypass between frames of one meter, see the same spacing as
  // before. Only the fields the meter reads are kept.
  assign psfp_frer_stage = stage_s2;

  always_comb begin
    meter_rd_new = '0;
    meter_rd_new.item.kind = item_s1.kind;
    meter_rd_new.item.cmd.op = item_s1.cmd.op;
    meter_rd_new.item.cmd.table_id = item_s1.cmd.table_id;
    meter_rd_new.item.cmd.index = item_s1.cmd.index;
    meter_rd_new.item.cmd.data[METER_CFG_W-1:0] = item_s1.cmd.data[METER_CFG_W-1:0];
    meter_rd_new.item.sweep_index = item_s1.sweep_index;
    meter_rd_new.rd = meter_rd_s1;
    meter_rd_new.id = meter_id_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_rd_q <= '0;
    end else begin
      meter_rd_q <= {meter_rd_q[FRER_LAT-2:0], meter_rd_new};
    end
  end

  assign meter_item_s1 = meter_rd_q[FRER_LAT-1].item;

  // A frame that gg_frer has dropped is not metered. The kind is checked as
  // well, because gg_frer leaves the other fields of a NOP undefined.
  always_comb begin
    meter_stage_s2 = frer_psfp_stage;
    meter_stage_s2.metered = frer_psfp_stage.metered &&
        frer_psfp_stage.item.kind == ITEM_FRAME && frer_psfp_stage.item.eof.drop == DROP_NONE;
  end

  gg_psfp_meter #(
      .NUM_INST(NUM_INST)
  ) u_meter (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_busy    (init_busy),
      .init_index   (IDX_W'(init_count_q)),
      .item_s1      (meter_item_s1),
      .meter_rd_s1  (meter_rd_q[FRER_LAT-1].rd),
      .meter_id_s1  (meter_rd_q[FRER_LAT-1].id),
      .stage_s2     (meter_stage_s2),
      .meter_rsp_s2 (meter_rsp_s2),
      .psfp_ats_item(psfp_ats_item)
  );

  // Read-back. Every read of our tables is answered, with zero data for an
  // index past the table or for gate tables that are not built. Meter reads
  // are answered FRER_LAT cycles after the others.
  assign read_s1 = item_s1.kind == ITEM_CMD && item_s1.cmd.op == CMD_READ &&
      item_s1.cmd.table_id inside {TBL_FILTER, TBL_SGATE, TBL_SGATE_GCL};
  assign meter_read_s1 = meter_item_s1.kind == ITEM_CMD && meter_item_s1.cmd.op == CMD_READ &&
      meter_item_s1.cmd.table_id == TBL_METER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s2_q <= 1'b0;
      meter_read_s2_q <= 1'b0;
      psfp_csr_rsp <= '0;
    end else begin
      read_s2_q <= read_s1;
      meter_read_s2_q <= meter_read_s1;
      psfp_csr_rsp.valid <= read_s2_q || meter_read_s2_q;
      psfp_csr_rsp.data <= (read_s2_q ? filter_rsp_s2 | gate_rsp_s2 : '0) |
          (meter_read_s2_q ? meter_rsp_s2 : '0);
    end
  end

endmodule
