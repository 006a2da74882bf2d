module gg_ats
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST = 512
) (
    input  logic     clk,
    input  logic     rst_n,
    output logic     ats_init_done,
    input  gg_item_t psfp_ats_item,
    output gg_item_t ats_qm_item,
    output gg_rsp_t  ats_csr_rsp
);
endmodule
