// Merge, stream filters, stream gates and flow meters of the ingress path.
// The merge issues frames, commits and sweep ops in EOF order to the lookup,
// and the items come back to the filter, gate and meter stages, which leave
// them on the way to the shaper five cycles later.
module gg_psfp
  import gg_pkg::*;
  import gg_psfp_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST  = 512,
    parameter bit EN_SGATE  = 1'b1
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

    input  logic    [NUM_PORTS-1:0] rx_psfp_last,
    input  logic    [NUM_PORTS-1:0] rx_psfp_eof_valid,
    output logic    [NUM_PORTS-1:0] psfp_rx_eof_ready,
    input  gg_eof_t [NUM_PORTS-1:0] rx_psfp_eof,

    input  logic    csr_psfp_cmd_valid,
    output logic    psfp_csr_cmd_ready,
    input  gg_cmd_t csr_psfp_cmd,

    output gg_item_t psfp_lkp_item,
    input  gg_item_t lkp_psfp_item,
    output gg_item_t psfp_ats_item,
    input  logic     qm_psfp_credit,

    output gg_rsp_t psfp_csr_rsp
);

  localparam int IDX_W = $clog2(NUM_INST);
  localparam int INIT_W = $clog2(INIT_MIN_CYCLES + 1);
  localparam int SWEEP_COUNT = (NUM_INST > NUM_SGATES) ? NUM_INST : NUM_SGATES;

  logic [INIT_W-1:0] init_count_q;
  logic init_busy;
  logic init_done_q;

  gg_item_t item_s1;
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
      .SWEEP_COUNT(SWEEP_COUNT)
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
      .NUM_INST(NUM_INST)
  ) u_filter (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_busy    (init_busy),
      .init_index   (IDX_W'(init_count_q)),
      .lkp_psfp_item(lkp_psfp_item),
      .item_s1      (item_s1),
      .meter_rd_s1  (meter_rd_s1),
      .meter_id_s1  (meter_id_s1),
      .view_gate    (view_gate),
      .view         (view),
      .stage_s2     (stage_s2),
      .filter_rsp_s2(filter_rsp_s2)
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

  gg_psfp_meter #(
      .NUM_INST(NUM_INST)
  ) u_meter (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_busy    (init_busy),
      .init_index   (IDX_W'(init_count_q)),
      .item_s1      (item_s1),
      .meter_rd_s1  (meter_rd_s1),
      .meter_id_s1  (meter_id_s1),
      .stage_s2     (stage_s2),
      .meter_rsp_s2 (meter_rsp_s2),
      .psfp_ats_item(psfp_ats_item)
  );

  // Read-back. Every read of our tables is answered, with zero data for an
  // index past the table or for gate tables that are not built.
  assign read_s1 = item_s1.kind == ITEM_CMD && item_s1.cmd.op == CMD_READ &&
      item_s1.cmd.table_id inside {TBL_FILTER, TBL_SGATE, TBL_SGATE_GCL, TBL_METER};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s2_q <= 1'b0;
      psfp_csr_rsp <= '0;
    end else begin
      read_s2_q <= read_s1;
      psfp_csr_rsp.valid <= read_s2_q;
      psfp_csr_rsp.data <= read_s2_q ? filter_rsp_s2 | gate_rsp_s2 | meter_rsp_s2 : '0;
    end
  end

endmodule
