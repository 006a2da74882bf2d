// Two-rate three-color flow meters. Buckets refill by the time since the
// meter's last update times its rate, with every fraction bit kept, so a
// refill done in pieces by the sweep equals one done at once. We read the
// meter at the filter's second stage, form the interval with a bypass of the
// last update time and multiply it in 16-bit pieces in the next, and close
// the bucket loop over two stages with a bypass of the last two results,
// which lets frames of one meter follow each other every other cycle.
module gg_psfp_meter
  import gg_pkg::*;
  import gg_psfp_pkg::*;
#(
    parameter int NUM_INST = 512,
    localparam int IDX_W = $clog2(NUM_INST)
) (
    input logic clk,
    input logic rst_n,

    // Clearing after reset
    input logic             init_busy,
    input logic [IDX_W-1:0] init_index,

    // Second stage. Only the command and sweep fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_item_t item_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     meter_rd_s1,
    input gg_inst_t meter_id_s1,

    // Third stage
    input psfp_stage_t stage_s2,
    output logic [CMD_DATA_W-1:0] meter_rsp_s2,

    output gg_item_t psfp_ats_item
);

  localparam int CFG_W = $bits(psfp_meter_cfg_t);
  localparam int STATE_W = $bits(psfp_meter_state_t);
  localparam int HIST = 2;
  localparam int PART_W = 32;
  localparam int PARTS = 6;

  typedef logic signed [SUM_W-1:0] sum_t;

  // Item between the interval and the update stages
  typedef struct packed {
    gg_item_t item;
    logic frame;
    logic sweep;
    logic cmd;
    logic wr;
    logic [IDX_W-1:0] meter;
    gg_time_t last_time;
    psfp_meter_cfg_t cfg;
    psfp_meter_state_t ram_state;
  } stage_t;

  typedef struct packed {
    logic wr;
    logic [IDX_W-1:0] meter;
    psfp_meter_state_t state;
  } hist_t;

  // RAM reads and config writes
  logic s1_sweep;
  logic s1_cmd;
  logic s1_read;
  logic [IDX_W-1:0] s1_addr;
  logic cfg_wr_en;
  logic [IDX_W-1:0] cfg_wr_addr;
  psfp_meter_cfg_t cfg_wr_data;
  psfp_meter_cfg_t cfg_rd_data;
  psfp_meter_state_t state_rd_data;
  logic state_wr_en;
  logic [IDX_W-1:0] state_wr_addr;
  psfp_meter_state_t state_wr_data;

  // Update interval and partial products
  logic s2_read_q;
  gg_item_t s2_item;
  logic s2_frame;
  logic s2_sweep;
  logic s2_cmd;
  logic [IDX_W-1:0] s2_meter;
  gg_time_t s2_last;
  gg_time_t s2_ref;
  logic s2_wr;
  gg_time_t s2_dt;
  gg_time_t s2_new_last;
  logic s3_cancel;
  logic [PARTS-1:0][PART_W-1:0] s2_cir_part;
  logic [PARTS-1:0][PART_W-1:0] s2_eir_part;

  // Refill sums
  stage_t s3_q;
  logic [PARTS-1:0][PART_W-1:0] s3_cir_part_q;
  logic [PARTS-1:0][PART_W-1:0] s3_eir_part_q;
  // The last update time travels in the stage record instead
  /* verilator lint_off UNUSEDSIGNAL */
  psfp_meter_state_t s3_state;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_t s3_cir_refill;
  sum_t s3_eir_refill;
  sum_t s3_len;
  sum_t s3_cbs;

  // Color and write-back
  // The RAM copy of the state is dead once the bypass has chosen
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t s4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_t s4_commit_sum_q;
  sum_t s4_commit_over_q;
  sum_t s4_commit_left_q;
  sum_t s4_excess_sum_q;
  logic s4_mark_red_q;
  sum_t s4_len;
  sum_t s4_cbs;
  sum_t s4_ebs;
  logic s4_commit_full;
  sum_t s4_overflow;
  sum_t s4_excess_total;
  sum_t s4_excess_over;
  sum_t s4_excess_left;
  logic s4_excess_full;
  logic s4_green_fit;
  logic s4_yellow_fit;
  logic s4_in_yellow;
  // Clamped to the burst size, so the top bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t s4_commit_ref;
  sum_t s4_excess_ref;
  /* verilator lint_on UNUSEDSIGNAL */
  gg_color_e s4_color;
  psfp_meter_state_t s4_state;
  gg_item_t s4_item;

  hist_t [HIST-1:0] hist_q;
  logic [HIST-1:0] s3_hist_hit_q;
  logic s3_cmd_hit_q;
  gg_item_t out_item_q;

  function automatic sum_t bytes_to_bucket(logic [BURST_W-1:0] value);
    return sum_t'(value) <<< BUCKET_FRAC_W;
  endfunction

  function automatic logic [PARTS-1:0][PART_W-1:0] partials(gg_time_t dt, logic [RATE_W-1:0] rate);
    partials[0] = PART_W'(dt[15:0] * rate[14:0]);
    partials[1] = PART_W'(dt[15:0] * rate[29:15]);
    partials[2] = PART_W'(dt[31:16] * rate[14:0]);
    partials[3] = PART_W'(dt[31:16] * rate[29:15]);
    partials[4] = PART_W'(dt[39:32] * rate[14:0]);
    partials[5] = PART_W'(dt[39:32] * rate[29:15]);
  endfunction

  function automatic sum_t refill(logic [PARTS-1:0][PART_W-1:0] part);
    return sum_t'(part[0]) + (sum_t'(part[1]) <<< 15) + (sum_t'(part[2]) <<< 16) +
        (sum_t'(part[3]) <<< 31) + (sum_t'(part[4]) <<< 32) + (sum_t'(part[5]) <<< 47);
  endfunction

  // Second stage
  assign s1_sweep = item_s1.kind == ITEM_SWEEP && item_s1.sweep_index < CMD_INDEX_W'(NUM_INST);
  assign s1_cmd = item_s1.kind == ITEM_CMD && item_s1.cmd.table_id == TBL_METER &&
      item_s1.cmd.index < CMD_INDEX_W'(NUM_INST);
  assign s1_read = (meter_rd_s1 && (INST_W + 1)'(meter_id_s1) < (INST_W + 1)'(NUM_INST)) || s1_sweep ||
      (s1_cmd && item_s1.cmd.op == CMD_READ);
  always_comb begin
    if (item_s1.kind == ITEM_FRAME) begin
      s1_addr = IDX_W'(meter_id_s1);
    end else if (item_s1.kind == ITEM_SWEEP) begin
      s1_addr = IDX_W'(item_s1.sweep_index);
    end else begin
      s1_addr = IDX_W'(item_s1.cmd.index);
    end
  end

  assign cfg_wr_en   = init_busy || (s1_cmd && item_s1.cmd.op == CMD_WRITE);
  assign cfg_wr_addr = init_busy ? init_index : IDX_W'(item_s1.cmd.index);
  assign cfg_wr_data = init_busy ? '0 : psfp_meter_cfg_t'(item_s1.cmd.data[CFG_W-1:0]);

  gg_ram_1r1w #(
      .DEPTH(NUM_INST),
      .WIDTH(CFG_W)
  ) u_cfg (
      .clk    (clk),
      .rd_en  (s1_read),
      .rd_addr(s1_addr),
      .rd_data(cfg_rd_data),
      .wr_en  (cfg_wr_en),
      .wr_addr(cfg_wr_addr),
      .wr_data(cfg_wr_data)
  );

  gg_ram_1r1w #(
      .DEPTH(NUM_INST),
      .WIDTH(STATE_W)
  ) u_state (
      .clk    (clk),
      .rd_en  (s1_read),
      .rd_addr(s1_addr),
      .rd_data(state_rd_data),
      .wr_en  (state_wr_en),
      .wr_addr(state_wr_addr),
      .wr_data(state_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_read_q <= 1'b0;
    end else begin
      s2_read_q <= s1_cmd && item_s1.cmd.op == CMD_READ;
    end
  end

  assign meter_rsp_s2 = s2_read_q ? CMD_DATA_W'(cfg_rd_data) : '0;

  // Last update time through the bypass. A sweep one stage ahead is skipped
  // here, because a metered frame right behind it on its meter cancels it.
  assign s2_item = stage_s2.item;
  assign s2_frame = stage_s2.metered && (INST_W + 1)'(stage_s2.meter_id) < (INST_W + 1)'(NUM_INST);
  assign s2_sweep = s2_item.kind == ITEM_SWEEP && s2_item.sweep_index < CMD_INDEX_W'(NUM_INST);
  assign s2_cmd = s2_item.kind == ITEM_CMD && s2_item.cmd.table_id == TBL_METER &&
      s2_item.cmd.op == CMD_WRITE && s2_item.cmd.index < CMD_INDEX_W'(NUM_INST);
  always_comb begin
    if (s2_frame) begin
      s2_meter = IDX_W'(stage_s2.meter_id);
    end else if (s2_sweep) begin
      s2_meter = IDX_W'(s2_item.sweep_index);
    end else begin
      s2_meter = IDX_W'(s2_item.cmd.index);
    end
  end

  always_comb begin
    s2_last = state_rd_data.last_time;
    if (hist_q[0].wr && hist_q[0].meter == s2_meter) begin
      s2_last = hist_q[0].state.last_time;
    end
    if (s4_q.wr && s4_q.meter == s2_meter) begin
      s2_last = s4_q.last_time;
    end
    if (s3_q.wr && !s3_q.sweep && s3_q.meter == s2_meter) begin
      s2_last = s3_q.last_time;
    end
  end

  assign s2_ref = s2_frame ? s2_item.eof.t_eof : s2_item.now - SWEEP_HORIZON;
  assign s2_wr = s2_frame || s2_cmd || (s2_sweep && gg_time_after(s2_ref, s2_last));
  assign s2_dt = (s2_wr && !s2_cmd && gg_time_after(s2_ref, s2_last)) ? s2_ref - s2_last : '0;
  assign s2_new_last = s2_cmd ? s2_item.eof.t_eof : s2_ref;
  assign s3_cancel = s2_frame && s3_q.sweep && s3_q.meter == s2_meter;

  // Partial products of the refill
  assign s2_cir_part = partials(s2_dt, cfg_rd_data.cir);
  assign s2_eir_part = partials(s2_dt, cfg_rd_data.eir);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_q <= '0;
      s3_cir_part_q <= '0;
      s3_eir_part_q <= '0;
    end else begin
      s3_q <= '{
          item: s2_item,
          frame: s2_frame,
          sweep: s2_sweep,
          cmd: s2_cmd,
          wr: s2_wr,
          meter: s2_meter,
          last_time: s2_new_last,
          cfg: s2_cmd ? psfp_meter_cfg_t'(s2_item.cmd.data[CFG_W-1:0]) : cfg_rd_data,
          ram_state: state_rd_data
      };
      s3_cir_part_q <= s2_cir_part;
      s3_eir_part_q <= s2_eir_part;
    end
  end

  // Bypass hits, compared one stage early against the entries that will then sit in the history
  // and in stage 4, so the meter compare stays off the bucket sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_hist_hit_q <= '0;
      s3_cmd_hit_q  <= 1'b0;
    end else begin
      s3_hist_hit_q[0] <= s4_q.wr && s4_q.meter == s2_meter;
      for (int h = 1; h < HIST; h++) begin
        s3_hist_hit_q[h] <= hist_q[h-1].wr && hist_q[h-1].meter == s2_meter;
      end
      s3_cmd_hit_q <= s3_q.wr && !s3_cancel && s3_q.cmd && s3_q.meter == s2_meter;
    end
  end

  // Bucket through the bypass. One stage ahead only a command can matter,
  // because a sweep there on the same meter was cancelled by this frame.
  always_comb begin
    s3_state = s3_q.ram_state;
    for (int h = HIST - 1; h >= 0; h--) begin
      if (s3_hist_hit_q[h]) begin
        s3_state = hist_q[h].state;
      end
    end
    if (s3_cmd_hit_q) begin
      s3_state = '{
          mark_red: 1'b0,
          last_time: s4_q.last_time,
          excess: BUCKET_W'(bytes_to_bucket(s4_q.cfg.ebs)),
          commit: BUCKET_W'(bytes_to_bucket(s4_q.cfg.cbs))
      };
    end
  end

  assign s3_cir_refill = refill(s3_cir_part_q);
  assign s3_eir_refill = refill(s3_eir_part_q);
  assign s3_len = s3_q.frame ? bytes_to_bucket(BURST_W'(s3_q.item.eof.len)) : '0;
  assign s3_cbs = bytes_to_bucket(s3_q.cfg.cbs);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_q <= '0;
      s4_commit_sum_q <= '0;
      s4_commit_over_q <= '0;
      s4_commit_left_q <= '0;
      s4_excess_sum_q <= '0;
      s4_mark_red_q <= 1'b0;
    end else begin
      s4_q <= s3_q;
      s4_q.wr <= s3_q.wr && !s3_cancel;
      s4_commit_sum_q <= sum_t'(s3_state.commit) + s3_cir_refill;
      s4_commit_over_q <= sum_t'(s3_state.commit) + s3_cir_refill - s3_cbs;
      s4_commit_left_q <= sum_t'(s3_state.commit) + s3_cir_refill - s3_len;
      s4_excess_sum_q <= sum_t'(s3_state.excess) + s3_eir_refill;
      s4_mark_red_q <= s3_state.mark_red;
    end
  end

  // Clamp, couple and color
  assign s4_len = s4_q.frame ? bytes_to_bucket(BURST_W'(s4_q.item.eof.len)) : '0;
  assign s4_cbs = bytes_to_bucket(s4_q.cfg.cbs);
  assign s4_ebs = bytes_to_bucket(s4_q.cfg.ebs);
  assign s4_commit_full = !s4_commit_over_q[SUM_W-1];
  assign s4_commit_ref = s4_commit_full ? s4_cbs : s4_commit_sum_q;
  assign s4_green_fit = s4_len <= s4_cbs && !s4_commit_left_q[SUM_W-1];
  assign s4_overflow = (s4_q.cfg.coupling && s4_commit_full) ? s4_commit_over_q : '0;
  assign s4_excess_total = s4_excess_sum_q + s4_overflow;
  assign s4_excess_over = s4_excess_sum_q + s4_overflow - s4_ebs;
  assign s4_excess_left = s4_excess_sum_q + s4_overflow - s4_len;
  assign s4_excess_full = !s4_excess_over[SUM_W-1];
  assign s4_excess_ref = s4_excess_full ? s4_ebs : s4_excess_total;
  assign s4_yellow_fit = s4_len <= s4_ebs && !s4_excess_left[SUM_W-1];
  assign s4_in_yellow = s4_q.cfg.color_aware && s4_q.item.eof.hdr.dei;

  always_comb begin
    s4_color = COLOR_RED;
    s4_state = '{
        mark_red: s4_mark_red_q,
        last_time: s4_q.last_time,
        excess: BUCKET_W'(s4_excess_ref),
        commit: BUCKET_W'(s4_commit_ref)
    };
    if (s4_q.cmd) begin
      s4_state.mark_red = 1'b0;
      s4_state.commit   = BUCKET_W'(s4_cbs);
      s4_state.excess   = BUCKET_W'(s4_ebs);
    end else if (s4_q.frame) begin
      if (s4_mark_red_q) begin
        s4_color = COLOR_RED;
      end else if (!s4_in_yellow && s4_green_fit) begin
        s4_color = COLOR_GREEN;
        s4_state.commit = s4_commit_full ? BUCKET_W'(s4_cbs - s4_len) : BUCKET_W'(s4_commit_left_q);
      end else if (s4_yellow_fit) begin
        s4_color = COLOR_YELLOW;
        s4_state.excess = s4_excess_full ? BUCKET_W'(s4_ebs - s4_len) : BUCKET_W'(s4_excess_left);
      end else begin
        s4_color = COLOR_RED;
        s4_state.mark_red = s4_q.cfg.mark_red_en;
      end
    end
  end

  always_comb begin
    s4_item = s4_q.item;
    if (s4_q.frame) begin
      s4_item.fwd.color = s4_color;
      if (s4_color == COLOR_RED || (s4_color == COLOR_YELLOW && s4_q.cfg.drop_yellow)) begin
        s4_item.eof.drop = DROP_RED;
      end
    end
  end

  // Write-back
  assign state_wr_en   = init_busy || s4_q.wr;
  assign state_wr_addr = init_busy ? init_index : s4_q.meter;
  assign state_wr_data = init_busy ? '0 : s4_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
      out_item_q <= '0;
    end else begin
      hist_q <= {hist_q[HIST-2:0], hist_t'{wr: s4_q.wr, meter: s4_q.meter, state: s4_state}};
      out_item_q <= s4_item;
    end
  end

  assign psfp_ats_item = out_item_q;

endmodule
