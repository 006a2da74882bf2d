module gg_tb
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13
) (
    input logic clk,
    input logic rst_n,
    input gg_cfg_t csr_tb_cfg,
    input logic csr_tb_ptp_step_valid,
    input logic signed [PTP_TIME_W-1:0] csr_tb_ptp_step,

    input logic       [NUM_PORTS-1:0] rx_tb_ts_valid,
    input gg_ts_evt_t [NUM_PORTS-1:0] rx_tb_ts,
    input logic       [NUM_PORTS-1:0] tx_tb_ts_valid,
    input gg_ts_evt_t [NUM_PORTS-1:0] tx_tb_ts,

    input  logic       csr_tb_ts_pop_in,
    input  logic       csr_tb_ts_pop_out,
    output logic       tb_csr_ts_valid_in,
    output logic       tb_csr_ts_valid_out,
    output gg_port_t   tb_csr_ts_port_in,
    output gg_port_t   tb_csr_ts_port_out,
    output gg_ts_evt_t tb_csr_ts_in,
    output gg_ts_evt_t tb_csr_ts_out,
    output logic [1:0] tb_csr_ts_overflow,

    output gg_time_t           tb_now,
    output logic [EPOCH_W-1:0] tb_epoch,
    output gg_ptp_time_t       tb_ptp_now
);
endmodule
