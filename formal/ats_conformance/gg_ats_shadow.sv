// Shadow state of one shaper instance and its group, with the conformance properties
module gg_ats_shadow
  import gg_pkg::*;
#(
    parameter int NUM_INST = 64,
    parameter int LATENCY = 5,
    localparam int INST_AW = $clog2(NUM_INST),
    localparam int GROUP_AW = $clog2(NUM_INST / 2)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                live,
    input logic [ INST_AW-1:0] inst,
    input logic [GROUP_AW-1:0] group,
    input gg_item_t            item_in,
    input gg_item_t            item_out,
    input gg_rsp_t             rsp,
    input logic                window_start
);

  localparam gg_time_t HORIZON = gg_time_t'(1) << SWEEP_HORIZON_LOG2;
  localparam int SUM_W = TIME_W + 8;

  function automatic gg_time_t latest(gg_time_t x, gg_time_t y);
    return gg_time_after(x, y) ? x : y;
  endfunction

  // Instance and group state
  logic [TPB_W-1:0] tpb_q;
  logic [CBS_W-1:0] cbs_q;
  gg_time_t burst_q;
  gg_time_t bucket_q;
  gg_time_t group_time_q;
  gg_time_t residence_q;

  // Item decode
  logic is_frame;
  logic is_cmd;
  logic is_write;
  logic own_frame;
  logic inst_write;
  logic group_write;
  logic inst_read;
  logic group_read;
  logic sweep_inst;
  logic sweep_group;
  gg_time_t now_horizon;

  assign is_frame = live && item_in.kind == ITEM_FRAME && item_in.eof.drop == DROP_NONE;
  assign is_cmd = live && item_in.kind == ITEM_CMD;
  assign is_write = item_in.cmd.op == CMD_WRITE;
  assign own_frame = is_frame && item_in.fwd.ats_en && item_in.fwd.ats_inst == INST_W'(inst);
  assign inst_write = is_cmd && is_write && item_in.cmd.table_id == TBL_ATS_INST &&
      item_in.cmd.index == CMD_INDEX_W'(inst);
  assign group_write = is_cmd && is_write && item_in.cmd.table_id == TBL_ATS_GROUP &&
      item_in.cmd.index == CMD_INDEX_W'(group);
  assign inst_read = is_cmd && !is_write && item_in.cmd.table_id == TBL_ATS_INST &&
      item_in.cmd.index == CMD_INDEX_W'(inst);
  assign group_read = is_cmd && !is_write && item_in.cmd.table_id == TBL_ATS_GROUP &&
      item_in.cmd.index == CMD_INDEX_W'(group);
  assign sweep_inst = live && item_in.kind == ITEM_SWEEP &&
      item_in.sweep_index == CMD_INDEX_W'(inst);
  assign sweep_group = live && item_in.kind == ITEM_SWEEP &&
      item_in.sweep_index == CMD_INDEX_W'(group);
  assign now_horizon = item_in.now - HORIZON;

  // Eligibility rule
  gg_time_t arrival;
  gg_time_t length_time;
  gg_time_t bucket_ready;
  gg_time_t elig;
  logic discard;
  gg_time_t excess;
  gg_time_t bucket_next;

  assign arrival = item_in.eof.arrival;
  assign length_time = TIME_W'(item_in.eof.len) * TIME_W'(tpb_q);
  assign bucket_ready = bucket_q + length_time;
  assign elig = latest(latest(arrival, group_time_q), bucket_ready);
  assign discard = gg_time_after(elig, arrival + residence_q);
  assign excess = gg_time_after(elig, bucket_q + burst_q) ? elig - (bucket_q + burst_q) : '0;
  assign bucket_next = bucket_ready + excess;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpb_q <= '0;
      cbs_q <= '0;
      burst_q <= '0;
      bucket_q <= '0 - HORIZON;
      group_time_q <= '0 - HORIZON;
      residence_q <= '0;
    end else begin
      if (own_frame && !discard) begin
        bucket_q <= bucket_next;
        group_time_q <= elig;
      end
      if (inst_write) begin
        tpb_q <= item_in.cmd.data[TPB_W-1:0];
        cbs_q <= item_in.cmd.data[32+:CBS_W];
        burst_q <= TIME_W'(item_in.cmd.data[32+:CBS_W]) * TIME_W'(item_in.cmd.data[TPB_W-1:0]);
        if (item_in.cmd.data[80]) begin
          bucket_q <= now_horizon;
        end
      end
      if (group_write) begin
        residence_q <= item_in.cmd.data[TIME_W-1:0];
        if (item_in.cmd.data[64]) begin
          group_time_q <= now_horizon;
        end
      end
      if (sweep_inst && gg_time_after(now_horizon, bucket_q)) begin
        bucket_q <= now_horizon;
      end
      if (sweep_group && gg_time_after(now_horizon, group_time_q)) begin
        group_time_q <= now_horizon;
      end
    end
  end

  // Expected results, in item order
  typedef struct packed {
    logic frame;
    logic discard;
    gg_time_t elig;
    gg_time_t bucket_ready;
    gg_len_t len;
    logic [TPB_W-1:0] tpb;
    gg_time_t burst;
    logic inst_read;
    logic group_read;
    gg_time_t bucket;
    gg_time_t group_time;
    logic config_change;
    logic bucket_wait;
    logic excess_used;
  } expect_t;

  expect_t expect_in;
  expect_t [LATENCY-1:0] expect_q;
  expect_t expect_out;

  always_comb begin
    expect_in = '0;
    expect_in.frame = own_frame;
    expect_in.discard = discard;
    expect_in.elig = elig;
    expect_in.bucket_ready = bucket_ready;
    expect_in.len = item_in.eof.len;
    expect_in.tpb = tpb_q;
    expect_in.burst = burst_q;
    expect_in.inst_read = inst_read;
    expect_in.group_read = group_read;
    expect_in.bucket = bucket_q;
    expect_in.group_time = group_time_q;
    expect_in.config_change = inst_write || group_write;
    expect_in.bucket_wait = gg_time_after(bucket_ready, latest(arrival, group_time_q));
    expect_in.excess_used = excess != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= '0;
    end else begin
      expect_q <= {expect_q[LATENCY-2:0], expect_in};
    end
  end

  assign expect_out = expect_q[LATENCY-1];

  // Bytes made eligible since a chosen passed frame, in local time units
  logic window_open_q;
  gg_time_t window_elig_q;
  logic [SUM_W-1:0] window_sum_q;
  logic out_pass;
  logic [SUM_W-1:0] out_length_time;
  logic [SUM_W-1:0] window_sum;
  logic [SUM_W-1:0] window_limit;

  assign out_pass = expect_out.frame && item_out.eof.drop == DROP_NONE;
  assign out_length_time = SUM_W'(expect_out.len) * SUM_W'(expect_out.tpb);
  assign window_sum = window_open_q ? window_sum_q + out_length_time : out_length_time;
  assign window_limit = SUM_W'(expect_out.burst) +
      SUM_W'(window_open_q ? item_out.fwd.elig - window_elig_q : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q <= 1'b0;
      window_elig_q <= '0;
      window_sum_q <= '0;
    end else if (expect_out.config_change) begin
      window_open_q <= 1'b0;
    end else if (out_pass && (window_open_q || window_start)) begin
      window_open_q <= 1'b1;
      window_sum_q <= window_sum;
      if (!window_open_q) begin
        window_elig_q <= item_out.fwd.elig;
      end
    end
  end

  // Scenarios that the properties must see
  logic discarded_q;
  logic scenario_bucket_wait;
  logic scenario_excess;
  logic scenario_discard;
  logic scenario_pass_after_discard;
  logic scenario_window_two;
  logic scenario_inst_read;
  logic scenario_group_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discarded_q <= 1'b0;
    end else if (expect_out.frame && expect_out.discard) begin
      discarded_q <= 1'b1;
    end
  end

  assign scenario_bucket_wait = out_pass && expect_out.bucket_wait;
  assign scenario_excess = out_pass && expect_out.excess_used;
  assign scenario_discard = expect_out.frame && expect_out.discard;
  assign scenario_pass_after_discard = out_pass && discarded_q;
  assign scenario_window_two = out_pass && window_open_q;
  assign scenario_inst_read = expect_out.inst_read;
  assign scenario_group_read = expect_out.group_read;

  // Properties
  logic p_elig;
  logic p_discard;
  logic p_after_bucket;
  logic p_bucket_read;
  logic p_group_read;
  logic p_window;

  assign p_elig = !expect_out.frame || item_out.fwd.elig == expect_out.elig;
  assign p_discard = !expect_out.frame ||
      (item_out.eof.drop == (expect_out.discard ? DROP_RESIDENCE : DROP_NONE));
  assign p_after_bucket = !out_pass || !gg_time_after(expect_out.bucket_ready, item_out.fwd.elig);
  assign p_bucket_read = !expect_out.inst_read ||
      (rsp.valid && rsp.data[192+:TIME_W] == expect_out.bucket &&
      rsp.data[128+:TIME_W] == expect_out.burst);
  assign p_group_read = !expect_out.group_read ||
      (rsp.valid && rsp.data[192+:TIME_W] == expect_out.group_time);
  assign p_window = !out_pass || window_sum <= window_limit;

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
`ifdef READBACK
      assert (p_bucket_read);
      assert (p_group_read);
`else
      assert (p_elig);
      assert (p_discard);
      assert (p_after_bucket);
      assert (p_window);
`endif
      c_bucket_wait: cover (scenario_bucket_wait);
      c_excess: cover (scenario_excess);
      c_discard: cover (scenario_discard);
      c_pass_after_discard: cover (scenario_pass_after_discard);
      c_window_two: cover (scenario_window_two);
      c_inst_read: cover (scenario_inst_read);
      c_group_read: cover (scenario_group_read);
    end
  end
`else
  a_elig: assert property (@(posedge clk) disable iff (!rst_n)
    expect_out.frame |-> item_out.fwd.elig == expect_out.elig);
  a_discard: assert property (@(posedge clk) disable iff (!rst_n)
    expect_out.frame |-> (item_out.eof.drop == DROP_RESIDENCE) == expect_out.discard);
  a_after_bucket: assert property (@(posedge clk) disable iff (!rst_n)
    out_pass |-> !gg_time_after(expect_out.bucket_ready, item_out.fwd.elig));
  a_bucket_read: assert property (@(posedge clk) disable iff (!rst_n)
    expect_out.inst_read |-> rsp.valid && rsp.data[192+:TIME_W] == expect_out.bucket &&
    rsp.data[128+:TIME_W] == expect_out.burst);
  a_group_read: assert property (@(posedge clk) disable iff (!rst_n)
    expect_out.group_read |-> rsp.valid && rsp.data[192+:TIME_W] == expect_out.group_time);
  a_window: assert property (@(posedge clk) disable iff (!rst_n)
    out_pass |-> window_sum <= window_limit);

  // Cover hits, reported at the end of the run
  int unsigned c_bucket_wait_hits = 0;
  int unsigned c_excess_hits = 0;
  int unsigned c_discard_hits = 0;
  int unsigned c_pass_after_discard_hits = 0;
  int unsigned c_window_two_hits = 0;
  int unsigned c_inst_read_hits = 0;
  int unsigned c_group_read_hits = 0;

  c_bucket_wait_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_bucket_wait)
    c_bucket_wait_hits++;
  c_excess_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_excess)
    c_excess_hits++;
  c_discard_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_discard)
    c_discard_hits++;
  c_pass_after_discard_sva: cover property (@(posedge clk) disable iff (!rst_n)
    scenario_pass_after_discard)
    c_pass_after_discard_hits++;
  c_window_two_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_window_two)
    c_window_two_hits++;
  c_inst_read_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_inst_read)
    c_inst_read_hits++;
  c_group_read_sva: cover property (@(posedge clk) disable iff (!rst_n) scenario_group_read)
    c_group_read_hits++;

  function automatic int report_covers();
    int missed = 0;
    $display("%-24s %0d", "c_bucket_wait", c_bucket_wait_hits);
    missed += int'(c_bucket_wait_hits == 0);
    $display("%-24s %0d", "c_excess", c_excess_hits);
    missed += int'(c_excess_hits == 0);
    $display("%-24s %0d", "c_discard", c_discard_hits);
    missed += int'(c_discard_hits == 0);
    $display("%-24s %0d", "c_pass_after_discard", c_pass_after_discard_hits);
    missed += int'(c_pass_after_discard_hits == 0);
    $display("%-24s %0d", "c_window_two", c_window_two_hits);
    missed += int'(c_window_two_hits == 0);
    $display("%-24s %0d", "c_inst_read", c_inst_read_hits);
    missed += int'(c_inst_read_hits == 0);
    $display("%-24s %0d", "c_group_read", c_group_read_hits);
    missed += int'(c_group_read_hits == 0);
    return missed;
  endfunction
`endif

endmodule
