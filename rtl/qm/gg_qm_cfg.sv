// Direct tables of the queue manager and their read-back
module gg_qm_cfg
  import gg_pkg::*;
  import gg_qm_pkg::*;
#(
    parameter int NUM_PORTS = 13
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    csr_dcmd_valid,
    input  gg_cmd_t csr_dcmd,
    output gg_rsp_t qm_csr_rsp,

    output logic      [            NUM_PORTS-1:0][NUM_CLASSES*CLASS_W-1:0] cfg_prio_to_class,
    output logic      [NUM_PORTS*NUM_CLASSES-1:0][               SQ_W-1:0] cfg_sq_map,
    output qm_admit_t [            NUM_PORTS-1:0]                          cfg_admit
);

  localparam int PORT_OUT_W = 16 + 2 * NUM_CLASSES * PCP_W + 1;
  localparam int SQ_ENTRIES = NUM_PORTS * NUM_CLASSES;

  // Identity priority-to-class and PCP maps, transmit enabled, and the
  // 10,000 Mb/s rate that transmission selection assumes after reset
  localparam logic [NUM_CLASSES*CLASS_W-1:0] IDENTITY_MAP = 24'o76543210;
  localparam logic [PORT_OUT_W-1:0] PORT_OUT_RESET = {1'b1, IDENTITY_MAP, IDENTITY_MAP, 16'd10000};

  localparam qm_admit_t ADMIT_RESET = '{
      entry_shift: 4'd1,
      entry_reserve: 16'd32,
      cell_shift: 4'd1,
      cell_reserve: 16'd16
  };

  logic [NUM_PORTS-1:0][PORT_OUT_W-1:0] port_out_q;
  logic [SQ_ENTRIES-1:0][SQ_W-1:0] sq_map_q;
  qm_admit_t [NUM_PORTS-1:0] admit_q;

  logic cmd_write;
  logic cmd_read;
  logic port_index_ok;
  logic sq_index_ok;
  logic [CMD_DATA_W-1:0] read_data;
  logic rsp_valid_q;
  logic [CMD_DATA_W-1:0] rsp_data_q;

  assign cmd_write = csr_dcmd_valid && csr_dcmd.op == CMD_WRITE;
  assign cmd_read = csr_dcmd_valid && csr_dcmd.op == CMD_READ;
  assign port_index_ok = csr_dcmd.index < CMD_INDEX_W'(NUM_PORTS);
  assign sq_index_ok = csr_dcmd.index < CMD_INDEX_W'(SQ_ENTRIES);

  // Table writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_out_q <= {NUM_PORTS{PORT_OUT_RESET}};
      sq_map_q   <= '0;
      admit_q    <= {NUM_PORTS{ADMIT_RESET}};
    end else if (cmd_write) begin
      if (csr_dcmd.table_id == TBL_PORT_OUT && port_index_ok) begin
        port_out_q[csr_dcmd.index] <= csr_dcmd.data[PORT_OUT_W-1:0];
      end
      if (csr_dcmd.table_id == TBL_SQ_MAP && sq_index_ok) begin
        sq_map_q[csr_dcmd.index] <= csr_dcmd.data[SQ_W-1:0];
      end
      if (csr_dcmd.table_id == TBL_QM_ADMIT && port_index_ok) begin
        admit_q[csr_dcmd.index] <= qm_admit_t'(csr_dcmd.data[ADMIT_W-1:0]);
      end
    end
  end

  // Read-back, one cycle after the command
  always_comb begin
    read_data = '0;
    unique case (csr_dcmd.table_id)
      TBL_PORT_OUT: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (csr_dcmd.index == CMD_INDEX_W'(p)) begin
            read_data = CMD_DATA_W'(port_out_q[p]);
          end
        end
      end
      TBL_SQ_MAP: begin
        for (int i = 0; i < SQ_ENTRIES; i++) begin
          if (csr_dcmd.index == CMD_INDEX_W'(i)) begin
            read_data = CMD_DATA_W'(sq_map_q[i]);
          end
        end
      end
      TBL_QM_ADMIT: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (csr_dcmd.index == CMD_INDEX_W'(p)) begin
            read_data = CMD_DATA_W'(admit_q[p]);
          end
        end
      end
      default: read_data = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_data_q  <= '0;
    end else begin
      rsp_valid_q <= cmd_read && (csr_dcmd.table_id == TBL_PORT_OUT ||
          csr_dcmd.table_id == TBL_SQ_MAP || csr_dcmd.table_id == TBL_QM_ADMIT);
      rsp_data_q <= cmd_read ? read_data : '0;
    end
  end

  assign qm_csr_rsp.valid = rsp_valid_q;
  assign qm_csr_rsp.data  = rsp_valid_q ? rsp_data_q : '0;

  // Decoded fields
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign cfg_prio_to_class[p] = port_out_q[p][16+:NUM_CLASSES*CLASS_W];
  end

  assign cfg_sq_map = sq_map_q;
  assign cfg_admit  = admit_q;

endmodule
