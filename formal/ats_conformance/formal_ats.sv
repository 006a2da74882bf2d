// Per-instance conformance proof harness for gg_ats
module formal_ats
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int NUM_INST = 64
) (
    input logic          clk,
    input gg_item_e      kind,
    input gg_item_t      item_free,
    input logic    [3:0] now_step,
    input logic    [7:0] arrival_lag,
    input logic          window_start,
    input logic    [5:0] inst,
    input logic    [4:0] group
);

  localparam int INST_AW = $clog2(NUM_INST);
  localparam int GROUP_AW = $clog2(NUM_INST / 2);

  logic ats_init_done;

  // Tracked instance and its group. The solver picks them once and holds them.
  logic [INST_AW-1:0] inst_held_q;
  logic [GROUP_AW-1:0] group_held_q;
  logic held_q;

  always_ff @(posedge clk) begin
    held_q       <= ats_init_done;
    inst_held_q  <= inst;
    group_held_q <= group;
  end

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  gg_item_t item;
  gg_item_t item_out;
  gg_rsp_t rsp;
  gg_time_t now_q;
  logic configured_q;
  logic [CBS_W-1:0] own_cbs_q;

  // Items start once initialization is done, so the state at that point is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else if (ats_init_done) begin
      now_q <= now_q + TIME_W'(now_step);
    end
  end

  always_comb begin
    item = item_free;
    item.kind = ats_init_done ? kind : ITEM_NOP;
    item.now = now_q;
    item.eof.arrival = now_q - TIME_W'(arrival_lag);
    // The filter stage names no instance for a header item or a cut EOF
    // record, and gives it E = a
    if (item_free.eof.header || item_free.fwd.cut) begin
      item.fwd.ats_en = 1'b0;
      item.fwd.elig = item.eof.arrival;
    end

    // Small lengths, rates and bursts keep the products narrow for the solver
`ifdef FORMAL
    item.eof.len = LEN_W'(item_free.eof.len[5:0]);
    item.cmd.data[TPB_W-1:4] = '0;
    item.cmd.data[32+6+:CBS_W-6] = '0;
    item.cmd.data[TIME_W-1:20] = '0;
`endif
  end

  gg_ats #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (NUM_INST)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ats_init_done(ats_init_done),
      .psfp_ats_item(item),
      .ats_qm_item  (item_out),
      .ats_csr_rsp  (rsp)
  );

  gg_ats_shadow #(
      .NUM_INST(NUM_INST)
  ) u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .live        (ats_init_done),
      .inst        (inst),
      .group       (group),
      .item_in     (item),
      .item_out    (item_out),
      .rsp         (rsp),
      .window_start(window_start)
  );

  // Environment
  logic is_frame;
  logic is_cmd;
  logic own_inst;
  logic env_frame;
  logic env_inst;
  logic env_group;
  logic env_port_group;

  assign is_frame = item.kind == ITEM_FRAME;
  assign is_cmd = item.kind == ITEM_CMD && item.cmd.op == CMD_WRITE;
  assign own_inst = item.cmd.index == CMD_INDEX_W'(inst);

  // Frames name a real instance, ours only once it is configured and no
  // longer than its burst
  assign env_frame = !is_frame || (item.fwd.ats_inst < INST_W'(NUM_INST) &&
      item.eof.len < LEN_W'(256) &&
      (!item.fwd.ats_en || item.fwd.ats_inst != INST_W'(inst) ||
      (configured_q && CBS_W'(item.eof.len) <= own_cbs_q)));

  // Our instance alone uses our group, with small rates and bursts
  assign env_inst = !(is_cmd && item.cmd.table_id == TBL_ATS_INST) ||
      (own_inst ? (item.cmd.data[64+:GROUP_AW] == group && item.cmd.data[TPB_W-1:0] < 28'd1024 &&
      item.cmd.data[32+:CBS_W] < 24'd256) : item.cmd.data[64+:GROUP_AW] != group);
  assign env_group = !(is_cmd && item.cmd.table_id == TBL_ATS_GROUP) ||
      item.cmd.data[TIME_W-1:0] < 40'h10_0000;
  assign env_port_group = !(is_cmd && item.cmd.table_id == TBL_ATS_PORT_GROUP) ||
      !item.cmd.data[16] || item.cmd.data[GROUP_AW-1:0] != group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      configured_q <= 1'b0;
      own_cbs_q <= '0;
    end else if (ats_init_done && is_cmd && item.cmd.table_id == TBL_ATS_INST && own_inst) begin
      configured_q <= 1'b1;
      own_cbs_q <= item.cmd.data[32+:CBS_W];
    end
  end

`ifdef FORMAL
  always_comb begin
    if (ats_init_done) begin
      assume (group != '0);
      assume (!held_q || (inst == inst_held_q && group == group_held_q));
      assume (env_frame);
      assume (env_inst);
      assume (env_group);
      assume (env_port_group);
    end
  end
`else
  a_env: assert property (@(posedge clk) disable iff (!ats_init_done)
    group != '0 && env_frame && env_inst && env_group && env_port_group);
`endif

endmodule
