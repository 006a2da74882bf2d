// Frame replication and elimination (IEEE 802.1CB) in the ordered ingress
// pipeline, between the stream gate and the meter. We read a frame's stream
// entry from the lookup's output while the filter and gate work on it, run its
// recovery function through a one-cycle update loop and then number it from
// its generation function. Commits and sweep ops pass through the same stages,
// so every item sees the state that the items ahead of it left.
module gg_frer
  import gg_pkg::*;
  import gg_psfp_pkg::*;
  import gg_frer_pkg::*;
#(
    parameter int NUM_INST = 512,
    parameter bit EN_FRER  = 1'b1
) (
    input  logic                    clk,
    // The bound checker samples the reset for disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic                    frer_init_done,
    input  logic         [MS_W-1:0] tb_ms_count,
    input  gg_time_t                tb_ms_time,
    // Only the kind, stream handle, command and sweep index are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  gg_item_t                lkp_psfp_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input  psfp_stage_t             psfp_frer_stage,
    output psfp_stage_t             frer_psfp_stage,
    output logic                    frer_psfp_stream_en,
    output logic                    frer_csr_evt_valid,
    output gg_frer_evt_t            frer_csr_evt,
    output logic                    frer_csr_latent,
    output gg_rsp_t                 frer_csr_rsp
);

  localparam int NUM_FUNCS = NUM_INST / 2;
  localparam int INST_AW = $clog2(NUM_INST);
  localparam int FUNC_AW = $clog2(NUM_FUNCS);
  localparam int INIT_W = $clog2(INIT_MIN_CYCLES);

  // Item fields other than its kind
  typedef struct packed {
    gg_time_t now;
    gg_eof_t eof;
    gg_fwd_t fwd;
    gg_cmd_t cmd;
    logic [CMD_INDEX_W-1:0] sweep_index;
    logic metered;
    gg_inst_t meter_id;
  } body_t;

  // Initialization
  logic [INIT_W-1:0] init_count;
  logic init_done_q;
  logic init_stream_write;
  logic init_func_write;

  // Entry, cycle T of lkp_psfp_item
  logic valid_s0;
  logic frame_s0;
  logic stream_cmd_s0;
  logic recov_cmd_s0;
  logic sweep_s0;
  // Left open in the build without FRER
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INST_AW-1:0] stream_addr_s0;
  logic stream_wr_en;
  logic [INST_AW-1:0] stream_wr_addr;
  gg_frer_stream_t stream_wr_data;
  logic cfg_wr_en;
  logic [FUNC_AW-1:0] cfg_wr_addr;
  gg_frer_recov_cfg_t cfg_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stream entry read
  logic valid_s1;
  logic frame_s1;
  logic stream_read_s1;
  logic recov_read_s1;
  logic sweep_s1;
  logic [FUNC_AW-1:0] index_s1;
  gg_frer_stream_t entry_rd_s1;
  // Left open in the build without FRER
  /* verilator lint_off UNUSEDSIGNAL */
  logic cfg_rd_en;
  logic [FUNC_AW-1:0] cfg_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Function read, cycle T + 2 of psfp_frer_stage
  gg_item_t item_s2;
  logic valid_s2;
  logic bypass_s2;
  gg_frer_stream_t entry_s2;
  gg_frer_recov_cfg_t cfg_rd_s2;
  gg_frer_recov_cfg_t cfg_s2;
  // Left open in the build without FRER
  /* verilator lint_off UNUSEDSIGNAL */
  frer_op_t op_s2;
  logic [FUNC_AW-1:0] func_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic recov_cmd_s2;
  logic gen_cmd_s2;
  logic gen_read_s2;
  logic [FUNC_AW-1:0] gen_func_s2;
  logic read_s2;
  gg_time_t time_ref_s2;
  logic early_s2;
  logic [MS_W-1:0] ms_s2;
  logic [MS_W-1:0] timer_margin_s2;
  // Left open in the build without FRER
  /* verilator lint_off UNUSEDSIGNAL */
  frer_terms_t terms_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Update stage
  gg_item_e kind_s3;
  body_t body_s3;
  gg_frer_stream_t entry_s3;
  gg_frer_recov_cfg_t cfg_s3;
  logic read_s3;
  logic gen_read_s3;
  logic gen_write_s3;
  // Left open in the build without FRER
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FUNC_AW-1:0] gen_func_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  // Generation, results and outgoing item
  gg_item_e kind_s4;
  body_t body_s4;
  gg_frer_stream_t entry_s4;
  gg_frer_recov_cfg_t cfg_s4;
  logic read_s4;
  logic gen_cmd_s4;
  // Parts of the recovery results are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic gen_write_s4;
  frer_op_t op_s4;
  frer_state_t state_s4;
  frer_result_t result_s4;
  logic state_wr_en;
  logic gen_wr_en;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FUNC_AW-1:0] func_s4;
  logic [FRER_LOST_W-1:0] lost_s4;
  logic [SEQ_W-1:0] gen_value_s4;
  logic frame_s4;
  logic bypass_s4;
  logic frer_en_s4;
  logic recov_drop_s4;
  gg_drop_e recov_drop_code_s4;
  logic number_s4;
  gg_eof_t eof_next_s4;
  gg_fwd_t fwd_next_s4;
  logic evt_valid_next_s4;
  gg_frer_evt_t evt_next_s4;
  gg_frer_recov_state_t readback_s4;
  gg_rsp_t rsp_next_s4;

  gg_item_e kind_s5;
  body_t body_s5;

  // Initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count  <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_count <= init_count + 1'b1;
      if (init_count == INIT_W'(INIT_MIN_CYCLES - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign frer_init_done = init_done_q;
  assign init_stream_write = !init_done_q && init_count < INIT_W'(NUM_INST);
  assign init_func_write = !init_done_q && init_count < INIT_W'(NUM_FUNCS);

  // Entry decode
  assign valid_s0 = lkp_psfp_item.kind != ITEM_NOP;
  assign frame_s0 = init_done_q && lkp_psfp_item.kind == ITEM_FRAME &&
      lkp_psfp_item.fwd.stream_hit && {1'b0, lkp_psfp_item.fwd.stream} < (INST_W + 1)'(NUM_INST);
  assign stream_cmd_s0 = init_done_q && lkp_psfp_item.kind == ITEM_CMD &&
      lkp_psfp_item.cmd.table_id == TBL_FRER_STREAM &&
      lkp_psfp_item.cmd.index < CMD_INDEX_W'(NUM_INST);
  assign recov_cmd_s0 = init_done_q && lkp_psfp_item.kind == ITEM_CMD &&
      lkp_psfp_item.cmd.table_id == TBL_FRER_RECOV &&
      lkp_psfp_item.cmd.index < CMD_INDEX_W'(NUM_FUNCS);
  assign sweep_s0 = init_done_q && lkp_psfp_item.kind == ITEM_SWEEP &&
      lkp_psfp_item.sweep_index < CMD_INDEX_W'(NUM_FUNCS);
  assign stream_addr_s0 = frame_s0 ? lkp_psfp_item.fwd.stream[INST_AW-1:0] :
      lkp_psfp_item.cmd.index[INST_AW-1:0];

  // Stream entries and recovery configuration are written in the entry cycle,
  // so the item right behind a commit already reads the new entry
  always_comb begin
    if (init_stream_write) begin
      stream_wr_en   = 1'b1;
      stream_wr_addr = INST_AW'(init_count);
      stream_wr_data = '0;
    end else begin
      stream_wr_en   = stream_cmd_s0 && lkp_psfp_item.cmd.op == CMD_WRITE;
      stream_wr_addr = lkp_psfp_item.cmd.index[INST_AW-1:0];
      stream_wr_data = gg_frer_stream_t'(lkp_psfp_item.cmd.data[STREAM_W-1:0]);
    end
    if (init_func_write) begin
      cfg_wr_en   = 1'b1;
      cfg_wr_addr = FUNC_AW'(init_count);
      cfg_wr_data = '0;
    end else begin
      cfg_wr_en   = recov_cmd_s0 && lkp_psfp_item.cmd.op == CMD_WRITE;
      cfg_wr_addr = lkp_psfp_item.cmd.index[FUNC_AW-1:0];
      cfg_wr_data = gg_frer_recov_cfg_t'(lkp_psfp_item.cmd.data[RECOV_CFG_W-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      frame_s1 <= 1'b0;
      stream_read_s1 <= 1'b0;
      recov_read_s1 <= 1'b0;
      sweep_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
      frame_s1 <= frame_s0;
      stream_read_s1 <= stream_cmd_s0 && lkp_psfp_item.cmd.op == CMD_READ;
      recov_read_s1 <= recov_cmd_s0 && lkp_psfp_item.cmd.op == CMD_READ;
      sweep_s1 <= sweep_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      index_s1 <= (lkp_psfp_item.kind == ITEM_SWEEP) ? lkp_psfp_item.sweep_index[FUNC_AW-1:0] :
          lkp_psfp_item.cmd.index[FUNC_AW-1:0];
    end
  end

  // Recovery configuration read, addressed from the stream entry just read
  assign cfg_rd_en   = (frame_s1 && entry_rd_s1.recov_en) || sweep_s1 || recov_read_s1;
  assign cfg_rd_addr = frame_s1 ? entry_rd_s1.recov_func[FUNC_AW-1:0] : index_s1;

  if (EN_FRER) begin : g_tables
    gg_ram_1r1w #(
        .DEPTH(NUM_INST),
        .WIDTH(STREAM_W)
    ) u_stream (
        .clk    (clk),
        .rd_en  (frame_s0 || stream_cmd_s0),
        .rd_addr(stream_addr_s0),
        .rd_data(entry_rd_s1),
        .wr_en  (stream_wr_en),
        .wr_addr(stream_wr_addr),
        .wr_data(stream_wr_data)
    );

    gg_ram_1r1w #(
        .DEPTH(NUM_FUNCS),
        .WIDTH(RECOV_CFG_W)
    ) u_recov_cfg (
        .clk    (clk),
        .rd_en  (cfg_rd_en),
        .rd_addr(cfg_rd_addr),
        .rd_data(cfg_rd_s2),
        .wr_en  (cfg_wr_en),
        .wr_addr(cfg_wr_addr),
        .wr_data(cfg_wr_data)
    );
  end else begin : g_no_tables
    assign entry_rd_s1 = '0;
    assign cfg_rd_s2   = '0;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      entry_s2 <= (frame_s1 || stream_read_s1) ? entry_rd_s1 : '0;
    end
  end

  // FRER use of the stream, for the filter stage's cut-through decision
  assign frer_psfp_stream_en = frame_s1 && (entry_rd_s1.recov_en || entry_rd_s1.gen_en);

  // Function read. Header items and cut EOF records pass without a look at
  // the functions.
  assign item_s2 = psfp_frer_stage.item;
  assign valid_s2 = item_s2.kind != ITEM_NOP;
  assign bypass_s2 = item_s2.eof.header || item_s2.fwd.cut;

  always_comb begin
    op_s2 = '0;
    op_s2.frame = init_done_q && item_s2.kind == ITEM_FRAME && item_s2.eof.drop == DROP_NONE &&
        !bypass_s2 && entry_s2.recov_en;
    op_s2.has_tag = item_s2.eof.hdr.rtag;
    recov_cmd_s2 = init_done_q && item_s2.kind == ITEM_CMD &&
        item_s2.cmd.table_id == TBL_FRER_RECOV && item_s2.cmd.index < CMD_INDEX_W'(NUM_FUNCS);
    op_s2.commit = recov_cmd_s2 && item_s2.cmd.op == CMD_WRITE;
    op_s2.read = recov_cmd_s2 && item_s2.cmd.op == CMD_READ;
    op_s2.sweep = init_done_q && item_s2.kind == ITEM_SWEEP &&
        item_s2.sweep_index < CMD_INDEX_W'(NUM_FUNCS);
    if (item_s2.kind == ITEM_FRAME) begin
      func_s2 = entry_s2.recov_func[FUNC_AW-1:0];
    end else if (item_s2.kind == ITEM_SWEEP) begin
      func_s2 = item_s2.sweep_index[FUNC_AW-1:0];
    end else begin
      func_s2 = item_s2.cmd.index[FUNC_AW-1:0];
    end
  end

  assign gen_cmd_s2 = init_done_q && item_s2.kind == ITEM_CMD &&
      item_s2.cmd.table_id == TBL_FRER_GEN && item_s2.cmd.index < CMD_INDEX_W'(NUM_FUNCS);
  assign gen_read_s2 = (item_s2.kind == ITEM_FRAME && !bypass_s2 && entry_s2.gen_en) || gen_cmd_s2;
  assign gen_func_s2 = (item_s2.kind == ITEM_FRAME) ? entry_s2.gen_func[FUNC_AW-1:0] :
      item_s2.cmd.index[FUNC_AW-1:0];
  assign read_s2 = item_s2.kind == ITEM_CMD && item_s2.cmd.op == CMD_READ &&
      item_s2.cmd.table_id inside {TBL_FRER_STREAM, TBL_FRER_GEN, TBL_FRER_RECOV};

  // A commit brings its own configuration
  assign cfg_s2 = op_s2.commit ? gg_frer_recov_cfg_t'(item_s2.cmd.data[RECOV_CFG_W-1:0]) :
      cfg_rd_s2;

  // Millisecond count at t_eof for a frame, at now for a commit or sweep op
  assign time_ref_s2 = (item_s2.kind == ITEM_FRAME) ? item_s2.eof.t_eof : item_s2.now;
  assign early_s2 = gg_time_after(tb_ms_time, time_ref_s2);
  assign ms_s2 = early_s2 ? tb_ms_count - 1'b1 : tb_ms_count;

  // The sweep resets two milliseconds later than a frame would, so that no
  // frame still in flight can find the timer running
  assign timer_margin_s2 = (item_s2.kind == ITEM_SWEEP) ? MS_W'(2) : '0;

  always_comb begin
    terms_s2.seq = item_s2.eof.hdr.rtag_seq;
    terms_s2.ms = ms_s2;
    terms_s2.timer_limit = ms_s2 - MS_W'(cfg_s2.reset_timeout) - timer_margin_s2;
    terms_s2.timer_en = cfg_s2.reset_timeout != '0;
    terms_s2.history_len = cfg_s2.history_len;
    if (cfg_s2.history_len >= HIST_LEN_W'(FRER_HIST_W)) begin
      terms_s2.history_mask = '1;
    end else begin
      terms_s2.history_mask = (FRER_HIST_W'(1) << cfg_s2.history_len) - 1'b1;
    end
    terms_s2.match_alg = cfg_s2.match_alg;
    terms_s2.take_no_seq = cfg_s2.take_no_seq;
    terms_s2.latent_en = cfg_s2.latent_en;
    terms_s2.diff_step = 32'(cfg_s2.latent_paths) - 1'b1;
    terms_s2.latent_threshold = cfg_s2.latent_threshold;
    terms_s2.test_deadline = ms_s2 + MS_W'(cfg_s2.latent_test_period);
    terms_s2.reset_deadline = ms_s2 + MS_W'(cfg_s2.latent_reset_period);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s3 <= ITEM_NOP;
      read_s3 <= 1'b0;
      gen_read_s3 <= 1'b0;
      gen_write_s3 <= 1'b0;
    end else begin
      kind_s3 <= item_s2.kind;
      read_s3 <= read_s2;
      gen_read_s3 <= gen_read_s2;
      gen_write_s3 <= gen_cmd_s2 && item_s2.cmd.op == CMD_WRITE;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      body_s3 <= '{
          now: item_s2.now,
          eof: item_s2.eof,
          fwd: item_s2.fwd,
          cmd: item_s2.cmd,
          sweep_index: item_s2.sweep_index,
          metered: psfp_frer_stage.metered,
          meter_id: psfp_frer_stage.meter_id
      };
      entry_s3 <= entry_s2;
      cfg_s3 <= cfg_s2;
      gen_func_s3 <= gen_func_s2;
    end
  end

  // Recovery and generation state
  if (EN_FRER) begin : g_state
    gg_frer_recov #(
        .NUM_FUNCS(NUM_FUNCS)
    ) u_recov (
        .clk          (clk),
        .rst_n        (rst_n),
        .init_write   (init_func_write),
        .init_index   (FUNC_AW'(init_count)),
        .item_valid_s2(valid_s2),
        .op_s2        (op_s2),
        .func_s2      (func_s2),
        .terms_s2     (terms_s2),
        .op_s4        (op_s4),
        .func_s4      (func_s4),
        .state_s4     (state_s4),
        .result_s4    (result_s4),
        .lost_s4      (lost_s4),
        .state_wr_en  (state_wr_en)
    );

    gg_frer_gen #(
        .NUM_FUNCS(NUM_FUNCS)
    ) u_gen (
        .clk           (clk),
        .rst_n         (rst_n),
        .init_write    (init_func_write),
        .init_index    (FUNC_AW'(init_count)),
        .item_valid_s3 (kind_s3 != ITEM_NOP),
        .read_s3       (gen_read_s3),
        .func_s3       (gen_func_s3),
        .number_s4     (number_s4),
        .write_s4      (gen_write_s4),
        .write_value_s4(body_s4.cmd.data[SEQ_W-1:0]),
        .value_s4      (gen_value_s4),
        .gen_wr_en     (gen_wr_en)
    );
  end else begin : g_no_state
    assign op_s4 = '0;
    assign func_s4 = '0;
    assign state_s4 = '0;
    assign result_s4 = '0;
    assign lost_s4 = '0;
    assign state_wr_en = 1'b0;
    assign gen_value_s4 = '0;
    assign gen_wr_en = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s4 <= ITEM_NOP;
      read_s4 <= 1'b0;
      gen_write_s4 <= 1'b0;
      gen_cmd_s4 <= 1'b0;
    end else begin
      kind_s4 <= kind_s3;
      read_s4 <= read_s3;
      gen_write_s4 <= gen_write_s3;
      gen_cmd_s4 <= gen_read_s3 && kind_s3 == ITEM_CMD;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_s3 != ITEM_NOP) begin
      body_s4  <= body_s3;
      entry_s4 <= entry_s3;
      cfg_s4   <= cfg_s3;
    end
  end

  // Result of a frame
  assign frame_s4 = kind_s4 == ITEM_FRAME;
  assign bypass_s4 = body_s4.eof.header || body_s4.fwd.cut;
  assign frer_en_s4 = entry_s4.recov_en || entry_s4.gen_en;
  assign recov_drop_s4 = op_s4.frame && !result_s4.passed;

  always_comb begin
    if (result_s4.discarded) begin
      recov_drop_code_s4 = DROP_FRER_DUP;
    end else if (result_s4.rogue) begin
      recov_drop_code_s4 = DROP_FRER_ROGUE;
    end else begin
      recov_drop_code_s4 = DROP_FRER_NOSEQ;
    end
  end

  assign number_s4 = EN_FRER && frame_s4 && !bypass_s4 && entry_s4.gen_en &&
      body_s4.eof.drop == DROP_NONE && !recov_drop_s4;

  always_comb begin
    eof_next_s4 = body_s4.eof;
    fwd_next_s4 = body_s4.fwd;
    if (EN_FRER && !(frame_s4 && bypass_s4)) begin
      fwd_next_s4.frer_en = 1'b0;
      fwd_next_s4.seq_valid = 1'b0;
      fwd_next_s4.seq = '0;
      fwd_next_s4.encode_mask = '0;
      fwd_next_s4.sq_en = 1'b0;
      fwd_next_s4.sq = '0;
      if (frame_s4 && frer_en_s4) begin
        fwd_next_s4.frer_en = 1'b1;
        fwd_next_s4.encode_mask = entry_s4.encode_mask;
        if (number_s4) begin
          fwd_next_s4.seq_valid = 1'b1;
          fwd_next_s4.seq = gen_value_s4;
        end else if (body_s4.eof.hdr.rtag) begin
          fwd_next_s4.seq_valid = 1'b1;
          fwd_next_s4.seq = body_s4.eof.hdr.rtag_seq;
        end
        if (op_s4.frame && result_s4.passed && cfg_s4.sq_en) begin
          fwd_next_s4.sq_en = 1'b1;
          fwd_next_s4.sq = cfg_s4.sq;
        end
      end
      if (recov_drop_s4) begin
        eof_next_s4.drop = recov_drop_code_s4;
      end
    end
  end

  // Counter events
  assign evt_valid_next_s4 = op_s4.frame ||
      (op_s4.sweep && (result_s4.reset || result_s4.latent_reset));

  always_comb begin
    evt_next_s4 = '0;
    if (evt_valid_next_s4) begin
      evt_next_s4.func = FRER_FUNC_W'(func_s4);
      evt_next_s4.passed = result_s4.passed;
      evt_next_s4.discarded = result_s4.discarded;
      evt_next_s4.out_of_order = result_s4.out_of_order;
      evt_next_s4.rogue = result_s4.rogue;
      evt_next_s4.tagless = result_s4.tagless;
      evt_next_s4.reset = result_s4.reset;
      evt_next_s4.latent_reset = result_s4.latent_reset;
      evt_next_s4.lost = lost_s4;
    end
  end

  // Read-back
  always_comb begin
    readback_s4 = '0;
    readback_s4.latent_diff = state_s4.latent_diff;
    readback_s4.last_pass_ms = state_s4.last_pass_ms;
    readback_s4.history = state_s4.history;
    readback_s4.latent_error = state_s4.latent_error;
    readback_s4.take_any = state_s4.take_any;
    readback_s4.recov_seq = state_s4.recov_seq;
    rsp_next_s4 = '0;
    rsp_next_s4.valid = read_s4;
    if (read_s4 && EN_FRER) begin
      unique case (body_s4.cmd.table_id)
        TBL_FRER_STREAM: rsp_next_s4.data = CMD_DATA_W'(entry_s4);
        TBL_FRER_GEN: begin
          if (gen_cmd_s4) begin
            rsp_next_s4.data = CMD_DATA_W'(gen_value_s4);
          end
        end
        default: begin
          if (op_s4.read) begin
            rsp_next_s4.data = {readback_s4, cfg_s4};
          end
        end
      endcase
    end
  end

  // Outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s5 <= ITEM_NOP;
      frer_csr_evt_valid <= 1'b0;
      frer_csr_evt <= '0;
      frer_csr_latent <= 1'b0;
      frer_csr_rsp <= '0;
    end else begin
      kind_s5 <= kind_s4;
      frer_csr_evt_valid <= evt_valid_next_s4;
      frer_csr_evt <= evt_next_s4;
      frer_csr_latent <= op_s4.sweep && result_s4.latent_set;
      frer_csr_rsp <= rsp_next_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_s4 != ITEM_NOP) begin
      body_s5 <= body_s4;
      body_s5.eof <= eof_next_s4;
      body_s5.fwd <= fwd_next_s4;
    end
  end

  assign frer_psfp_stage = '{
          item: '{
              kind: kind_s5,
              now: body_s5.now,
              eof: body_s5.eof,
              fwd: body_s5.fwd,
              cmd: body_s5.cmd,
              sweep_index: body_s5.sweep_index
          },
          metered: body_s5.metered,
          meter_id: body_s5.meter_id
      };

endmodule
