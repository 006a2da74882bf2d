// Asynchronous traffic shaper. Every item of the ingress pipeline passes in
// five cycles. We read the instance and group configuration, form L x tpb and
// every term that does not depend on bucket state, and then one update stage
// computes E, the residence test and the next bucket and group times from the
// current state, bypassing the two results not yet written back to RAM.
module gg_ats
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST  = 512
) (
    input  logic     clk,
    input  logic     rst_n,
    output logic     ats_init_done,
    input  gg_item_t psfp_ats_item,
    output gg_item_t ats_qm_item,
    output gg_rsp_t  ats_csr_rsp
);

  localparam int NUM_GROUPS = NUM_INST / 2;
  localparam int INST_AW = $clog2(NUM_INST);
  localparam int GROUP_AW = $clog2(NUM_GROUPS);
  localparam int PORT_GROUPS = NUM_PORTS * 8;
  localparam int PORT_GROUP_AW = $clog2(PORT_GROUPS);
  localparam int INIT_W = $clog2(INIT_MIN_CYCLES);

  // Entry layouts in cmd.data
  localparam int INST_TPB_LSB = 0;
  localparam int INST_CBS_LSB = 32;
  localparam int INST_GROUP_LSB = 64;
  localparam int INST_RESET_BIT = 80;
  localparam int READ_BURST_LSB = 128;
  localparam int READ_STATE_LSB = 192;
  localparam int GROUP_RESIDENCE_LSB = 0;
  localparam int GROUP_RESET_BIT = 64;
  localparam int PORT_GROUP_LSB = 0;
  localparam int PORT_GROUP_EN_BIT = 16;

  localparam gg_time_t HORIZON = gg_time_t'(1) << SWEEP_HORIZON_LOG2;
  localparam gg_time_t RESET_TIME = '0 - HORIZON;

  typedef logic [INST_AW-1:0] inst_addr_t;
  typedef logic [GROUP_AW-1:0] group_addr_t;

  typedef struct packed {
    group_addr_t group;
    logic [CBS_W-1:0] cbs;
    logic [TPB_W-1:0] tpb;
  } inst_cfg_t;

  typedef struct packed {
    gg_time_t burst;
    gg_time_t bucket;
  } inst_state_t;

  typedef struct packed {
    logic enable;
    group_addr_t group;
  } port_group_t;

  // What an item does here
  typedef struct packed {
    logic frame;
    logic shaped;
    logic grouped;
    logic inst_write;
    logic inst_reset;
    logic group_write;
    logic group_reset;
    logic read;
    logic inst_read;
    logic group_read;
    logic port_group_read;
    logic sweep_inst;
    logic sweep_group;
    logic inst_touch;
    logic group_touch;
  } op_t;

  // Item fields other than its kind
  typedef struct packed {
    gg_time_t now;
    gg_eof_t eof;
    gg_fwd_t fwd;
    gg_cmd_t cmd;
    logic [CMD_INDEX_W-1:0] sweep_index;
  } body_t;

  typedef struct packed {
    gg_time_t arrival;
    gg_time_t neg_arrival;
    gg_time_t lc;
    gg_time_t lc_minus_arrival;
    gg_time_t lc_past_deadline;
    gg_time_t not_deadline;
    gg_time_t arrival_plus_lc;
    gg_time_t horizon;
    gg_time_t neg_horizon;
  } terms_t;

  // Initialization
  logic [INIT_W-1:0] init_count;
  logic init_done_q;
  logic init_inst_write;
  logic init_group_write;

  // Entry
  op_t op_in;
  logic port_group_write_in;
  inst_addr_t inst_in;
  inst_cfg_t inst_cfg_in;
  logic inst_cfg_wr_en;
  inst_addr_t inst_cfg_wr_addr;
  inst_cfg_t inst_cfg_wr_data;

  // Stage 1
  gg_item_e kind_s1;
  body_t item_s1;
  op_t op_s1;
  logic port_group_write_s1;
  inst_addr_t inst_s1;
  inst_cfg_t inst_cfg_s1;
  port_group_t port_group_s1;
  group_addr_t group_s1;
  logic grouped_s1;
  logic mul_valid_s1;
  logic [CBS_W-1:0] mul_multiplicand_s1;
  logic [TPB_W-1:0] mul_tpb_s1;
  logic group_cfg_wr_en;
  group_addr_t group_cfg_wr_addr;
  gg_time_t group_cfg_wr_data;

  // Stage 2
  gg_item_e kind_s2;
  body_t item_s2;
  op_t op_s2;
  inst_addr_t inst_s2;
  group_addr_t group_s2;
  inst_cfg_t inst_cfg_s2;
  port_group_t port_group_s2;
  gg_time_t residence_s2;

  // Stage 3
  gg_item_e kind_s3;
  body_t item_s3;
  op_t op_s3;
  inst_addr_t inst_s3;
  group_addr_t group_s3;
  inst_cfg_t inst_cfg_s3;
  port_group_t port_group_s3;
  gg_time_t residence_s3;
  gg_time_t deadline_s3;
  gg_time_t product_s3;
  terms_t terms_s3;
  logic hit_inst_new_s3;
  logic hit_inst_old_s3;
  logic hit_group_new_s3;
  logic hit_group_old_s3;

  // Stage 4, the update stage
  gg_item_e kind_s4;
  body_t item_s4;
  op_t op_s4;
  inst_addr_t inst_s4;
  group_addr_t group_s4;
  inst_cfg_t inst_cfg_s4;
  port_group_t port_group_s4;
  gg_time_t residence_s4;
  terms_t terms_s4;
  logic hit_inst_new_s4;
  logic hit_inst_old_s4;
  logic hit_group_new_s4;
  logic hit_group_old_s4;
  inst_state_t inst_state_ram_s4;
  gg_time_t group_time_ram_s4;
  inst_state_t inst_state_s4;
  gg_time_t group_time_s4;
  gg_time_t elig_s4;
  logic discard_s4;
  inst_state_t inst_state_next_s4;
  gg_time_t group_time_next_s4;
  gg_eof_t eof_next_s4;
  gg_fwd_t fwd_next_s4;
  gg_rsp_t rsp_next_s4;

  // Stages 5 and 6, results waiting for write-back
  gg_item_e kind_s5;
  body_t item_s5;
  logic inst_touch_s5;
  logic group_touch_s5;
  inst_addr_t inst_s5;
  group_addr_t group_s5;
  inst_state_t inst_state_s5;
  gg_time_t group_time_s5;
  gg_rsp_t rsp_s5;
  inst_state_t inst_state_s6;
  gg_time_t group_time_s6;

  // RAM write ports
  logic inst_state_wr_en;
  inst_addr_t inst_state_wr_addr;
  inst_state_t inst_state_wr_data;
  logic group_time_wr_en;
  group_addr_t group_time_wr_addr;
  gg_time_t group_time_wr_data;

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

  assign ats_init_done = init_done_q;
  assign init_inst_write = !init_done_q && init_count < INIT_W'(NUM_INST);
  assign init_group_write = !init_done_q && init_count < INIT_W'(NUM_GROUPS);

  // Entry decode
  gg_ats_decode #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (NUM_INST)
  ) u_decode (
      .init_done       (init_done_q),
      .kind            (psfp_ats_item.kind),
      .drop            (psfp_ats_item.eof.drop),
      .bypass          (psfp_ats_item.eof.header || psfp_ats_item.fwd.cut),
      .ats_en          (psfp_ats_item.fwd.ats_en),
      .sweep_index     (psfp_ats_item.sweep_index),
      .cmd_op          (psfp_ats_item.cmd.op),
      .table_id        (psfp_ats_item.cmd.table_id),
      .index           (psfp_ats_item.cmd.index),
      .inst_reset_flag (psfp_ats_item.cmd.data[INST_RESET_BIT]),
      .group_reset_flag(psfp_ats_item.cmd.data[GROUP_RESET_BIT]),
      .frame           (op_in.frame),
      .shaped          (op_in.shaped),
      .sweep_inst      (op_in.sweep_inst),
      .sweep_group     (op_in.sweep_group),
      .read            (op_in.read),
      .inst_write      (op_in.inst_write),
      .inst_reset      (op_in.inst_reset),
      .inst_read       (op_in.inst_read),
      .group_write     (op_in.group_write),
      .group_reset     (op_in.group_reset),
      .group_read      (op_in.group_read),
      .port_group_write(port_group_write_in),
      .port_group_read (op_in.port_group_read)
  );

  // Set in stage 2
  assign op_in.grouped = 1'b0;
  assign op_in.group_touch = 1'b0;
  assign op_in.inst_touch = op_in.shaped | op_in.inst_write | op_in.sweep_inst;

  always_comb begin
    unique case (psfp_ats_item.kind)
      ITEM_FRAME: inst_in = psfp_ats_item.fwd.ats_inst[INST_AW-1:0];
      ITEM_SWEEP: inst_in = psfp_ats_item.sweep_index[INST_AW-1:0];
      default: inst_in = psfp_ats_item.cmd.index[INST_AW-1:0];
    endcase
  end

  // Instance configuration, written here so that the next item already sees it
  assign inst_cfg_in.tpb   = psfp_ats_item.cmd.data[INST_TPB_LSB+:TPB_W];
  assign inst_cfg_in.cbs   = psfp_ats_item.cmd.data[INST_CBS_LSB+:CBS_W];
  assign inst_cfg_in.group = psfp_ats_item.cmd.data[INST_GROUP_LSB+:GROUP_AW];

  always_comb begin
    if (init_inst_write) begin
      inst_cfg_wr_en   = 1'b1;
      inst_cfg_wr_addr = inst_addr_t'(init_count);
      inst_cfg_wr_data = '0;
    end else begin
      inst_cfg_wr_en   = op_in.inst_write;
      inst_cfg_wr_addr = inst_in;
      inst_cfg_wr_data = inst_cfg_in;
    end
  end

  gg_ram_1r1w #(
      .DEPTH(NUM_INST),
      .WIDTH($bits(inst_cfg_t))
  ) u_inst_cfg (
      .clk    (clk),
      .rd_en  (op_in.shaped | op_in.inst_read),
      .rd_addr(inst_in),
      .rd_data(inst_cfg_s1),
      .wr_en  (inst_cfg_wr_en),
      .wr_addr(inst_cfg_wr_addr),
      .wr_data(inst_cfg_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s1 <= ITEM_NOP;
      op_s1 <= '0;
      port_group_write_s1 <= 1'b0;
    end else begin
      kind_s1 <= psfp_ats_item.kind;
      op_s1 <= op_in;
      port_group_write_s1 <= port_group_write_in;
    end
  end

  always_ff @(posedge clk) begin
    if (psfp_ats_item.kind != ITEM_NOP) begin
      item_s1.now <= psfp_ats_item.now;
      item_s1.eof <= psfp_ats_item.eof;
      item_s1.fwd <= psfp_ats_item.fwd;
      item_s1.cmd <= psfp_ats_item.cmd;
      item_s1.sweep_index <= psfp_ats_item.sweep_index;
      inst_s1 <= inst_in;
    end
  end

  // Port default groups
  gg_ats_port_group #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (NUM_INST)
  ) u_port_group (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd         (kind_s1 == ITEM_CMD),
      .cmd_addr    (item_s1.cmd.index[PORT_GROUP_AW-1:0]),
      .port        (item_s1.eof.port),
      .rx_prio     (item_s1.fwd.rx_prio),
      .write       (port_group_write_s1),
      .write_enable(item_s1.cmd.data[PORT_GROUP_EN_BIT]),
      .write_group (item_s1.cmd.data[PORT_GROUP_LSB+:GROUP_AW]),
      .enable      (port_group_s1.enable),
      .group       (port_group_s1.group)
  );

  // Group of the item
  assign grouped_s1 = op_s1.shaped || (op_s1.frame && port_group_s1.enable);

  always_comb begin
    if (op_s1.shaped) begin
      group_s1 = inst_cfg_s1.group;
    end else if (kind_s1 == ITEM_FRAME) begin
      group_s1 = port_group_s1.group;
    end else if (kind_s1 == ITEM_SWEEP) begin
      group_s1 = item_s1.sweep_index[GROUP_AW-1:0];
    end else begin
      group_s1 = item_s1.cmd.index[GROUP_AW-1:0];
    end
  end

  // Group configuration, written in the stage that reads it
  always_comb begin
    if (init_group_write) begin
      group_cfg_wr_en   = 1'b1;
      group_cfg_wr_addr = group_addr_t'(init_count);
      group_cfg_wr_data = '0;
    end else begin
      group_cfg_wr_en   = op_s1.group_write;
      group_cfg_wr_addr = group_s1;
      group_cfg_wr_data = item_s1.cmd.data[GROUP_RESIDENCE_LSB+:TIME_W];
    end
  end

  gg_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(TIME_W)
  ) u_group_cfg (
      .clk    (clk),
      .rd_en  (grouped_s1 | op_s1.group_read),
      .rd_addr(group_s1),
      .rd_data(residence_s2),
      .wr_en  (group_cfg_wr_en),
      .wr_addr(group_cfg_wr_addr),
      .wr_data(group_cfg_wr_data)
  );

  // L x tpb for frames, CBS x tpb for instance commits
  assign mul_valid_s1 = op_s1.shaped | op_s1.inst_write;

  always_comb begin
    if (op_s1.shaped) begin
      mul_multiplicand_s1 = CBS_W'(item_s1.eof.len);
      mul_tpb_s1 = inst_cfg_s1.tpb;
    end else begin
      mul_multiplicand_s1 = item_s1.cmd.data[INST_CBS_LSB+:CBS_W];
      mul_tpb_s1 = item_s1.cmd.data[INST_TPB_LSB+:TPB_W];
    end
  end

  gg_ats_mul u_mul (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (mul_valid_s1),
      .multiplicand(mul_multiplicand_s1),
      .tpb         (mul_tpb_s1),
      .product     (product_s3)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s2 <= ITEM_NOP;
      op_s2   <= '0;
    end else begin
      kind_s2 <= kind_s1;
      op_s2 <= op_s1;
      op_s2.grouped <= grouped_s1;
      op_s2.group_touch <= grouped_s1 | op_s1.group_write | op_s1.sweep_group;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_s1 != ITEM_NOP) begin
      item_s2 <= item_s1;
      inst_s2 <= inst_s1;
      group_s2 <= group_s1;
      inst_cfg_s2 <= inst_cfg_s1;
      port_group_s2 <= port_group_s1;
    end
  end

  // Residence deadline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s3 <= ITEM_NOP;
      op_s3   <= '0;
    end else begin
      kind_s3 <= kind_s2;
      op_s3   <= op_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_s2 != ITEM_NOP) begin
      item_s3 <= item_s2;
      inst_s3 <= inst_s2;
      group_s3 <= group_s2;
      inst_cfg_s3 <= inst_cfg_s2;
      port_group_s3 <= port_group_s2;
      residence_s3 <= residence_s2;
      deadline_s3 <= item_s2.eof.arrival + residence_s2;
    end
  end

  // Terms that do not depend on bucket state
  always_comb begin
    terms_s3.arrival = item_s3.eof.arrival;
    terms_s3.neg_arrival = '0 - item_s3.eof.arrival;
    terms_s3.lc = product_s3;
    terms_s3.lc_minus_arrival = terms_s3.lc - item_s3.eof.arrival;
    terms_s3.lc_past_deadline = terms_s3.lc + ~deadline_s3;
    terms_s3.not_deadline = ~deadline_s3;
    terms_s3.arrival_plus_lc = item_s3.eof.arrival + terms_s3.lc;
    terms_s3.horizon = item_s3.now - HORIZON;
    terms_s3.neg_horizon = HORIZON - item_s3.now;
  end

  // Results still in flight when the state RAMs are read. A discarded frame
  // writes its unchanged state back, so a match needs no discard result.
  assign hit_inst_new_s3  = op_s4.inst_touch && inst_s4 == inst_s3;
  assign hit_inst_old_s3  = inst_touch_s5 && inst_s5 == inst_s3;
  assign hit_group_new_s3 = op_s4.group_touch && group_s4 == group_s3;
  assign hit_group_old_s3 = group_touch_s5 && group_s5 == group_s3;

  gg_ram_1r1w #(
      .DEPTH(NUM_INST),
      .WIDTH($bits(inst_state_t))
  ) u_inst_state (
      .clk    (clk),
      .rd_en  (op_s3.inst_touch | op_s3.inst_read),
      .rd_addr(inst_s3),
      .rd_data(inst_state_ram_s4),
      .wr_en  (inst_state_wr_en),
      .wr_addr(inst_state_wr_addr),
      .wr_data(inst_state_wr_data)
  );

  gg_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(TIME_W)
  ) u_group_time (
      .clk    (clk),
      .rd_en  (op_s3.group_touch | op_s3.group_read),
      .rd_addr(group_s3),
      .rd_data(group_time_ram_s4),
      .wr_en  (group_time_wr_en),
      .wr_addr(group_time_wr_addr),
      .wr_data(group_time_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s4 <= ITEM_NOP;
      op_s4 <= '0;
      hit_inst_new_s4 <= 1'b0;
      hit_inst_old_s4 <= 1'b0;
      hit_group_new_s4 <= 1'b0;
      hit_group_old_s4 <= 1'b0;
    end else begin
      kind_s4 <= kind_s3;
      op_s4 <= op_s3;
      hit_inst_new_s4 <= hit_inst_new_s3;
      hit_inst_old_s4 <= hit_inst_old_s3;
      hit_group_new_s4 <= hit_group_new_s3;
      hit_group_old_s4 <= hit_group_old_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_s3 != ITEM_NOP) begin
      item_s4 <= item_s3;
      inst_s4 <= inst_s3;
      group_s4 <= group_s3;
      inst_cfg_s4 <= inst_cfg_s3;
      port_group_s4 <= port_group_s3;
      residence_s4 <= residence_s3;
      terms_s4 <= terms_s3;
    end
  end

  // Update
  gg_ats_step u_step (
      .frame_shaped    (op_s4.shaped),
      .frame_grouped   (op_s4.grouped),
      .inst_write      (op_s4.inst_write),
      .inst_reset      (op_s4.inst_reset),
      .group_write     (op_s4.group_write),
      .group_reset     (op_s4.group_reset),
      .sweep_inst      (op_s4.sweep_inst),
      .sweep_group     (op_s4.sweep_group),
      .hit_inst_new    (hit_inst_new_s4),
      .hit_inst_old    (hit_inst_old_s4),
      .hit_group_new   (hit_group_new_s4),
      .hit_group_old   (hit_group_old_s4),
      .bucket_ram      (inst_state_ram_s4.bucket),
      .burst_ram       (inst_state_ram_s4.burst),
      .group_time_ram  (group_time_ram_s4),
      .bucket_new      (inst_state_s5.bucket),
      .burst_new       (inst_state_s5.burst),
      .group_time_new  (group_time_s5),
      .bucket_old      (inst_state_s6.bucket),
      .burst_old       (inst_state_s6.burst),
      .group_time_old  (group_time_s6),
      .arrival         (terms_s4.arrival),
      .neg_arrival     (terms_s4.neg_arrival),
      .lc              (terms_s4.lc),
      .lc_minus_arrival(terms_s4.lc_minus_arrival),
      .lc_past_deadline(terms_s4.lc_past_deadline),
      .not_deadline    (terms_s4.not_deadline),
      .arrival_plus_lc (terms_s4.arrival_plus_lc),
      .horizon         (terms_s4.horizon),
      .neg_horizon     (terms_s4.neg_horizon),
      .bucket          (inst_state_s4.bucket),
      .burst           (inst_state_s4.burst),
      .group_time      (group_time_s4),
      .elig            (elig_s4),
      .discard         (discard_s4),
      .bucket_next     (inst_state_next_s4.bucket),
      .burst_next      (inst_state_next_s4.burst),
      .group_next      (group_time_next_s4)
  );

  // Outgoing item
  always_comb begin
    eof_next_s4 = item_s4.eof;
    fwd_next_s4 = item_s4.fwd;
    if (op_s4.frame) begin
      fwd_next_s4.elig = elig_s4;
      if (discard_s4) begin
        eof_next_s4.drop = DROP_RESIDENCE;
      end
    end
  end

  // Read-back
  always_comb begin
    rsp_next_s4 = '0;
    rsp_next_s4.valid = op_s4.read;
    if (op_s4.inst_read) begin
      rsp_next_s4.data[INST_TPB_LSB+:TPB_W] = inst_cfg_s4.tpb;
      rsp_next_s4.data[INST_CBS_LSB+:CBS_W] = inst_cfg_s4.cbs;
      rsp_next_s4.data[INST_GROUP_LSB+:GROUP_AW] = inst_cfg_s4.group;
      rsp_next_s4.data[READ_BURST_LSB+:TIME_W] = inst_state_s4.burst;
      rsp_next_s4.data[READ_STATE_LSB+:TIME_W] = inst_state_s4.bucket;
    end
    if (op_s4.group_read) begin
      rsp_next_s4.data[GROUP_RESIDENCE_LSB+:TIME_W] = residence_s4;
      rsp_next_s4.data[READ_STATE_LSB+:TIME_W] = group_time_s4;
    end
    if (op_s4.port_group_read) begin
      rsp_next_s4.data[PORT_GROUP_LSB+:GROUP_AW] = port_group_s4.group;
      rsp_next_s4.data[PORT_GROUP_EN_BIT] = port_group_s4.enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s5 <= ITEM_NOP;
      inst_touch_s5 <= 1'b0;
      group_touch_s5 <= 1'b0;
      rsp_s5 <= '0;
    end else begin
      kind_s5 <= kind_s4;
      inst_touch_s5 <= op_s4.inst_touch;
      group_touch_s5 <= op_s4.group_touch;
      rsp_s5 <= rsp_next_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_s4 != ITEM_NOP) begin
      item_s5.now <= item_s4.now;
      item_s5.eof <= eof_next_s4;
      item_s5.fwd <= fwd_next_s4;
      item_s5.cmd <= item_s4.cmd;
      item_s5.sweep_index <= item_s4.sweep_index;
      inst_s5 <= inst_s4;
      group_s5 <= group_s4;
      inst_state_s5 <= inst_state_next_s4;
      group_time_s5 <= group_time_next_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_s5 != ITEM_NOP) begin
      inst_state_s6 <= inst_state_s5;
      group_time_s6 <= group_time_s5;
    end
  end

  // Write-back
  always_comb begin
    if (init_inst_write) begin
      inst_state_wr_en   = 1'b1;
      inst_state_wr_addr = inst_addr_t'(init_count);
      inst_state_wr_data = '{burst: '0, bucket: RESET_TIME};
    end else begin
      inst_state_wr_en   = inst_touch_s5;
      inst_state_wr_addr = inst_s5;
      inst_state_wr_data = inst_state_s5;
    end
    if (init_group_write) begin
      group_time_wr_en   = 1'b1;
      group_time_wr_addr = group_addr_t'(init_count);
      group_time_wr_data = RESET_TIME;
    end else begin
      group_time_wr_en   = group_touch_s5;
      group_time_wr_addr = group_s5;
      group_time_wr_data = group_time_s5;
    end
  end

  assign ats_qm_item = '{
          kind: kind_s5,
          now: item_s5.now,
          eof: item_s5.eof,
          fwd: item_s5.fwd,
          cmd: item_s5.cmd,
          sweep_index: item_s5.sweep_index
      };
  assign ats_csr_rsp = rsp_s5;

endmodule
