module gg_txsel
  import gg_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter bit EN_CBS = 1'b1,
    parameter bit EN_TAS = 1'b1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  gg_time_t           tb_now,
    input  logic [EPOCH_W-1:0] tb_epoch,
    input  gg_ptp_time_t       tb_ptp_now,
    input  logic               csr_dcmd_valid,
    input  gg_cmd_t            csr_dcmd,
    output gg_rsp_t            txsel_csr_rsp,

    input  gg_head_t [NUM_CLASSES-1:0] qm_txsel_head,
    output logic                       txsel_qm_deq_valid,
    output gg_deq_t                    txsel_qm_deq,

    input  logic      tx_txsel_ready,
    input  logic      tx_txsel_busy,
    input  gg_etime_t tx_txsel_busy_end,
    output logic      txsel_tx_start_valid,
    output gg_etime_t txsel_tx_start_time
);
endmodule
