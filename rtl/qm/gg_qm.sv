module gg_qm
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_CELLS = 4096
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               qm_init_done,
    input  gg_time_t           tb_now,
    input  logic [EPOCH_W-1:0] tb_epoch,
    input  logic               csr_dcmd_valid,
    input  gg_cmd_t            csr_dcmd,
    output gg_rsp_t            qm_csr_rsp,

    input  gg_item_t ats_qm_item,
    output logic     qm_psfp_credit,

    output logic              qm_bm_disc_valid,
    input  logic              bm_qm_disc_ready,
    output gg_disc_t          qm_bm_disc,
    input  logic     [CELL_W:0] bm_qm_free_cells,

    output gg_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] qm_txsel_head,
    input  logic     [NUM_PORTS-1:0]                  txsel_qm_deq_valid,
    input  gg_deq_t  [NUM_PORTS-1:0]                  txsel_qm_deq,

    output logic        [NUM_PORTS-1:0] qm_tx_copy_valid,
    output gg_copy_t    [NUM_PORTS-1:0] qm_tx_copy,
    input  logic        [NUM_PORTS-1:0] tx_qm_release_valid,
    input  gg_release_t [NUM_PORTS-1:0] tx_qm_release,

    output logic                 qm_csr_in_evt_valid,
    output gg_in_evt_t           qm_csr_in_evt,
    output logic [NUM_PORTS-1:0] qm_csr_drop_valid,
    output gg_len_t              qm_csr_drop_len
);
endmodule
