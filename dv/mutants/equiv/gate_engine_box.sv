// Shared engines of the stream gates and the list macro as black boxes

(* blackbox *)
module gg_psfp_gate_place
  import gg_pkg::*;
  import gg_psfp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          job_valid,
    input  psfp_sg_place_t                job,
    output logic                          job_full,
    output logic                          done_valid,
    output logic           [ SGATE_W-1:0] done_gate,
    output logic           [SG_GEN_W-1:0] done_generation,
    output logic           [ SG_NS_W-1:0] done_boundary
);
endmodule

(* blackbox *)
module gg_psfp_gate_fetch
  import gg_pkg::*;
  import gg_psfp_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic              [    NUM_SGATES-1:0]              service_request,
    input  logic              [    NUM_SGATES-1:0]              prime_request,
    input  logic              [    NUM_SGATES-1:0]              gate_bank,
    input  logic              [    NUM_SGATES-1:0]              gate_fresh,
    input  logic              [    NUM_SGATES-1:0][SG_NS_W-1:0] gate_start,
    input  logic              [    NUM_SGATES-1:0]              service_flush,
    input  logic              [    NUM_SGATES-1:0]              prime_flush,
    input  logic                                                sched_wr_en,
    input  logic              [       SGATE_W-1:0]              sched_wr_gate,
    input  logic                                                sched_wr_bank,
    input  psfp_sg_sched_t                                      sched_wr_data,
    input  logic                                                list_port_busy,
    output logic                                                list_rd_en,
    output logic              [SG_LIST_ADDR_W-1:0]              list_rd_addr,
    input  psfp_sgate_entry_t                                   list_rd_data,
    output logic                                                service_done,
    output logic              [       SGATE_W-1:0]              service_gate,
    output logic              [       SG_NS_W-1:0]              service_end,
    output psfp_sg_state_t                                      service_next_state,
    output logic                                                prime_done,
    output logic              [       SGATE_W-1:0]              prime_gate,
    output psfp_sg_state_t                                      prime_state
);
endmodule

(* blackbox *)
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
endmodule
