// Assertions bound into gg_ats
module gg_ats_chk
  import gg_pkg::*;
#(
    parameter int NUM_INST = 512,
    parameter int LATENCY = 5,
    parameter int SWEEP_GAP_MAX = 8,
    parameter logic [TIME_W-1:0] SWEEP_PERIOD_MAX = TIME_W'(1) << 35
) (
    input logic     clk,
    input logic     rst_n,
    input logic     ats_init_done,
    input gg_item_t psfp_ats_item,
    input gg_item_t ats_qm_item,
    input gg_rsp_t  ats_csr_rsp,

    // Update stage
    input logic     frame_grouped_s4,
    input logic     discard_s4,
    input gg_time_t elig_s4,
    input gg_time_t arrival_s4,
    input gg_time_t deadline_s4,

    // Write-back stage
    input logic bypass_s5,
    input logic touch_s5
);

  logic active;
  logic [$clog2(LATENCY+1)-1:0] settle_count;
  logic settled;
  logic [4:0] sweep_gap;
  logic sweep_seen;
  logic [CMD_INDEX_W-1:0] sweep_last;
  logic pass_seen;
  gg_time_t pass_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      settle_count <= '0;
    end else begin
      active <= 1'b1;
      if (!settled) begin
        settle_count <= settle_count + 1'b1;
      end
    end
  end

  assign settled = settle_count == ($clog2(LATENCY + 1))'(LATENCY);

  // A reset that is low from the start has no falling edge, so active keeps
  // its start value until the first clock. The reset itself holds the
  // checks off until then.
  logic checking;

  assign checking = rst_n && active;

  // Items leave in order
  a_order_kind :
  assert property (@(posedge clk) disable iff (!checking) settled |-> ats_qm_item.kind == $past(
      psfp_ats_item.kind, LATENCY
  ));

  a_order_item :
  assert property (@(posedge clk) disable iff (!checking)
    settled && ats_qm_item.kind != ITEM_NOP |->
      ats_qm_item.now == $past(
      psfp_ats_item.now, LATENCY
  ) && ats_qm_item.cmd == $past(
      psfp_ats_item.cmd, LATENCY
  ) && ats_qm_item.sweep_index == $past(
      psfp_ats_item.sweep_index, LATENCY
  ) && ats_qm_item.eof.arrival == $past(
      psfp_ats_item.eof.arrival, LATENCY
  ) && ats_qm_item.eof.t_eof == $past(
      psfp_ats_item.eof.t_eof, LATENCY
  ) && ats_qm_item.eof.head_cell == $past(
      psfp_ats_item.eof.head_cell, LATENCY
  ) && ats_qm_item.eof.port == $past(
      psfp_ats_item.eof.port, LATENCY
  ) && ats_qm_item.fwd.ats_inst == $past(
      psfp_ats_item.fwd.ats_inst, LATENCY
  ));

  // Upstream drops pass untouched, and we add only the residence drop
  a_upstream_drop :
  assert property (@(posedge clk) disable iff (!checking)
    settled && ats_qm_item.kind == ITEM_FRAME &&
      $past(
      psfp_ats_item.eof.drop, LATENCY
  ) != DROP_NONE |-> ats_qm_item.eof.drop == $past(
      psfp_ats_item.eof.drop, LATENCY
  ) && ats_qm_item.fwd.elig == $past(
      psfp_ats_item.fwd.elig, LATENCY
  ));

  a_own_drop :
  assert property (@(posedge clk) disable iff (!checking)
    settled && ats_qm_item.kind == ITEM_FRAME &&
      $past(
      psfp_ats_item.eof.drop, LATENCY
  ) == DROP_NONE |-> ats_qm_item.eof.drop inside {DROP_NONE, DROP_RESIDENCE});

  // Header items and cut EOF records pass untouched and change no state
  a_bypass_untouched :
  assert property (@(posedge clk) disable iff (!checking)
    settled && ats_qm_item.kind == ITEM_FRAME &&
      (ats_qm_item.eof.header || ats_qm_item.fwd.cut) |-> ats_qm_item.eof.drop == $past(
      psfp_ats_item.eof.drop, LATENCY
  ) && ats_qm_item.fwd.elig == $past(
      psfp_ats_item.fwd.elig, LATENCY
  ));

  a_bypass_no_state :
  assert property (@(posedge clk) disable iff (!checking) bypass_s5 |-> !touch_s5);

  // Eligibility bounds of passed frames
  a_elig_after_arrival :
  assert property (@(posedge clk) disable iff (!checking)
    ats_qm_item.kind == ITEM_FRAME && ats_qm_item.eof.drop == DROP_NONE |->
      !gg_time_after(
      ats_qm_item.eof.arrival, ats_qm_item.fwd.elig
  ));

  a_elig_within_residence :
  assert property (@(posedge clk) disable iff (!checking)
    frame_grouped_s4 && !discard_s4 |-> !gg_time_after(
      elig_s4, deadline_s4
  ));

  a_discard_late :
  assert property (@(posedge clk) disable iff (!checking)
    frame_grouped_s4 && discard_s4 |-> gg_time_after(
      elig_s4, deadline_s4
  ) && gg_time_after(
      elig_s4, arrival_s4
  ));

  // Inputs
  a_inst_range :
  assert property (@(posedge clk) disable iff (!checking)
    psfp_ats_item.kind == ITEM_FRAME && psfp_ats_item.fwd.ats_en |->
      {1'b0, psfp_ats_item.fwd.ats_inst} < (INST_W + 1)'(NUM_INST));

  a_busy_before_init :
  assert property (@(posedge clk) disable iff (!checking)
    psfp_ats_item.kind inside {ITEM_FRAME, ITEM_CMD} |-> ats_init_done);

  a_rsp_idle_zero :
  assert property (@(posedge clk) disable iff (!checking)
    !ats_csr_rsp.valid |-> ats_csr_rsp.data == '0);

  // Sweep rate and order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_gap  <= '0;
      sweep_seen <= 1'b0;
      sweep_last <= '0;
      pass_seen  <= 1'b0;
      pass_start <= '0;
    end else if (ats_init_done) begin
      if (psfp_ats_item.kind == ITEM_SWEEP) begin
        sweep_gap  <= '0;
        sweep_seen <= 1'b1;
        sweep_last <= psfp_ats_item.sweep_index;
        if (psfp_ats_item.sweep_index == '0) begin
          pass_seen  <= 1'b1;
          pass_start <= psfp_ats_item.now;
        end
      end else if (sweep_gap != '1) begin
        sweep_gap <= sweep_gap + 1'b1;
      end
    end
  end

  a_sweep_gap :
  assert property (@(posedge clk) disable iff (!checking)
    ats_init_done && sweep_seen |-> sweep_gap < 5'(SWEEP_GAP_MAX));

  a_sweep_next :
  assert property (@(posedge clk) disable iff (!checking)
    ats_init_done && sweep_seen && psfp_ats_item.kind == ITEM_SWEEP |->
      psfp_ats_item.sweep_index == sweep_last + 1'b1 ||
      psfp_ats_item.sweep_index == '0 && sweep_last >= CMD_INDEX_W'(NUM_INST - 1));

  a_sweep_period :
  assert property (@(posedge clk) disable iff (!checking)
    ats_init_done && pass_seen && psfp_ats_item.kind == ITEM_SWEEP &&
      psfp_ats_item.sweep_index == '0 |->
      psfp_ats_item.now - pass_start <= SWEEP_PERIOD_MAX);

endmodule

bind gg_ats gg_ats_chk #(
    .NUM_INST(NUM_INST)
) u_ats_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ats_init_done   (ats_init_done),
    .psfp_ats_item   (psfp_ats_item),
    .ats_qm_item     (ats_qm_item),
    .ats_csr_rsp     (ats_csr_rsp),
    .frame_grouped_s4(op_s4.frame && op_s4.grouped),
    .discard_s4      (discard_s4),
    .elig_s4         (elig_s4),
    .arrival_s4      (terms_s4.arrival),
    .deadline_s4     (~terms_s4.not_deadline),
    .bypass_s5       (kind_s5 == ITEM_FRAME && (item_s5.eof.header || item_s5.fwd.cut)),
    .touch_s5        (inst_touch_s5 || group_touch_s5)
);
