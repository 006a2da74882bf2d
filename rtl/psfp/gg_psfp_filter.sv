// Stream filter and gate check. The stream handle addresses the filter entry,
// which gives the maximum SDU, the gate, the meter and the ATS instance. A
// frame is checked for the blocked state and its size in the second stage,
// where it also picks up its gate's view, and the gate decides in the third.
module gg_psfp_filter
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

    input gg_item_t lkp_psfp_item,

    // Second stage, shared with the gate and meter tables
    output gg_item_t                    item_s1,
    output logic                        meter_rd_s1,
    output gg_inst_t                    meter_id_s1,
    output logic          [SGATE_W-1:0] view_gate,
    input  psfp_sg_view_t               view,

    // Third stage
    output psfp_stage_t stage_s2,
    output logic [CMD_DATA_W-1:0] filter_rsp_s2
);

  localparam int FILTER_W = $bits(psfp_filter_t);

  logic s0_cmd_filter;
  logic s0_frame_hit;
  logic ram_rd_en;
  logic [IDX_W-1:0] ram_rd_addr;
  logic ram_wr_en;
  logic [IDX_W-1:0] ram_wr_addr;
  psfp_filter_t ram_wr_data;
  psfp_filter_t ram_rd_data;

  gg_item_t s1_item_q;
  logic s1_hit_q;
  logic s1_read_q;
  psfp_filter_t s1_filter;
  logic [IDX_W-1:0] s1_stream;
  logic s1_live;
  logic s1_blocked;
  logic s1_oversize;
  logic s1_clear;
  gg_item_t s1_item_d;

  logic [NUM_INST-1:0] blocked_q;

  gg_item_t s2_item_q;
  logic s2_gate_en_q;
  logic s2_meter_en_q;
  gg_inst_t s2_meter_id_q;
  logic s2_hit_q;
  psfp_sg_view_t s2_view_q;
  psfp_sg_state_t s2_gate_state;
  logic s2_gate_live;
  gg_item_t s2_item;
  logic [CMD_DATA_W-1:0] rsp_q;

  // Filter RAM access
  assign s0_cmd_filter = lkp_psfp_item.kind == ITEM_CMD &&
      lkp_psfp_item.cmd.table_id == TBL_FILTER &&
      lkp_psfp_item.cmd.index < CMD_INDEX_W'(NUM_INST);
  assign s0_frame_hit = lkp_psfp_item.kind == ITEM_FRAME && lkp_psfp_item.fwd.stream_hit &&
      (INST_W + 1)'(lkp_psfp_item.fwd.stream) < (INST_W + 1)'(NUM_INST);

  assign ram_rd_en = s0_frame_hit || (s0_cmd_filter && lkp_psfp_item.cmd.op == CMD_READ);
  assign ram_rd_addr = s0_frame_hit ? IDX_W'(lkp_psfp_item.fwd.stream) :
      IDX_W'(lkp_psfp_item.cmd.index);
  assign ram_wr_en = init_busy || (s0_cmd_filter && lkp_psfp_item.cmd.op == CMD_WRITE);
  assign ram_wr_addr = init_busy ? init_index : IDX_W'(lkp_psfp_item.cmd.index);
  assign ram_wr_data = init_busy ? '0 : psfp_filter_t'(lkp_psfp_item.cmd.data[FILTER_W-1:0]);

  gg_ram_1r1w #(
      .DEPTH(NUM_INST),
      .WIDTH(FILTER_W)
  ) u_filter (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_item_q <= '0;
      s1_hit_q  <= 1'b0;
      s1_read_q <= 1'b0;
    end else begin
      s1_item_q <= lkp_psfp_item;
      s1_hit_q  <= s0_frame_hit;
      s1_read_q <= s0_cmd_filter && lkp_psfp_item.cmd.op == CMD_READ;
    end
  end

  // Size and blocked checks
  assign s1_filter = s1_hit_q ? ram_rd_data : '0;
  assign s1_stream = s1_hit_q ? IDX_W'(s1_item_q.fwd.stream) : IDX_W'(s1_item_q.cmd.index);
  assign s1_live = s1_hit_q && s1_item_q.eof.drop == DROP_NONE;
  assign s1_blocked = blocked_q[s1_stream];
  assign s1_oversize = s1_filter.sdu_en && s1_item_q.eof.len > s1_filter.max_sdu;
  assign s1_clear = s1_item_q.kind == ITEM_CMD && s1_item_q.cmd.op == CMD_WRITE &&
      s1_item_q.cmd.table_id == TBL_FILTER && s1_item_q.cmd.index < CMD_INDEX_W'(NUM_INST);

  always_comb begin
    s1_item_d = s1_item_q;
    if (s1_item_q.kind == ITEM_FRAME) begin
      s1_item_d.fwd.prio = s1_item_q.fwd.rx_prio;
      s1_item_d.fwd.ats_en = s1_filter.ats_en;
      s1_item_d.fwd.ats_inst = s1_filter.ats_en ? s1_filter.ats_inst : '0;
      if (s1_live && s1_blocked) begin
        s1_item_d.eof.drop = DROP_BLOCKED;
      end else if (s1_live && s1_oversize) begin
        s1_item_d.eof.drop = DROP_SDU;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= '0;
    end else if (s1_clear) begin
      blocked_q[s1_stream] <= 1'b0;
    end else if (s1_live && !s1_blocked && s1_oversize && s1_filter.block_en) begin
      blocked_q[s1_stream] <= 1'b1;
    end
  end

  assign item_s1 = s1_item_q;
  assign meter_rd_s1 = s1_hit_q && s1_filter.meter_en;
  assign meter_id_s1 = s1_filter.meter_id;
  assign view_gate = s1_filter.gate_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_item_q <= '0;
      s2_gate_en_q <= 1'b0;
      s2_meter_en_q <= 1'b0;
      s2_meter_id_q <= '0;
      s2_hit_q <= 1'b0;
      s2_view_q <= '0;
      rsp_q <= '0;
    end else begin
      s2_item_q <= s1_item_d;
      s2_gate_en_q <= s1_filter.gate_en;
      s2_meter_en_q <= s1_filter.meter_en;
      s2_meter_id_q <= s1_filter.meter_id;
      s2_hit_q <= s1_hit_q;
      s2_view_q <= view;
      rsp_q <= '0;
      if (s1_read_q) begin
        rsp_q[FILTER_W-1:0] <= ram_rd_data;
        rsp_q[FILTER_W] <= s1_blocked;
      end
    end
  end

  // Gate state in force at the last beat
  assign s2_gate_state = (s2_view_q.settled || !gg_time_after(
      s2_view_q.change_time, s2_item_q.eof.t_eof
  )) ? s2_view_q.state : s2_view_q.prev_state;
  assign s2_gate_live = s2_hit_q && s2_gate_en_q && s2_item_q.eof.drop == DROP_NONE;

  always_comb begin
    s2_item = s2_item_q;
    if (s2_gate_live) begin
      if (!s2_gate_state.open) begin
        s2_item.eof.drop = DROP_GATE;
      end else if (s2_gate_state.ipv_en) begin
        s2_item.fwd.prio = s2_gate_state.ipv;
      end
    end
  end

  assign stage_s2 = '{
          item: s2_item,
          metered: s2_hit_q && s2_meter_en_q && s2_item.eof.drop == DROP_NONE,
          meter_id: s2_meter_id_q
      };
  assign filter_rsp_s2 = rsp_q;

endmodule
