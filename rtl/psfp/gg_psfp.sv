module gg_psfp
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST = 512,
    parameter bit EN_SGATE = 1'b1
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         psfp_init_done,
    input  gg_time_t     tb_now,
    input  gg_ptp_time_t tb_ptp_now,

    input  logic    [NUM_PORTS-1:0] rx_psfp_last,
    input  logic    [NUM_PORTS-1:0] rx_psfp_eof_valid,
    output logic    [NUM_PORTS-1:0] psfp_rx_eof_ready,
    input  gg_eof_t [NUM_PORTS-1:0] rx_psfp_eof,

    input  logic    csr_psfp_cmd_valid,
    output logic    psfp_csr_cmd_ready,
    input  gg_cmd_t csr_psfp_cmd,

    output gg_item_t psfp_lkp_item,
    input  gg_item_t lkp_psfp_item,
    output gg_item_t psfp_ats_item,
    input  logic     qm_psfp_credit,

    output gg_rsp_t psfp_csr_rsp
);
endmodule
