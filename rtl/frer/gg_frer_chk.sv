// Assertions bound into gg_frer
module gg_frer_chk
  import gg_pkg::*;
  import gg_psfp_pkg::*;
#(
    parameter int NUM_INST = 512,
    parameter bit EN_FRER  = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic frer_init_done,

    // The checks read a few fields of each item
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_item_t     lkp_psfp_item,
    input psfp_stage_t  psfp_frer_stage,
    input psfp_stage_t  frer_psfp_stage,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         frer_csr_evt_valid,
    input gg_frer_evt_t frer_csr_evt,
    input logic         frer_csr_latent,
    input gg_rsp_t      frer_csr_rsp,

    // Write-back stage
    input logic     kind_frame_s4,
    input logic     bypass_s4,
    input gg_drop_e drop_in_s4,
    input logic     state_wr_en,
    input logic     gen_wr_en,
    input logic     evt_valid_next_s4
);

  localparam int NUM_FUNCS = NUM_INST / 2;
  localparam int LATENCY = FRER_LAT;

  logic active;
  logic [2:0] settle_count;
  logic settled;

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

  assign settled = settle_count == 3'(LATENCY + 2);

  // The record with the fields we may change cleared
  function automatic psfp_stage_t kept(psfp_stage_t stage);
    psfp_stage_t masked;
    masked = stage;
    masked.item.eof.drop = DROP_NONE;
    masked.item.fwd.frer_en = 1'b0;
    masked.item.fwd.seq_valid = 1'b0;
    masked.item.fwd.seq = '0;
    masked.item.fwd.encode_mask = '0;
    masked.item.fwd.sq_en = 1'b0;
    masked.item.fwd.sq = '0;
    return masked;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic frer_read(gg_item_t item);
    return item.kind == ITEM_CMD && item.cmd.op == CMD_READ &&
        item.cmd.table_id inside {TBL_FRER_STREAM, TBL_FRER_GEN, TBL_FRER_RECOV};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  psfp_stage_t kept_in;
  psfp_stage_t kept_out;
  /* verilator lint_off UNUSEDSIGNAL */
  gg_item_t out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign kept_in = kept(psfp_frer_stage);
  assign kept_out = kept(frer_psfp_stage);
  assign out = frer_psfp_stage.item;

  // Inputs
  a_stage_follows_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
    settled |-> psfp_frer_stage.item.kind == $past(
      lkp_psfp_item.kind, 2
  ));

  a_busy_before_init :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
    lkp_psfp_item.kind inside {ITEM_FRAME, ITEM_CMD} |-> frer_init_done);

  // Items leave in order, unchanged but for the FRER fields and the drop code
  a_order_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !active) settled |-> out.kind == $past(
      psfp_frer_stage.item.kind, LATENCY
  ));

  a_order_item :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
    settled && out.kind != ITEM_NOP |-> kept_out == $past(
      kept_in, LATENCY
  ));

  a_upstream_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !active) settled && out.kind == ITEM_FRAME && $past(
      psfp_frer_stage.item.eof.drop, LATENCY
  ) != DROP_NONE |-> out.eof.drop == $past(
      psfp_frer_stage.item.eof.drop, LATENCY
  ));

  a_own_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !active) settled && out.kind == ITEM_FRAME && $past(
      psfp_frer_stage.item.eof.drop, LATENCY
  ) == DROP_NONE |->
      out.eof.drop inside {DROP_NONE, DROP_FRER_DUP, DROP_FRER_ROGUE, DROP_FRER_NOSEQ});

  // A frame dropped upstream writes no state and counts nothing
  a_dropped_frame_no_state :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
    frer_init_done && kind_frame_s4 && drop_in_s4 != DROP_NONE
      |-> !state_wr_en && !gen_wr_en && !evt_valid_next_s4);

  // Header items and cut EOF records pass unchanged and change no state
  a_bypass_no_state :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
    frer_init_done && kind_frame_s4 && bypass_s4 |-> !state_wr_en && !gen_wr_en &&
      !evt_valid_next_s4);

  a_bypass_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
    settled && out.kind == ITEM_FRAME && (out.eof.header || out.fwd.cut) |->
      frer_psfp_stage == $past(
      psfp_frer_stage, LATENCY
  ));

  // FRER fields
  if (EN_FRER) begin : g_fields
    a_fields_other_items :
    assert property (@(posedge clk) disable iff (!rst_n || !active)
      out.kind inside {ITEM_CMD, ITEM_SWEEP} |-> !out.fwd.frer_en && !out.fwd.seq_valid &&
        out.fwd.seq == '0 && out.fwd.encode_mask == '0 && !out.fwd.sq_en && out.fwd.sq == '0);

    a_fields_without_frer :
    assert property (@(posedge clk) disable iff (!rst_n || !active)
      out.kind == ITEM_FRAME && !out.fwd.frer_en |-> !out.fwd.seq_valid &&
        out.fwd.seq == '0 && out.fwd.encode_mask == '0 && !out.fwd.sq_en && out.fwd.sq == '0);

    a_dropped_frame_no_number :
    assert property (@(posedge clk) disable iff (!rst_n || !active)
      out.kind == ITEM_FRAME && out.eof.drop != DROP_NONE && out.fwd.seq_valid
        |-> out.eof.hdr.rtag && out.fwd.seq == out.eof.hdr.rtag_seq);

    a_queue_passed_only :
    assert property (@(posedge clk) disable iff (!rst_n || !active)
      out.kind == ITEM_FRAME && out.fwd.sq_en |-> out.eof.drop == DROP_NONE && frer_csr_evt_valid &&
        frer_csr_evt.passed);
  end else begin : g_quiet
    a_no_frer_quiet :
    assert property (@(posedge clk) disable iff (!rst_n || !active)
      !frer_csr_evt_valid && !frer_csr_latent && frer_csr_rsp.data == '0);
  end

  a_own_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
    settled && out.kind == ITEM_FRAME &&
      out.eof.drop inside {DROP_FRER_DUP, DROP_FRER_ROGUE, DROP_FRER_NOSEQ} &&
      $past(
      psfp_frer_stage.item.eof.drop, LATENCY
  ) == DROP_NONE |-> frer_csr_evt_valid && !frer_csr_evt.passed &&
      (out.eof.drop != DROP_FRER_DUP || frer_csr_evt.discarded) &&
      (out.eof.drop != DROP_FRER_ROGUE || frer_csr_evt.rogue) &&
      (out.eof.drop != DROP_FRER_NOSEQ || frer_csr_evt.tagless));

  // Events
  a_evt_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !active) !frer_csr_evt_valid |-> frer_csr_evt == '0);

  a_evt_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
    frer_csr_evt_valid && out.kind == ITEM_FRAME |->
      $onehot(
      {
        frer_csr_evt.passed,
        frer_csr_evt.discarded,
        frer_csr_evt.rogue,
        frer_csr_evt.tagless && !frer_csr_evt.passed
      }
  ));

  a_evt_item :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
    frer_csr_evt_valid |-> out.kind inside {ITEM_FRAME, ITEM_SWEEP} &&
      {1'b0, frer_csr_evt.func} < (FRER_FUNC_W + 1)'(NUM_FUNCS));

  a_latent_from_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !active) frer_csr_latent |-> out.kind == ITEM_SWEEP);

  // Read-back
  a_rsp_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
    !frer_csr_rsp.valid |-> frer_csr_rsp.data == '0);

  a_rsp_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !active) settled |-> frer_csr_rsp.valid == $past(
      frer_read(psfp_frer_stage.item), LATENCY
  ));

  // Shadow of the numbers each vector function passed since its last reset,
  // bit k standing for the newest number passed minus k
  typedef struct packed {
    logic valid;
    logic match_alg;
    logic [5:0] history_len;
    logic [SEQ_W-1:0] newest;
    logic [FRER_HIST_W-1:0] passed;
  } shadow_t;

  shadow_t shadow_q[NUM_FUNCS];
  shadow_t shadow_cur;
  logic [$clog2(NUM_FUNCS)-1:0] shadow_func;
  logic [SEQ_W-1:0] pass_seq;
  logic [SEQ_W-1:0] pass_ahead;
  logic [SEQ_W-1:0] pass_behind;
  logic pass_check;
  logic pass_repeat;
  logic commit_out;

  assign commit_out = out.kind == ITEM_CMD && out.cmd.op == CMD_WRITE &&
      out.cmd.table_id == TBL_FRER_RECOV && out.cmd.index < CMD_INDEX_W'(NUM_FUNCS);
  assign shadow_func = frer_csr_evt.func[$clog2(NUM_FUNCS)-1:0];
  assign pass_seq = out.eof.hdr.rtag_seq;

  always_comb begin
    shadow_cur = shadow_q[shadow_func];
    if (frer_csr_evt.reset) begin
      shadow_cur.valid = 1'b0;
    end
  end

  assign pass_check = frer_csr_evt_valid && frer_csr_evt.passed && !frer_csr_evt.tagless &&
      out.kind == ITEM_FRAME && !shadow_cur.match_alg && shadow_cur.valid;
  assign pass_ahead = pass_seq - shadow_cur.newest;
  assign pass_behind = shadow_cur.newest - pass_seq;
  assign pass_repeat = (pass_ahead[SEQ_W-1] || pass_ahead == '0) &&
      pass_behind < SEQ_W'(shadow_cur.history_len) && pass_behind < SEQ_W'(FRER_HIST_W) &&
      shadow_cur.passed[pass_behind[4:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        shadow_q[f] <= '0;
      end
    end else begin
      if (commit_out) begin
        shadow_q[out.cmd.index[$clog2(
            NUM_FUNCS
        )-1:0]] <=
        '{
            valid: 1'b0,
            match_alg: out.cmd.data[0],
            history_len: out.cmd.data[13:8],
            newest: '0,
            passed: '0
        };
      end else if (frer_csr_evt_valid) begin
        shadow_q[shadow_func] <= shadow_cur;
        if (frer_csr_evt.passed && !frer_csr_evt.tagless && out.kind == ITEM_FRAME) begin
          if (!shadow_cur.valid) begin
            shadow_q[shadow_func].valid  <= 1'b1;
            shadow_q[shadow_func].newest <= pass_seq;
            shadow_q[shadow_func].passed <= FRER_HIST_W'(1);
          end else if (!pass_ahead[SEQ_W-1] && pass_ahead != '0) begin
            shadow_q[shadow_func].newest <= pass_seq;
            shadow_q[shadow_func].passed <=
                (pass_ahead < 16'(FRER_HIST_W)) ?
                ((shadow_cur.passed << pass_ahead[4:0]) | FRER_HIST_W'(1)) : FRER_HIST_W'(1);
          end else if (pass_behind < 16'(FRER_HIST_W)) begin
            shadow_q[shadow_func].passed <=
                shadow_cur.passed | (FRER_HIST_W'(1) << pass_behind[4:0]);
          end
        end
      end
    end
  end

  a_vector_pass_once :
  assert property (@(posedge clk) disable iff (!rst_n || !active) pass_check |-> !pass_repeat);

  // Scenarios
  c_pass :
  cover property (@(posedge clk) disable iff (!rst_n || !active) frer_csr_evt_valid && frer_csr_evt.passed);
  c_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    frer_csr_evt_valid && frer_csr_evt.discarded);
  c_rogue :
  cover property (@(posedge clk) disable iff (!rst_n || !active) frer_csr_evt_valid && frer_csr_evt.rogue);
  c_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    frer_csr_evt_valid && frer_csr_evt.out_of_order && frer_csr_evt.passed);
  c_lost :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    frer_csr_evt_valid && frer_csr_evt.lost != '0);
  c_tagless_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    frer_csr_evt_valid && frer_csr_evt.tagless && !frer_csr_evt.passed);
  c_timer_reset_frame :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    frer_csr_evt_valid && frer_csr_evt.reset && out.kind == ITEM_FRAME);
  c_timer_reset_sweep :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    frer_csr_evt_valid && frer_csr_evt.reset && out.kind == ITEM_SWEEP);
  c_latent_error :
  cover property (@(posedge clk) disable iff (!rst_n || !active) frer_csr_latent);
  c_latent_reset :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    frer_csr_evt_valid && frer_csr_evt.latent_reset);
  c_adjacent_frames :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    frer_csr_evt_valid && out.kind == ITEM_FRAME && $past(
      frer_csr_evt_valid
  ) && $past(
      out.kind
  ) == ITEM_FRAME && $past(
      frer_csr_evt.func
  ) == frer_csr_evt.func);
  c_repeat_checked :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    pass_check && !pass_ahead[SEQ_W-1] && pass_ahead != '0);
  c_dropped_frame :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    frer_init_done && kind_frame_s4 && drop_in_s4 != DROP_NONE);
  c_number :
  cover property (@(posedge clk) disable iff (!rst_n || !active)
    out.kind == ITEM_FRAME && out.fwd.seq_valid && !out.eof.hdr.rtag);

endmodule

bind gg_frer gg_frer_chk #(
    .NUM_INST(NUM_INST),
    .EN_FRER (EN_FRER)
) u_frer_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .frer_init_done    (frer_init_done),
    .lkp_psfp_item     (lkp_psfp_item),
    .psfp_frer_stage   (psfp_frer_stage),
    .frer_psfp_stage   (frer_psfp_stage),
    .frer_csr_evt_valid(frer_csr_evt_valid),
    .frer_csr_evt      (frer_csr_evt),
    .frer_csr_latent   (frer_csr_latent),
    .frer_csr_rsp      (frer_csr_rsp),
    .kind_frame_s4     (kind_s4 == ITEM_FRAME),
    .bypass_s4         (bypass_s4),
    .drop_in_s4        (body_s4.eof.drop),
    .state_wr_en       (state_wr_en),
    .gen_wr_en         (gen_wr_en),
    .evt_valid_next_s4 (evt_valid_next_s4)
);
