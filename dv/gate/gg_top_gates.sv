// Gate-level stand-in for gg_top around the synthesized netlist
module gg_top
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST = 512,
    parameter int NUM_CELLS = 4096,
    parameter bit EN_SGATE = 1'b1,
    parameter bit EN_CBS = 1'b1,
    parameter bit EN_TAS = 1'b1,
    parameter bit EN_FRER = 1'b1,
    parameter bit EN_PREEMPT = 1'b1,
    parameter bit EN_CUT = 1'b1,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = gg_pmac_default(NUM_PORTS)
) (
    input logic clk,
    input logic rst_n,

    // Receive MAC client interfaces
    input  logic [NUM_PORTS-1:0]             rx_tvalid,
    output logic [NUM_PORTS-1:0]             rx_tready,
    input  logic [NUM_PORTS-1:0][BEAT_W-1:0] rx_tdata,
    input  logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep,
    input  logic [NUM_PORTS-1:0]             rx_tlast,
    input  logic [NUM_PORTS-1:0]             rx_tuser,
    input  logic [     PORT_W:0]             host_rx_tdest,

    // Transmit MAC client interfaces
    output logic [NUM_PORTS-1:0]             tx_tvalid,
    input  logic [NUM_PORTS-1:0]             tx_tready,
    output logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_tdata,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep,
    output logic [NUM_PORTS-1:0]             tx_tlast,
    output logic [NUM_PORTS-1:0]             tx_tuser,
    output logic [   PORT_W-1:0]             host_tx_tid,

    // pMAC receive and transmit interfaces
    input  logic [NUM_PORTS-1:0]             pmac_rx_tvalid,
    output logic [NUM_PORTS-1:0]             pmac_rx_tready,
    input  logic [NUM_PORTS-1:0][BEAT_W-1:0] pmac_rx_tdata,
    input  logic [NUM_PORTS-1:0][KEEP_W-1:0] pmac_rx_tkeep,
    input  logic [NUM_PORTS-1:0]             pmac_rx_tlast,
    input  logic [NUM_PORTS-1:0]             pmac_rx_tuser,
    output logic [NUM_PORTS-1:0]             pmac_tx_tvalid,
    input  logic [NUM_PORTS-1:0]             pmac_tx_tready,
    output logic [NUM_PORTS-1:0][BEAT_W-1:0] pmac_tx_tdata,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] pmac_tx_tkeep,
    output logic [NUM_PORTS-1:0]             pmac_tx_tlast,
    output logic [NUM_PORTS-1:0]             pmac_tx_tuser,

    // MAC merge control
    output logic [NUM_PORTS-1:0]             mm_hold_req,
    input  logic [NUM_PORTS-1:0]             mm_preempt_active,

    // Register slave
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [CSR_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [CSR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    output logic irq
);

  // The netlist keeps these two nets by name for the shaper monitor of the
  // testbench, which is bound into gg_top. Bits that synthesis folded to a
  // constant are missing from the netlist and read as zero here.
  logic rst_n_sync;
  gg_item_t ats_qm_item;
  logic [$bits(gg_item_t)-1:0] item_bits;

  gg_top_netlist u_netlist (.*);

  assign rst_n_sync = u_netlist.rst_n_sync;

  always_comb begin
    item_bits = '0;
    `include "gg_top_kept_item.svh"
  end
  assign ats_qm_item = gg_item_t'(item_bits);

endmodule
