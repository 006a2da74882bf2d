module gg_lkp
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST = 512
) (
    input  logic     clk,
    input  logic     rst_n,
    output logic     lkp_init_done,
    input  gg_cfg_t  csr_lkp_cfg,
    input  gg_item_t psfp_lkp_item,
    output gg_item_t lkp_psfp_item,
    output logic     lkp_csr_learn_fail,
    output gg_rsp_t  lkp_csr_rsp
);
endmodule
