// AXI4-Lite slave front end with one read and one write in flight
module gg_csr_axil
  import gg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [CSR_DATA_W-1:0] s_axil_wdata,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [CSR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    output logic [CSR_ADDR_W-1:0] wr_addr,
    input  logic                  wr_hold,
    input  logic                  wr_error,
    output logic                  wr_en,
    output logic [CSR_DATA_W-1:0] wr_data,

    output logic                  rd_en,
    output logic [CSR_ADDR_W-1:0] rd_addr,
    input  logic [CSR_DATA_W-1:0] rd_data,
    input  logic                  rd_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                  bvalid_q;
  logic [           1:0] bresp_q;
  logic                  rd_busy_q;
  logic                  rd_en_q;
  logic                  rd_data_en_q;
  logic [CSR_ADDR_W-1:0] rd_addr_q;
  logic                  rvalid_q;
  logic [CSR_DATA_W-1:0] rdata_q;
  logic [           1:0] rresp_q;
  logic                  ar_fire;

  // Write channel
  assign wr_addr = s_axil_awaddr;
  assign wr_data = s_axil_wdata;
  assign wr_en = init_done && s_axil_awvalid && s_axil_wvalid && !bvalid_q && !wr_hold;
  assign s_axil_awready = wr_en;
  assign s_axil_wready = wr_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RESP_OKAY;
    end else if (wr_en) begin
      bvalid_q <= 1'b1;
      bresp_q  <= wr_error ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axil_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;

  // Read channel, performed one cycle after the handshake
  assign s_axil_arready = init_done && !rd_busy_q;
  assign ar_fire = s_axil_arvalid && s_axil_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q    <= 1'b0;
      rd_en_q      <= 1'b0;
      rd_data_en_q <= 1'b0;
      rd_addr_q    <= '0;
      rvalid_q     <= 1'b0;
      rdata_q      <= '0;
      rresp_q      <= RESP_OKAY;
    end else begin
      rd_en_q      <= ar_fire;
      rd_data_en_q <= rd_en_q;
      if (ar_fire) begin
        rd_busy_q <= 1'b1;
        rd_addr_q <= s_axil_araddr;
      end else if (rvalid_q && s_axil_rready) begin
        rd_busy_q <= 1'b0;
      end
      if (rd_data_en_q) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rd_data;
        rresp_q  <= rd_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign rd_en = rd_en_q;
  assign rd_addr = rd_addr_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = rresp_q;

endmodule
