// Stream filter, gate check and cut-through decision. The stream handle
// addresses the filter entry, which gives the maximum SDU, the gate, the meter
// and the ATS instance. A frame is checked for the blocked state and its size
// in the second stage, where it also picks up its gate's view, and the gate
// decides in the third. A header item only reads the entry: the second stage
// decides whether its frame is cut through and keeps that decision, with the
// forwarding fields, for the EOF record of the same receive interface.
module gg_psfp_filter
  import gg_pkg::*;
  import gg_psfp_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST = 512,
    parameter bit EN_CUT = 1'b1,
    localparam int IDX_W = $clog2(NUM_INST)
) (
    input logic clk,
    input logic rst_n,

    // Clearing after reset
    input logic             init_busy,
    input logic [IDX_W-1:0] init_index,

    input gg_item_t lkp_psfp_item,

    // Cut-through configuration, of which rate_quarter is not read here, and
    // FRER use of the stream in the second stage
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_cut_cfg_t csr_cut_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        frer_psfp_stream_en,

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
  localparam int NUM_CUT = NUM_PORTS - 1;

  // Forwarding fields kept from a header item
  typedef struct packed {
    logic stream_hit;
    gg_inst_t stream;
    gg_pmask_t dst_mask;
    gg_pmask_t untag_mask;
    logic [VID_W-1:0] vid;
    logic [PCP_W-1:0] rx_prio;
  } kept_t;

  logic s0_cmd_filter;
  logic s0_frame_hit;
  logic s0_own_port;
  logic s0_header;
  logic s0_record;
  logic s0_kept_cut;
  logic s0_apply;
  gg_pmask_t s0_cut_ports;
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

  // Cut-through decision
  logic s1_header_q;
  logic s1_record_q;
  logic s1_apply_q;
  gg_pmask_t s1_cut_ports_q;
  logic s1_plain;
  logic s1_ptp_event;
  logic s1_cut;
  kept_t s1_kept;
  kept_t s1_kept_sel;
  logic [NUM_CUT-1:0] kept_cut_q;
  kept_t [NUM_CUT-1:0] kept_q;
  gg_fwd_t s1_kept_fwd;
  gg_drop_e s1_rx_drop;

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
      (INST_W + 1)'(lkp_psfp_item.fwd.stream) < (INST_W + 1)'(NUM_INST) && !s0_apply;

  // Records of the network ports' eMAC interfaces, the only ones that make
  // header items. A cut EOF record reads no filter entry.
  assign s0_own_port = lkp_psfp_item.kind == ITEM_FRAME && !lkp_psfp_item.eof.pmac &&
      lkp_psfp_item.eof.port < PORT_W'(NUM_CUT);
  assign s0_header = lkp_psfp_item.kind == ITEM_FRAME && lkp_psfp_item.eof.header;
  assign s0_record = EN_CUT && s0_own_port && !lkp_psfp_item.eof.header;

  always_comb begin
    s0_kept_cut = 1'b0;
    for (int p = 0; p < NUM_CUT; p++) begin
      if (lkp_psfp_item.eof.port == PORT_W'(p)) begin
        s0_kept_cut = kept_cut_q[p];
      end
    end
  end

  assign s0_apply = s0_record && lkp_psfp_item.eof.announced && s0_kept_cut;

  // Egress ports that take this frame's priority cut through from its port
  always_comb begin
    s0_cut_ports = '0;
    for (int e = 0; e < NUM_CUT; e++) begin
      s0_cut_ports[e] = csr_cut_cfg.enable[e] && csr_cut_cfg.rate_ok[e][lkp_psfp_item.eof.port] &&
          csr_cut_cfg.prio_mask[e][lkp_psfp_item.fwd.rx_prio];
    end
  end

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
      s1_hit_q <= 1'b0;
      s1_read_q <= 1'b0;
      s1_header_q <= 1'b0;
      s1_record_q <= 1'b0;
      s1_apply_q <= 1'b0;
      s1_cut_ports_q <= '0;
    end else begin
      s1_item_q <= lkp_psfp_item;
      s1_hit_q <= s0_frame_hit;
      s1_read_q <= s0_cmd_filter && lkp_psfp_item.cmd.op == CMD_READ;
      s1_header_q <= s0_header;
      s1_record_q <= s0_record;
      s1_apply_q <= s0_apply;
      s1_cut_ports_q <= s0_cut_ports;
    end
  end

  // Size and blocked checks
  assign s1_filter = s1_hit_q ? ram_rd_data : '0;
  assign s1_stream = s1_hit_q ? IDX_W'(s1_item_q.fwd.stream) : IDX_W'(s1_item_q.cmd.index);
  assign s1_live = s1_hit_q && !s1_header_q && s1_item_q.eof.drop == DROP_NONE;
  assign s1_blocked = blocked_q[s1_stream];
  assign s1_oversize = s1_filter.sdu_en && s1_item_q.eof.len > s1_filter.max_sdu;
  assign s1_clear = s1_item_q.kind == ITEM_CMD && s1_item_q.cmd.op == CMD_WRITE &&
      s1_item_q.cmd.table_id == TBL_FILTER && s1_item_q.cmd.index < CMD_INDEX_W'(NUM_INST);

  // Cut-through decision of a header item. Everything that needs the length
  // or keeps state rules the frame out, and so does any destination that
  // cannot take it cut through.
  assign s1_plain = !s1_filter.sdu_en && !s1_filter.gate_en && !s1_filter.meter_en &&
      !s1_filter.ats_en && !frer_psfp_stream_en;
  assign s1_ptp_event = s1_item_q.eof.hdr.ptp && !s1_item_q.eof.hdr.ptp_msg_type[3];
  assign s1_cut = EN_CUT && s1_header_q && s1_item_q.eof.drop == DROP_NONE &&
      s1_plain && !s1_ptp_event && s1_item_q.fwd.dst_mask != '0 &&
      (s1_item_q.fwd.dst_mask & ~s1_cut_ports_q) == '0 && !s1_item_q.eof.pmac &&
      s1_item_q.eof.port < PORT_W'(NUM_CUT);

  assign s1_kept = '{
          stream_hit: s1_item_q.fwd.stream_hit,
          stream: s1_item_q.fwd.stream,
          dst_mask: s1_item_q.fwd.dst_mask,
          untag_mask: s1_item_q.fwd.untag_mask,
          vid: s1_item_q.fwd.vid,
          rx_prio: s1_item_q.fwd.rx_prio
      };

  // The EOF record of a cut frame takes the kept fields. The lookup has
  // judged it again, so only the receive drop reasons survive.
  always_comb begin
    s1_kept_sel = '0;
    for (int p = 0; p < NUM_CUT; p++) begin
      if (s1_item_q.eof.port == PORT_W'(p)) begin
        s1_kept_sel = kept_q[p];
      end
    end
  end

  always_comb begin
    s1_kept_fwd = '0;
    s1_kept_fwd.stream_hit = s1_kept_sel.stream_hit;
    s1_kept_fwd.stream = s1_kept_sel.stream;
    s1_kept_fwd.dst_mask = s1_kept_sel.dst_mask;
    s1_kept_fwd.untag_mask = s1_kept_sel.untag_mask;
    s1_kept_fwd.vid = s1_kept_sel.vid;
    s1_kept_fwd.rx_prio = s1_kept_sel.rx_prio;
    s1_kept_fwd.prio = s1_kept_sel.rx_prio;
    s1_kept_fwd.cut = 1'b1;
    s1_kept_fwd.elig = s1_item_q.eof.arrival;
  end

  always_comb begin
    unique case (s1_item_q.eof.drop)
      DROP_RX_ERROR, DROP_RX_OVERSIZE, DROP_RX_RUNT, DROP_RX_NOBUF, DROP_RX_PMAC_LIMIT:
      s1_rx_drop = s1_item_q.eof.drop;
      default: s1_rx_drop = DROP_NONE;
    endcase
  end

  always_comb begin
    s1_item_d = s1_item_q;
    if (s1_apply_q) begin
      s1_item_d.fwd = s1_kept_fwd;
      s1_item_d.eof.drop = s1_rx_drop;
    end else if (s1_header_q) begin
      s1_item_d.fwd.prio = s1_item_q.fwd.rx_prio;
      s1_item_d.fwd.ats_en = 1'b0;
      s1_item_d.fwd.ats_inst = '0;
      s1_item_d.fwd.cut = s1_cut;
      s1_item_d.fwd.elig = s1_item_q.eof.arrival;
    end else if (s1_item_q.kind == ITEM_FRAME) begin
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

  // Kept decision per receive interface. Every EOF record of the interface
  // consumes it, so a stale decision can never reach a later frame.
  if (EN_CUT) begin : g_kept
    for (genvar p = 0; p < NUM_CUT; p++) begin : g_port
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          kept_cut_q[p] <= 1'b0;
          kept_q[p] <= '0;
        end else if (s1_header_q && s1_item_q.eof.port == PORT_W'(p) && !s1_item_q.eof.pmac) begin
          kept_cut_q[p] <= s1_cut;
          kept_q[p] <= s1_kept;
        end else if (s1_record_q && s1_item_q.eof.port == PORT_W'(p)) begin
          kept_cut_q[p] <= 1'b0;
        end
      end
    end
  end else begin : g_no_kept
    logic unused_kept;

    assign unused_kept = ^{s1_record_q, s1_kept};
    assign kept_cut_q = '0;
    assign kept_q = '0;
  end

  assign item_s1 = s1_item_q;
  assign meter_rd_s1 = s1_hit_q && !s1_header_q && s1_filter.meter_en;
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
      s2_hit_q <= s1_hit_q && !s1_header_q;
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
