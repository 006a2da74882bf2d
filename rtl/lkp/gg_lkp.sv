// Stream identification, forwarding, learning and VLAN membership. Every item
// goes through the same six stages, so items leave in merge order at a fixed
// latency. A frame classifies its VID in stage 1, reads the stream, FDB and VLAN
// tables in stage 2, compares and learns in stage 4 and gets its destination
// mask in stage 5, and commits change each table at a stage that keeps them in
// order with the frames around them.
module gg_lkp
  import gg_pkg::*;
  import gg_lkp_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    // Handles are kept at full width, so the instance count is not needed.
    /* verilator lint_off UNUSEDPARAM */
    parameter int NUM_INST  = 512
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic     clk,
    input  logic     rst_n,
    output logic     lkp_init_done,
    // Only the aging period is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gg_cfg_t  csr_lkp_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gg_item_t psfp_lkp_item,
    output gg_item_t lkp_psfp_item,
    output logic     lkp_csr_learn_fail,
    output gg_rsp_t  lkp_csr_rsp
);

  localparam int HOST_PORT = NUM_PORTS - 1;
  localparam gg_pmask_t PORT_LIMIT = gg_pmask_t'({NUM_PORTS{1'b1}});
  localparam port_in_t PORT_IN_RESET = '{
      learn_en: 1'b1,
      filter_en: 1'b0,
      def_prio: '0,
      pvid: 12'd1
  };

  // Initialization
  logic [VLAN_W:0] init_count_q;
  logic init_busy;

  assign init_busy = !init_count_q[VLAN_W];
  assign lkp_init_done = init_count_q[VLAN_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q <= '0;
    end else if (init_busy) begin
      init_count_q <= init_count_q + 1'b1;
    end
  end

  // Item pipeline. The kind is reset and kept apart from the data, whose
  // own kind bits are never read.
  gg_item_e kind_s1;
  gg_item_e kind_s2;
  gg_item_e kind_s3;
  gg_item_e kind_s4;
  gg_item_e kind_s5;
  gg_item_e kind_s6;
  /* verilator lint_off UNUSEDSIGNAL */
  gg_item_t item_s1;
  gg_item_t item_s2;
  gg_item_t item_s3;
  gg_item_t item_s4;
  gg_item_t item_s5;
  gg_item_t item_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s1 <= ITEM_NOP;
      kind_s2 <= ITEM_NOP;
      kind_s3 <= ITEM_NOP;
      kind_s4 <= ITEM_NOP;
      kind_s5 <= ITEM_NOP;
    end else begin
      kind_s1 <= psfp_lkp_item.kind;
      kind_s2 <= kind_s1;
      kind_s3 <= kind_s2;
      kind_s4 <= kind_s3;
      kind_s5 <= kind_s4;
    end
  end

  always_ff @(posedge clk) begin
    item_s1 <= psfp_lkp_item;
    item_s2 <= item_s1;
    item_s3 <= item_s2;
    item_s4 <= item_s3;
    item_s5 <= item_s4;
  end

  // Stage 1: port table and commits to it
  port_in_t port_cfg_q[NUM_PORTS];
  port_in_t port_cfg_s1;
  port_in_t port_read_s1;
  logic frame_s1;
  logic cmd_s1;
  logic port_write_s1;

  assign frame_s1 = kind_s1 == ITEM_FRAME;
  assign cmd_s1 = kind_s1 == ITEM_CMD;
  assign port_write_s1 = cmd_s1 && item_s1.cmd.op == CMD_WRITE &&
      item_s1.cmd.table_id == TBL_PORT_IN;

  always_comb begin
    port_cfg_s1  = PORT_IN_RESET;
    port_read_s1 = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (item_s1.eof.port == PORT_W'(p)) begin
        port_cfg_s1 = port_cfg_q[p];
      end
      if (item_s1.cmd.index == CMD_INDEX_W'(p)) begin
        port_read_s1 = port_cfg_q[p];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_cfg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_cfg_q[p] <= PORT_IN_RESET;
      end else if (port_write_s1 && item_s1.cmd.index == CMD_INDEX_W'(p)) begin
        port_cfg_q[p] <= port_in_t'(item_s1.cmd.data[$bits(port_in_t)-1:0]);
      end
    end
  end

  // Stage 1: VID and priority classification
  logic [VID_W-1:0] vid_s1;
  logic [PCP_W-1:0] prio_s1;
  stream_key_t stream_key_s1;

  always_comb begin
    if (item_s1.eof.hdr.vlan_tagged && item_s1.eof.hdr.vid != '0) begin
      vid_s1 = item_s1.eof.hdr.vid;
    end else begin
      vid_s1 = port_cfg_s1.pvid;
    end
    prio_s1 = item_s1.eof.hdr.vlan_tagged ? item_s1.eof.hdr.pcp : port_cfg_s1.def_prio;
  end

  assign stream_key_s1 = '{pcp: prio_s1, vid: vid_s1, da: item_s1.eof.hdr.da};

  // Stage 1 to 2: keys and set indices
  logic [VID_W-1:0] vid_s2;
  logic [PCP_W-1:0] prio_s2;
  stream_key_t stream_key_s2;
  logic [STREAM_SET_W-1:0] stream_set_s2;
  logic [FDB_SET_W-1:0] da_set_s2;
  logic [FDB_SET_W-1:0] sa_set_s2;
  logic learn_s2;
  logic filter_en_s2;
  logic link_local_s2;
  logic direct_s2;

  always_ff @(posedge clk) begin
    vid_s2 <= vid_s1;
    prio_s2 <= prio_s1;
    stream_key_s2 <= stream_key_s1;
    stream_set_s2 <= stream_hash(stream_key_s1);
    da_set_s2 <= fdb_hash(item_s1.eof.hdr.da, vid_s1);
    sa_set_s2 <= fdb_hash(item_s1.eof.hdr.sa, vid_s1);
    learn_s2 <= frame_s1 && !item_s1.eof.header && port_cfg_s1.learn_en &&
        item_s1.eof.drop == DROP_NONE && !item_s1.eof.hdr.sa[40];
    filter_en_s2 <= port_cfg_s1.filter_en;
    link_local_s2 <= item_s1.eof.hdr.da[MAC_W-1:4] == LINK_LOCAL_PREFIX;
    direct_s2 <= item_s1.eof.direct && item_s1.eof.port == PORT_W'(HOST_PORT);
  end

  // Port table read-back
  gg_rsp_t port_rsp_s2;
  gg_rsp_t port_rsp_s3;
  gg_rsp_t port_rsp_s4;
  gg_rsp_t port_rsp_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rsp_s2 <= '0;
      port_rsp_s3 <= '0;
      port_rsp_s4 <= '0;
      port_rsp_s5 <= '0;
    end else begin
      port_rsp_s2 <= '0;
      if (cmd_s1 && item_s1.cmd.op == CMD_READ && item_s1.cmd.table_id == TBL_PORT_IN) begin
        port_rsp_s2.valid <= 1'b1;
        port_rsp_s2.data  <= CMD_DATA_W'(port_read_s1);
      end
      port_rsp_s3 <= port_rsp_s2;
      port_rsp_s4 <= port_rsp_s3;
      port_rsp_s5 <= port_rsp_s4;
    end
  end

  // Stream identification
  logic stream_no_learn_s4;
  logic stream_hit_s5;
  gg_inst_t stream_handle_s5;
  gg_rsp_t stream_rsp_s5;

  gg_lkp_stream u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_busy   (init_busy),
      .init_index  (init_count_q[STREAM_SET_W-1:0]),
      .cmd_valid_s1(cmd_s1),
      .cmd_s1      (item_s1.cmd),
      .frame_s2    (kind_s2 == ITEM_FRAME),
      .cmd_valid_s2(kind_s2 == ITEM_CMD),
      .cmd_s2      (item_s2.cmd),
      .key_s2      (stream_key_s2),
      .set_s2      (stream_set_s2),
      .no_learn_s4 (stream_no_learn_s4),
      .hit_s5      (stream_hit_s5),
      .handle_s5   (stream_handle_s5),
      .rsp_s5      (stream_rsp_s5)
  );

  // VLAN membership
  logic in_member_s4;
  gg_pmask_t member_s5;
  gg_pmask_t untag_s5;
  gg_rsp_t vlan_rsp_s5;

  gg_lkp_vlan #(
      .NUM_PORTS(NUM_PORTS)
  ) u_vlan (
      .clk(clk),
      .rst_n(rst_n),
      .init_busy(init_busy),
      .init_index(init_count_q[VLAN_W-1:0]),
      .cmd_valid_s1(cmd_s1),
      .cmd_s1(item_s1.cmd),
      .frame_s2(kind_s2 == ITEM_FRAME),
      .read_s2     (kind_s2 == ITEM_CMD && item_s2.cmd.op == CMD_READ &&
                    item_s2.cmd.table_id == TBL_VLAN),
      .index_s2(item_s2.cmd.index),
      .in_port_s2(item_s2.eof.port),
      .vid_s2(vid_s2),
      .in_member_s4(in_member_s4),
      .member_s5(member_s5),
      .untag_s5(untag_s5),
      .rsp_s5(vlan_rsp_s5)
  );

  // Ingress filtering, known in stage 4 for the learning decision
  logic filter_en_s3;
  logic filter_en_s4;
  logic link_local_s3;
  logic link_local_s4;
  logic link_local_s5;
  logic direct_s3;
  logic direct_s4;
  logic direct_s5;
  logic filtered_s4;
  logic filtered_s5;
  logic [VID_W-1:0] vid_s3;
  logic [VID_W-1:0] vid_s4;
  logic [VID_W-1:0] vid_s5;
  logic [PCP_W-1:0] prio_s3;
  logic [PCP_W-1:0] prio_s4;
  logic [PCP_W-1:0] prio_s5;

  assign filtered_s4 = filter_en_s4 && !in_member_s4 && !link_local_s4 && !direct_s4;

  always_ff @(posedge clk) begin
    filter_en_s3 <= filter_en_s2;
    filter_en_s4 <= filter_en_s3;
    link_local_s3 <= link_local_s2;
    link_local_s4 <= link_local_s3;
    link_local_s5 <= link_local_s4;
    direct_s3 <= direct_s2;
    direct_s4 <= direct_s3;
    direct_s5 <= direct_s4;
    filtered_s5 <= filtered_s4;
    vid_s3 <= vid_s2;
    vid_s4 <= vid_s3;
    vid_s5 <= vid_s4;
    prio_s3 <= prio_s2;
    prio_s4 <= prio_s3;
    prio_s5 <= prio_s4;
  end

  // Forwarding database
  logic da_hit_s5;
  gg_pmask_t da_mask_s5;
  logic learn_fail_s5;
  gg_rsp_t fdb_rsp_s5;

  gg_lkp_fdb #(
      .NUM_PORTS(NUM_PORTS)
  ) u_fdb (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_busy    (init_busy),
      .init_index   (init_count_q[FDB_SET_W-1:0]),
      .age_period   (csr_lkp_cfg.age_period),
      .frame_s2     (kind_s2 == ITEM_FRAME),
      .slot_s2      (kind_s2 == ITEM_NOP || kind_s2 == ITEM_SWEEP),
      .cmd_valid_s2 (kind_s2 == ITEM_CMD),
      .cmd_s2       (item_s2.cmd),
      .da_s2        (item_s2.eof.hdr.da),
      .sa_s2        (item_s2.eof.hdr.sa),
      .in_port_s2   (item_s2.eof.port),
      .vid_s2       (vid_s2),
      .da_set_s2    (da_set_s2),
      .sa_set_s2    (sa_set_s2),
      .learn_s2     (learn_s2 && !direct_s2),
      .filtered_s4  (filtered_s4),
      .no_learn_s4  (stream_no_learn_s4),
      .da_hit_s5    (da_hit_s5),
      .da_mask_s5   (da_mask_s5),
      .learn_fail_s5(learn_fail_s5),
      .rsp_s5       (fdb_rsp_s5)
  );

  // Stage 5: destination mask
  gg_pmask_t in_port_mask_s5;
  gg_pmask_t dst_mask_s5;
  gg_fwd_t   fwd_s5;
  gg_drop_e  drop_s5;

  assign in_port_mask_s5 = gg_pmask_t'(1) << item_s5.eof.port;

  always_comb begin
    if (direct_s5) begin
      dst_mask_s5 = gg_pmask_t'(1) << item_s5.eof.direct_port;
    end else if (link_local_s5) begin
      dst_mask_s5 = gg_pmask_t'(1) << HOST_PORT;
    end else if (filtered_s5) begin
      dst_mask_s5 = '0;
    end else if (da_hit_s5) begin
      dst_mask_s5 = da_mask_s5 & member_s5;
    end else begin
      dst_mask_s5 = member_s5;
    end
    dst_mask_s5 = dst_mask_s5 & ~in_port_mask_s5 & PORT_LIMIT;

    drop_s5 = item_s5.eof.drop;
    if (drop_s5 == DROP_NONE) begin
      if (filtered_s5) begin
        drop_s5 = DROP_VLAN_INGRESS;
      end else if (dst_mask_s5 == '0) begin
        drop_s5 = DROP_NO_DEST;
      end
    end

    fwd_s5 = item_s5.fwd;
    fwd_s5.stream_hit = stream_hit_s5;
    fwd_s5.stream = stream_handle_s5;
    fwd_s5.dst_mask = dst_mask_s5;
    fwd_s5.untag_mask = untag_s5 & PORT_LIMIT;
    fwd_s5.vid = vid_s5;
    fwd_s5.rx_prio = prio_s5;
    fwd_s5.prio = prio_s5;
  end

  // Stage 6: output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s6 <= ITEM_NOP;
    end else begin
      kind_s6 <= kind_s5;
    end
  end

  always_ff @(posedge clk) begin
    item_s6 <= item_s5;
    if (kind_s5 == ITEM_FRAME) begin
      item_s6.eof.drop <= drop_s5;
      item_s6.fwd <= fwd_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_csr_rsp <= '0;
    end else begin
      lkp_csr_rsp.valid <= port_rsp_s5.valid | stream_rsp_s5.valid | vlan_rsp_s5.valid |
          fdb_rsp_s5.valid;
      lkp_csr_rsp.data <= port_rsp_s5.data | stream_rsp_s5.data | vlan_rsp_s5.data |
          fdb_rsp_s5.data;
    end
  end

  always_comb begin
    lkp_psfp_item = item_s6;
    lkp_psfp_item.kind = kind_s6;
  end
  assign lkp_csr_learn_fail = learn_fail_s5;

endmodule
