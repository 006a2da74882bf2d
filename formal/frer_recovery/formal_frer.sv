// Recovery proof harness for gg_frer
module formal_frer
  import gg_pkg::*;
  import gg_psfp_pkg::*;
#(
    parameter int NUM_INST = 8,
    parameter int HISTORY_MAX = 4,
    localparam int FUNC_AW = $clog2(NUM_INST / 2)
) (
    input logic                   clk,
    input gg_item_e               kind,
    input gg_item_t               item_free,
    input gg_drop_e               stage_drop,
    input logic     [   MS_W-1:0] ms_count,
    input gg_time_t               ms_time,
    input logic     [FUNC_AW-1:0] func,
    input logic     [  SEQ_W-1:0] seq
);

  localparam int NUM_FUNCS = NUM_INST / 2;

  logic frer_init_done;

  // Tracked function and sequence number. The solver picks them once and holds them.
  logic [FUNC_AW-1:0] func_held_q;
  logic [SEQ_W-1:0] seq_held_q;
  logic held_q;

  always_ff @(posedge clk) begin
    held_q <= frer_init_done;
    func_held_q <= func;
    seq_held_q <= seq;
  end

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  gg_item_t item;
  psfp_stage_t stage_s1;
  psfp_stage_t stage_s2;
  psfp_stage_t stage_in;
  psfp_stage_t stage_out;
  logic evt_valid;
  gg_frer_evt_t evt;
  logic latent;
  gg_rsp_t rsp;

  always_comb begin
    item = item_free;
    item.kind = frer_init_done ? kind : ITEM_NOP;
    // Header items and cut EOF records pass unchanged, and the pipeline gives
    // them no FRER fields
    if (item.eof.header || item.fwd.cut) begin
      item.fwd.frer_en = 1'b0;
      item.fwd.seq_valid = 1'b0;
      item.fwd.seq = '0;
      item.fwd.encode_mask = '0;
      item.fwd.sq_en = 1'b0;
      item.fwd.sq = '0;
    end
  end

  // The filter and gate stand between the lookup and us for two cycles, and
  // they may mark any frame dropped
  always_ff @(posedge clk) begin
    stage_s1 <= '{item: item, metered: 1'b0, meter_id: '0};
    stage_s2 <= stage_s1;
  end

  always_comb begin
    stage_in = stage_s2;
    stage_in.item.eof.drop = stage_drop;
  end

  gg_frer #(
      .NUM_INST(NUM_INST),
      .EN_FRER (1'b1)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .frer_init_done    (frer_init_done),
      .tb_ms_count       (ms_count),
      .tb_ms_time        (ms_time),
      .lkp_psfp_item     (item),
      .psfp_frer_stage   (stage_in),
      .frer_psfp_stage   (stage_out),
      .frer_csr_evt_valid(evt_valid),
      .frer_csr_evt      (evt),
      .frer_csr_latent   (latent),
      .frer_csr_rsp      (rsp)
  );

  gg_frer_shadow #(
      .NUM_INST(NUM_INST)
  ) u_shadow (
      .clk              (clk),
      .rst_n            (rst_n),
      .live             (frer_init_done),
      .func             (func),
      .seq              (seq),
      .stage_out        (stage_out),
      .evt_valid        (evt_valid),
      .evt              (evt),
      .frame_s3         (dut.kind_s3 == ITEM_FRAME),
      .drop_in_s3       (dut.body_s3.eof.drop),
      .touch_s3         (dut.g_state.u_recov.touch_s3),
      .frame_s4         (dut.kind_s4 == ITEM_FRAME),
      .drop_in_s4       (dut.body_s4.eof.drop),
      .recov_en_s4      (dut.entry_s4.recov_en),
      .state_wr_en      (dut.state_wr_en),
      .gen_wr_en        (dut.gen_wr_en),
      .evt_valid_next_s4(dut.evt_valid_next_s4)
  );

  // Environment: what the lookup and the range checks of the register block
  // let through
  logic is_frame;
  logic is_write;
  logic env_frame;
  logic env_stream;
  logic env_recov;

  assign is_frame = item.kind == ITEM_FRAME;
  assign is_write = item.kind == ITEM_CMD && item.cmd.op == CMD_WRITE;
  assign env_frame = !is_frame || !item.fwd.stream_hit || item.fwd.stream < INST_W'(NUM_INST);
  assign env_stream = !(is_write && item.cmd.table_id == TBL_FRER_STREAM) ||
      ((!item.cmd.data[15] || item.cmd.data[9:0] < 10'(NUM_FUNCS)) &&
      (!item.cmd.data[31] || item.cmd.data[25:16] < 10'(NUM_FUNCS)));
  assign env_recov = !(is_write && item.cmd.table_id == TBL_FRER_RECOV) ||
      (item.cmd.data[13:8] >= 6'd2 && item.cmd.data[13:8] <= 6'(HISTORY_MAX));

`ifdef FORMAL
  always_comb begin
    if (frer_init_done) begin
      assume (!held_q || (func == func_held_q && seq == seq_held_q));
      assume (env_frame);
      assume (env_stream);
      assume (env_recov);
    end
  end
`else
  a_env :
  assert property (@(posedge clk) disable iff (!frer_init_done)
    env_frame && env_stream && env_recov);
`endif

endmodule
