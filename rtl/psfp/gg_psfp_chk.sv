// Merge and policing assertions, bound into gg_psfp
module gg_psfp_chk
  import gg_pkg::*;
  import gg_psfp_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_SRC = 13,
    parameter int NUM_INST = 512,
    parameter int SOURCE_HELD = 8
) (
    input logic clk,
    input logic rst_n,
    input logic psfp_init_done,

    input logic [NUM_SRC-1:0] rx_psfp_eof_valid,
    input logic [NUM_SRC-1:0] psfp_rx_eof_ready,
    input logic               csr_psfp_cmd_valid,
    input logic               psfp_csr_cmd_ready,
    input logic               qm_psfp_credit,

    // The checks read a few fields of each item
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_item_t psfp_lkp_item,
    input gg_item_t lkp_psfp_item,
    input gg_item_t psfp_ats_item,
    input psfp_stage_t psfp_frer_stage,
    input psfp_stage_t frer_psfp_stage,
    /* verilator lint_on UNUSEDSIGNAL */
    input gg_rsp_t psfp_csr_rsp,

    input logic               order_push,
    input logic               order_full,
    input logic [       15:0] order_count,
    input logic [NUM_SRC-1:0] slot_last,
    input logic [        7:0] commit_count,
    input logic               commit_pop,
    input logic               commit_empty,
    input logic [NUM_SRC-1:0] eof_pop,
    input logic [NUM_SRC-1:0] eof_empty,
    input logic [        5:0] credits,

    input logic        meter_wr_s4,
    input logic        meter_cmd_s4,
    input logic [10:0] meter_s4,
    input logic        meter_wr_s5,
    input logic        meter_cmd_s5,
    input logic [10:0] meter_s5,

    // Filter stage and meter write-back, for the cut-through checks
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_item_t                 filter_item_s1,
    input gg_item_t                 meter_item_s5,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     filter_header_s1,
    input logic                     filter_apply_s1,
    input logic                     filter_cut_s1,
    input logic     [MAX_PORTS-1:0] kept_cut,
    input logic     [ NUM_INST-1:0] blocked,
    input logic                     meter_frame_s5
);

  localparam int LATENCY = 5 + FRER_LAT;
  localparam int SWEEP_GAP_MAX = 8;

  logic [3:0] sweep_gap_q;
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_gap_q <= '0;
      started_q   <= 1'b0;
    end else if (psfp_init_done) begin
      started_q <= 1'b1;
      if (psfp_lkp_item.kind == ITEM_SWEEP) begin
        sweep_gap_q <= '0;
      end else if (sweep_gap_q != '1) begin
        sweep_gap_q <= sweep_gap_q + 1'b1;
      end
    end
  end

  // Merge queues
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> !order_full);

  // Order FIFO bound. Per issue slot we count the pulses whose records have
  // not been issued. Every order entry owns one of them or a commit, and a
  // source holds no more than the receive unit's record queue and the merge's.
  localparam int HELD_W = $clog2(SOURCE_HELD + 2);

  logic [NUM_SRC-1:0][HELD_W-1:0] held_q;
  logic [15:0] held_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        held_q[s] <= held_q[s] + HELD_W'(slot_last[s]) - HELD_W'(eof_pop[s]);
      end
    end
  end

  always_comb begin
    held_total = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      held_total = held_total + 16'(held_q[s]);
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_held
    a_source_held :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[s] <= HELD_W'(SOURCE_HELD));
  end

  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_count <= held_total + 16'(commit_count));

  a_commit_present :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pop |-> !commit_empty);

  a_record_present :
  assert property (@(posedge clk) disable iff (!rst_n) (eof_pop & eof_empty) == '0);

  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eof_pop));

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= 6'(QM_IN_CREDITS));

  a_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n) eof_pop != '0 |-> credits != '0);

  a_no_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    credits == 6'(QM_IN_CREDITS) && eof_pop == '0 |-> !qm_psfp_credit);

  // Issue rules
  a_frame_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    psfp_lkp_item.kind == ITEM_FRAME |=> psfp_lkp_item.kind != ITEM_FRAME);

  a_quiet_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !psfp_init_done |-> psfp_lkp_item.kind == ITEM_NOP && !psfp_csr_cmd_ready &&
      psfp_rx_eof_ready == '0);

  a_sweep_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q |-> sweep_gap_q < 4'(SWEEP_GAP_MAX));

  a_sweep_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    psfp_lkp_item.kind == ITEM_SWEEP |->
      psfp_lkp_item.sweep_index < CMD_INDEX_W'((NUM_INST > NUM_SGATES) ? NUM_INST : NUM_SGATES));

  // Back half
  a_lkp_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    lkp_psfp_item.kind == ITEM_FRAME |=> lkp_psfp_item.kind != ITEM_FRAME);

  // A NOP carries only its kind, and gg_frer does not pass the rest of it on
  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      started_q, LATENCY
  ) |-> psfp_ats_item.kind == $past(
      lkp_psfp_item.kind, LATENCY
  ) && (psfp_ats_item.kind == ITEM_NOP || psfp_ats_item.eof.t_eof == $past(
      lkp_psfp_item.eof.t_eof, LATENCY
  )));

  // gg_frer returns every record in order and leaves the meter fields alone
  a_frer_order :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      started_q, FRER_LAT
  ) |-> frer_psfp_stage.item.kind == $past(
      psfp_frer_stage.item.kind, FRER_LAT
  ));

  a_frer_frame :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      started_q, FRER_LAT
  ) && frer_psfp_stage.item.kind == ITEM_FRAME |-> frer_psfp_stage.item.eof.t_eof == $past(
      psfp_frer_stage.item.eof.t_eof, FRER_LAT
  ) && frer_psfp_stage.metered == $past(
      psfp_frer_stage.metered, FRER_LAT
  ) && frer_psfp_stage.meter_id == $past(
      psfp_frer_stage.meter_id, FRER_LAT
  ));

  a_drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      started_q, LATENCY
  ) && $past(
      lkp_psfp_item.kind == ITEM_FRAME && lkp_psfp_item.eof.drop != DROP_NONE, LATENCY
  ) |-> psfp_ats_item.eof.drop == $past(
      lkp_psfp_item.eof.drop, LATENCY
  ));

  a_rsp_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !psfp_csr_rsp.valid |-> psfp_csr_rsp.data == '0);

  // Meter updates one cycle apart are a command and anything, never two
  // bucket updates, because frames come at most every other cycle.
  a_meter_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
    meter_wr_s4 && meter_wr_s5 && meter_s4 == meter_s5 |-> meter_cmd_s4 || meter_cmd_s5);

  // Cut-through. Per receive interface we follow the header item and its
  // decision from the filter stage on, and check the EOF record behind it.
  logic [MAX_PORTS-1:0] header_open_q;
  logic [MAX_PORTS-1:0] header_cut_q;
  logic filter_record_s1;
  logic filter_bypass_s1;
  gg_port_t filter_port_s1;

  assign filter_port_s1 = filter_item_s1.eof.port;
  assign filter_record_s1 = filter_item_s1.kind == ITEM_FRAME && !filter_item_s1.eof.pmac &&
      !filter_item_s1.eof.header;
  assign filter_bypass_s1 = filter_header_s1 || filter_apply_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_open_q <= '0;
      header_cut_q  <= '0;
    end else if (filter_header_s1) begin
      header_open_q[filter_port_s1] <= 1'b1;
      header_cut_q[filter_port_s1]  <= filter_cut_s1;
    end else if (filter_record_s1) begin
      header_open_q[filter_port_s1] <= 1'b0;
      header_cut_q[filter_port_s1]  <= 1'b0;
    end
  end

  a_header_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_header_s1 |-> filter_item_s1.kind == ITEM_FRAME && !filter_item_s1.eof.pmac &&
      32'(filter_port_s1) < NUM_PORTS - 1);

  a_header_then_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_header_s1 |-> !header_open_q[filter_port_s1]);

  a_record_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_record_s1 |-> filter_item_s1.eof.announced == header_open_q[filter_port_s1]);

  a_kept_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_record_s1 |-> filter_apply_s1 == (filter_item_s1.eof.announced &&
      header_cut_q[filter_port_s1]));

  a_kept_consumed :
  assert property (@(posedge clk) disable iff (!rst_n) filter_record_s1 |=> !kept_cut[$past(
      filter_port_s1
  )]);

  // No state changes for a header item or a cut EOF record
  a_bypass_no_block :
  assert property (@(posedge clk) disable iff (!rst_n) filter_bypass_s1 |=> $stable(blocked));

  a_bypass_no_meter :
  assert property (@(posedge clk) disable iff (!rst_n)
    meter_frame_s5 |-> !meter_item_s5.eof.header && !meter_item_s5.fwd.cut);

  // What leaves for the shaper
  a_header_drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      started_q, LATENCY
  ) && psfp_ats_item.kind == ITEM_FRAME &&
      psfp_ats_item.eof.header |-> psfp_ats_item.eof.drop == $past(
      lkp_psfp_item.eof.drop, LATENCY
  ) && !psfp_ats_item.fwd.ats_en && !psfp_ats_item.fwd.frer_en);

  a_cut_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    psfp_ats_item.kind == ITEM_FRAME && psfp_ats_item.fwd.cut && !psfp_ats_item.eof.header |->
      !psfp_ats_item.fwd.ats_en && !psfp_ats_item.fwd.frer_en && psfp_ats_item.fwd.dst_mask != '0 &&
      psfp_ats_item.eof.drop inside {DROP_NONE, DROP_RX_ERROR, DROP_RX_OVERSIZE, DROP_RX_RUNT,
        DROP_RX_NOBUF});

  // Handshake stability
  for (genvar p = 0; p < NUM_SRC; p++) begin : g_port
    a_eof_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      rx_psfp_eof_valid[p] && !psfp_rx_eof_ready[p] |=> rx_psfp_eof_valid[p]);
  end

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_psfp_cmd_valid && !psfp_csr_cmd_ready |=> csr_psfp_cmd_valid);

endmodule

bind gg_psfp gg_psfp_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_SRC(NUM_SRC),
    .NUM_INST(NUM_INST),
    .SOURCE_HELD(gg_pkg::RX_RECORD_DEPTH + MERGE_EOF_DEPTH)
) u_psfp_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .psfp_init_done    (psfp_init_done),
    .rx_psfp_eof_valid (rx_psfp_eof_valid),
    .psfp_rx_eof_ready (psfp_rx_eof_ready),
    .csr_psfp_cmd_valid(csr_psfp_cmd_valid),
    .psfp_csr_cmd_ready(psfp_csr_cmd_ready),
    .qm_psfp_credit    (qm_psfp_credit),
    .psfp_lkp_item     (psfp_lkp_item),
    .lkp_psfp_item     (lkp_psfp_item),
    .psfp_ats_item     (psfp_ats_item),
    .psfp_frer_stage   (psfp_frer_stage),
    .frer_psfp_stage   (frer_psfp_stage),
    .psfp_csr_rsp      (psfp_csr_rsp),
    .order_push        (u_merge.order_push),
    .order_full        (u_merge.order_full),
    .order_count       (16'(u_merge.order_count)),
    .slot_last         (u_merge.slot_last),
    .commit_count      (8'(u_merge.commit_count)),
    .commit_pop        (u_merge.commit_pop),
    .commit_empty      (u_merge.commit_empty),
    .eof_pop           (u_merge.eof_pop),
    .eof_empty         (u_merge.eof_empty),
    .credits           (6'(u_merge.credits_q)),
    .meter_wr_s4       (u_meter.s3_q.wr),
    .meter_cmd_s4      (u_meter.s3_q.cmd),
    .meter_s4          (11'(u_meter.s3_q.meter)),
    .meter_wr_s5       (u_meter.s4_q.wr),
    .meter_cmd_s5      (u_meter.s4_q.cmd),
    .meter_s5          (11'(u_meter.s4_q.meter)),
    .filter_item_s1    (u_filter.s1_item_q),
    .meter_item_s5     (u_meter.s4_q.item),
    .filter_header_s1  (u_filter.s1_header_q),
    .filter_apply_s1   (u_filter.s1_apply_q),
    .filter_cut_s1     (u_filter.s1_cut),
    .kept_cut          (MAX_PORTS'(u_filter.kept_cut_q)),
    .blocked           (u_filter.blocked_q),
    .meter_frame_s5    (u_meter.s4_q.wr && u_meter.s4_q.frame)
);
