// RAM wrappers as black boxes, so a proof compares the logic around them. The
// default sizes are the largest, so no connection is cut to the port width.

(* blackbox *)
module gg_ram_1p #(
    parameter  int DEPTH  = 65536,
    parameter  int WIDTH  = 1024,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);
endmodule

(* blackbox *)
module gg_ram_1r1w #(
    parameter  int DEPTH  = 65536,
    parameter  int WIDTH  = 1024,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);
endmodule
