module gg_tx
  import gg_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter bit HOST = 1'b0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               init_done,
    input  gg_time_t           tb_now,
    input  logic [EPOCH_W-1:0] tb_epoch,
    input  gg_ptp_time_t       tb_ptp_now,
    input  logic               csr_dcmd_valid,
    input  gg_cmd_t            csr_dcmd,
    output gg_rsp_t            tx_csr_rsp,

    input logic     qm_tx_copy_valid,
    input gg_copy_t qm_tx_copy,
    input logic      txsel_tx_start_valid,
    input gg_etime_t txsel_tx_start_time,
    output logic      tx_txsel_ready,
    output logic      tx_txsel_busy,
    output gg_etime_t tx_txsel_busy_end,
    output logic        tx_qm_release_valid,
    output gg_release_t tx_qm_release,

    output logic       tx_bm_rd_req,
    output gg_rd_req_t tx_bm_rd,
    input  logic       bm_tx_rd_gnt,
    input  logic       bm_tx_rd_valid,
    input  gg_word_t   bm_tx_rd_data,
    input  logic       bm_tx_link_valid,
    input  gg_cell_t   bm_tx_link,

    output logic              m_tvalid,
    input  logic              m_tready,
    output logic [BEAT_W-1:0] m_tdata,
    output logic [KEEP_W-1:0] m_tkeep,
    output logic              m_tlast,
    output logic              m_tuser,
    output logic [PORT_W-1:0] m_tid,

    output logic    tx_csr_evt_valid,
    output gg_len_t tx_csr_evt_len,
    output logic       tx_tb_ts_valid,
    output gg_ts_evt_t tx_tb_ts
);
endmodule
