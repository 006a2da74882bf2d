module gg_bm
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_CELLS = 4096
) (
    input  logic    clk,
    input  logic    rst_n,
    output logic    bm_init_done,
    input  logic    csr_dcmd_valid,
    input  gg_cmd_t csr_dcmd,
    output gg_rsp_t bm_csr_rsp,

    input  logic       [NUM_PORTS-1:0] rx_bm_alloc_req,
    output logic       [NUM_PORTS-1:0] bm_rx_alloc_gnt,
    output logic       [NUM_PORTS-1:0] bm_rx_alloc_ok,
    output gg_cell_t   [NUM_PORTS-1:0] bm_rx_alloc_cell,
    input  logic       [NUM_PORTS-1:0] rx_bm_wr_req,
    input  gg_wr_req_t [NUM_PORTS-1:0] rx_bm_wr,
    output logic       [NUM_PORTS-1:0] bm_rx_wr_gnt,
    input  gg_word_t   [NUM_PORTS-1:0] rx_bm_wr_data,

    input  logic       [NUM_PORTS-1:0] tx_bm_rd_req,
    input  gg_rd_req_t [NUM_PORTS-1:0] tx_bm_rd,
    output logic       [NUM_PORTS-1:0] bm_tx_rd_gnt,
    output logic       [NUM_PORTS-1:0] bm_tx_rd_valid,
    output gg_word_t   [NUM_PORTS-1:0] bm_tx_rd_data,
    output logic       [NUM_PORTS-1:0] bm_tx_link_valid,
    output gg_cell_t   [NUM_PORTS-1:0] bm_tx_link,

    input  logic              qm_bm_disc_valid,
    output logic              bm_qm_disc_ready,
    input  gg_disc_t          qm_bm_disc,
    output logic     [CELL_W:0] bm_qm_free_cells
);
endmodule
