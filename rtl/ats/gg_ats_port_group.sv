// Default scheduler group of every ingress port and received priority, held in flops
module gg_ats_port_group
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST = 512,
    localparam int GROUP_AW = $clog2(NUM_INST / 2),
    localparam int PORT_GROUP_AW = $clog2(NUM_PORTS * 8)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cmd,
    input  logic     [PORT_GROUP_AW-1:0] cmd_addr,
    input  gg_port_t                     port,
    input  logic     [        PCP_W-1:0] rx_prio,
    input  logic                         write,
    input  logic                         write_enable,
    input  logic     [     GROUP_AW-1:0] write_group,
    output logic                         enable,
    output logic     [     GROUP_AW-1:0] group
);

  localparam int PORT_GROUPS = NUM_PORTS * 8;

  logic [PORT_GROUP_AW-1:0] addr;
  logic enable_q[PORT_GROUPS];
  logic [GROUP_AW-1:0] group_q[PORT_GROUPS];

  // Entry of the item
  always_comb begin
    if (cmd) begin
      addr = cmd_addr;
    end else begin
      addr = PORT_GROUP_AW'({port, rx_prio});
    end
    enable = 1'b0;
    group  = '0;
    if ({1'b0, addr} < (PORT_GROUP_AW + 1)'(PORT_GROUPS)) begin
      enable = enable_q[addr];
      group  = group_q[addr];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < PORT_GROUPS; i++) begin
        enable_q[i] <= 1'b0;
        group_q[i]  <= '0;
      end
    end else if (write) begin
      enable_q[addr] <= write_enable;
      group_q[addr]  <= write_group;
    end
  end

endmodule
