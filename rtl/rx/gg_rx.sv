module gg_rx
  import gg_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter bit HOST = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input gg_cfg_t csr_rx_cfg,
    input gg_time_t tb_now,
    input gg_ptp_time_t tb_ptp_now,

    input  logic              s_tvalid,
    output logic              s_tready,
    input  logic [BEAT_W-1:0] s_tdata,
    input  logic [KEEP_W-1:0] s_tkeep,
    input  logic              s_tlast,
    input  logic              s_tuser,
    input  logic [  PORT_W:0] s_tdest,

    output logic       rx_bm_alloc_req,
    input  logic       bm_rx_alloc_gnt,
    input  logic       bm_rx_alloc_ok,
    input  gg_cell_t   bm_rx_alloc_cell,
    output logic       rx_bm_wr_req,
    output gg_wr_req_t rx_bm_wr,
    input  logic       bm_rx_wr_gnt,
    output gg_word_t   rx_bm_wr_data,

    output logic    rx_psfp_last,
    output logic    rx_psfp_eof_valid,
    input  logic    psfp_rx_eof_ready,
    output gg_eof_t rx_psfp_eof,

    output logic       rx_tb_ts_valid,
    output gg_ts_evt_t rx_tb_ts
);
endmodule
