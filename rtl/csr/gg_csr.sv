module gg_csr
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST = 512
) (
    input  logic clk,
    input  logic rst_n,
    input  logic init_done,
    output logic csr_init_done,

    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [CSR_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [CSR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  irq,

    output gg_cfg_t csr_cfg,
    output logic    csr_psfp_cmd_valid,
    input  logic    psfp_csr_cmd_ready,
    output gg_cmd_t csr_psfp_cmd,
    output logic    csr_dcmd_valid,
    output gg_cmd_t csr_dcmd,
    input  gg_rsp_t unit_csr_rsp,

    output logic                         csr_tb_ptp_step_valid,
    output logic signed [PTP_TIME_W-1:0] csr_tb_ptp_step,
    output logic                         csr_tb_ts_pop_in,
    output logic                         csr_tb_ts_pop_out,
    input  logic                         tb_csr_ts_valid_in,
    input  logic                         tb_csr_ts_valid_out,
    input  gg_port_t                     tb_csr_ts_port_in,
    input  gg_port_t                     tb_csr_ts_port_out,
    input  gg_ts_evt_t                   tb_csr_ts_in,
    input  gg_ts_evt_t                   tb_csr_ts_out,
    input  logic [1:0]                   tb_csr_ts_overflow,

    input logic                                 lkp_csr_learn_fail,
    input logic                                 qm_csr_in_evt_valid,
    input gg_in_evt_t                           qm_csr_in_evt,
    input logic       [NUM_PORTS-1:0]           qm_csr_drop_valid,
    input gg_len_t                              qm_csr_drop_len,
    input logic       [NUM_PORTS-1:0]           tx_csr_evt_valid,
    input gg_len_t    [NUM_PORTS-1:0]           tx_csr_evt_len
);
endmodule
