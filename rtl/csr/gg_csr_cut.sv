// Cut-through enables and the per-port priority masks. We keep a copy of the
// few table fields the mask rule reads, taken from the direct commands as they
// go by, and derive every port's mask from them in two pipeline stages. The
// class flags, the class map and the rate compares move through the stages
// together, so the masks in any cycle belong to one configuration.
module gg_csr_cut
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter bit EN_CBS    = 1'b1,
    parameter bit EN_TAS    = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic                  ctrl_wr,
    input gg_pmask_t             ctrl_data,
    input logic                  csr_dcmd_valid,
    input gg_cmd_t               csr_dcmd,
    input logic      [LEN_W-1:0] max_frame_len,

    output gg_pmask_t   cut_ctrl,
    output gg_cut_cfg_t csr_cut_cfg
);

  localparam logic [15:0] RATE_RESET = 16'd10000;
  localparam int RATE_W = 16;
  localparam int CBS_ENABLE_BIT = 128;
  localparam int NETWORK_PORTS = NUM_PORTS - 1;
  localparam gg_pmask_t CTRL_MASK = gg_pmask_t'((1 << NETWORK_PORTS) - 1);

  typedef logic [NUM_CLASSES-1:0][CLASS_W-1:0] class_map_t;

  // Identity map of priority to class, the reset of TBL_PORT_OUT
  function automatic class_map_t identity_map();
    class_map_t map;
    for (int p = 0; p < NUM_CLASSES; p++) begin
      map[p] = CLASS_W'(p);
    end
    return map;
  endfunction

  // Enables
  gg_pmask_t ctrl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else if (ctrl_wr) begin
      ctrl_q <= ctrl_data & CTRL_MASK;
    end
  end

  assign cut_ctrl = ctrl_q;

  // Snooped table fields
  logic                                          port_out_wr;
  logic         [   PORT_W-1:0]                  wr_port;
  gg_port_out_t                                  port_out_entry;
  logic         [NUM_PORTS-1:0][     RATE_W-1:0] rate_q;
  class_map_t   [NUM_PORTS-1:0]                  class_map_q;
  logic         [NUM_PORTS-1:0][NUM_CLASSES-1:0] shaped_q;
  gg_len_t      [NUM_PORTS-1:0][NUM_CLASSES-1:0] max_sdu_q;
  gg_len_t                                       max_frame_len_q;
  logic                                          unused_entry;

  assign port_out_wr = csr_dcmd_valid && csr_dcmd.op == CMD_WRITE &&
      csr_dcmd.table_id == TBL_PORT_OUT;
  assign port_out_entry = gg_port_out_t'(csr_dcmd.data);
  assign wr_port = (port_out_wr ? csr_dcmd.index[PORT_W-1:0] : csr_dcmd.index[CLASS_W+:PORT_W]);
  assign unused_entry = ^{port_out_entry.reserved, port_out_entry.tx_enable, port_out_entry.pcp_remap};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        rate_q[e]      <= RATE_RESET;
        class_map_q[e] <= identity_map();
      end
      max_frame_len_q <= '0;
    end else begin
      max_frame_len_q <= max_frame_len;
      for (int e = 0; e < NUM_PORTS; e++) begin
        if (port_out_wr && wr_port == PORT_W'(e)) begin
          rate_q[e]      <= port_out_entry.rate_mbps;
          class_map_q[e] <= port_out_entry.prio_to_class;
        end
      end
    end
  end

  // A build without the shaper or the gate has neither a shaper to turn on nor
  // a maximum SDU, and its owner ignores the writes.
  if (EN_CBS) begin : g_cbs
    logic      cbs_wr;
    gg_class_t wr_class;

    assign cbs_wr   = csr_dcmd_valid && csr_dcmd.op == CMD_WRITE && csr_dcmd.table_id == TBL_CBS;
    assign wr_class = csr_dcmd.index[CLASS_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shaped_q <= '0;
      end else begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          if (cbs_wr && wr_port == PORT_W'(e)) begin
            shaped_q[e][wr_class] <= csr_dcmd.data[CBS_ENABLE_BIT];
          end
        end
      end
    end
  end else begin : g_no_cbs
    assign shaped_q = '0;
  end

  if (EN_TAS) begin : g_tas
    logic      sdu_wr;
    gg_class_t wr_class;

    assign sdu_wr = csr_dcmd_valid && csr_dcmd.op == CMD_WRITE &&
        csr_dcmd.table_id == TBL_TAS_MAXSDU;
    assign wr_class = csr_dcmd.index[CLASS_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        max_sdu_q <= '0;
      end else begin
        for (int e = 0; e < NUM_PORTS; e++) begin
          if (sdu_wr && wr_port == PORT_W'(e)) begin
            max_sdu_q[e][wr_class] <= csr_dcmd.data[LEN_W-1:0];
          end
        end
      end
    end
  end else begin : g_no_tas
    assign max_sdu_q = '0;
  end

  // Class flags and rate compares
  logic       [NUM_PORTS-1:0][NUM_CLASSES-1:0] class_ok_q;
  class_map_t [NUM_PORTS-1:0]                  class_map_s1_q;
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0] rate_ok_s1_q;
  logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0] rate_quarter_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_ok_q        <= '0;
      class_map_s1_q    <= '0;
      rate_ok_s1_q      <= '0;
      rate_quarter_s1_q <= '0;
    end else begin
      class_map_s1_q <= class_map_q;
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          class_ok_q[e][c] <= c != ATS_CLASS_LO && c != ATS_CLASS_HI && !shaped_q[e][c] &&
              (max_sdu_q[e][c] == '0 || max_sdu_q[e][c] >= max_frame_len_q);
        end
        for (int i = 0; i < NUM_PORTS; i++) begin
          rate_ok_s1_q[e][i] <= rate_q[e] <= rate_q[i];
          rate_quarter_s1_q[e][i] <= {rate_q[e], 2'b00} <= {2'b00, rate_q[i]};
        end
      end
    end
  end

  // Priority masks
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] prio_mask_q;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0] rate_ok_q;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0] rate_quarter_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_mask_q    <= '0;
      rate_ok_q      <= '0;
      rate_quarter_q <= '0;
    end else begin
      rate_ok_q      <= rate_ok_s1_q;
      rate_quarter_q <= rate_quarter_s1_q;
      for (int e = 0; e < NUM_PORTS; e++) begin
        for (int p = 0; p < NUM_CLASSES; p++) begin
          prio_mask_q[e][p] <= class_ok_q[e][class_map_s1_q[e][p]];
        end
      end
    end
  end

  always_comb begin
    csr_cut_cfg = '0;
    csr_cut_cfg.enable = ctrl_q;
    for (int e = 0; e < NUM_PORTS; e++) begin
      csr_cut_cfg.prio_mask[e] = prio_mask_q[e];
      for (int i = 0; i < NUM_PORTS; i++) begin
        csr_cut_cfg.rate_ok[e][i] = rate_ok_q[e][i];
        csr_cut_cfg.rate_quarter[e][i] = rate_quarter_q[e][i];
      end
    end
  end

endmodule
