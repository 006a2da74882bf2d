// Gate control list engine as a black box, sized as a stream gate

(* blackbox *)
module gg_gcl
  import gg_pkg::*;
#(
    parameter int DEPTH = 16,
    parameter int STATE_W = 5,
    localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int LENGTH_W = $clog2(DEPTH + 1),
    localparam int INTERVAL_W = 32,
    localparam int NS_W = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  gg_ptp_time_t             ptp_now,
    input  logic                     list_wr_en,
    input  logic [      INDEX_W-1:0] list_wr_index,
    input  logic [      STATE_W-1:0] list_wr_state,
    input  logic [   INTERVAL_W-1:0] list_wr_interval,
    input  logic                     list_rd_en,
    input  logic [      INDEX_W-1:0] list_rd_index,
    output logic [      STATE_W-1:0] list_rd_state,
    output logic [   INTERVAL_W-1:0] list_rd_interval,
    input  logic                     config_change,
    input  logic                     admin_enable,
    input  logic [      STATE_W-1:0] admin_init_state,
    input  logic [         NS_W-1:0] admin_base_time,
    input  logic [   INTERVAL_W-1:0] admin_cycle_time,
    input  logic [     LENGTH_W-1:0] admin_length,
    output logic                     config_pending,
    output logic                     oper_enable,
    output logic [      INDEX_W-1:0] oper_index,
    output logic [      STATE_W-1:0] gate_state,
    output logic [         NS_W-1:0] gate_end_time,
    output logic                     gate_change
);
endmodule
