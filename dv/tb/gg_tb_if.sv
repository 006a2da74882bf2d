// Testbench interfaces of the switch ports and the register slave

interface gg_axis_if (
    input logic clk
);
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;
  logic tuser;
  logic [4:0] tdest;
  logic [3:0] tid;
endinterface

interface gg_axil_if (
    input logic clk
);
  logic awvalid;
  logic awready;
  logic [15:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [15:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
endinterface
