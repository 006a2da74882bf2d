// VLAN member and untagged masks, read by the classified VID
module gg_lkp_vlan
  import gg_pkg::*;
  import gg_lkp_pkg::*;
#(
    parameter int NUM_PORTS = 13
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        init_busy,
    input  logic      [     VLAN_W-1:0] init_index,
    input  logic                        cmd_valid_s1,
    input  gg_cmd_t                     cmd_s1,
    input  logic                        frame_s2,
    input  logic                        read_s2,
    input  logic      [CMD_INDEX_W-1:0] index_s2,
    input  gg_port_t                    in_port_s2,
    input  logic      [      VID_W-1:0] vid_s2,
    output logic                        in_member_s4,
    output gg_pmask_t                   member_s5,
    output gg_pmask_t                   untag_s5,
    output gg_rsp_t                     rsp_s5
);

  localparam gg_pmask_t PORT_LIMIT = gg_pmask_t'({NUM_PORTS{1'b1}});

  // Commits
  logic write_s1;
  logic write_en;
  logic [VLAN_W-1:0] write_index;
  vlan_entry_t write_entry;

  assign write_s1 = cmd_valid_s1 && cmd_s1.op == CMD_WRITE &&
      cmd_s1.table_id == TBL_VLAN && cmd_s1.index < CMD_INDEX_W'(NUM_VLANS);

  always_comb begin
    write_en = init_busy;
    write_index = init_index;
    write_entry = '0;
    if (!init_busy && write_s1) begin
      write_en = 1'b1;
      write_index = cmd_s1.index[VLAN_W-1:0];
      write_entry.member = cmd_s1.data[0+:MAX_PORTS] & PORT_LIMIT;
      write_entry.untag = cmd_s1.data[MAX_PORTS+:MAX_PORTS] & PORT_LIMIT;
    end
  end

  // Table
  vlan_entry_t entry_s3;
  vlan_entry_t entry_s4;

  gg_ram_1r1w #(
      .DEPTH(NUM_VLANS),
      .WIDTH($bits(vlan_entry_t))
  ) u_ram (
      .clk    (clk),
      .rd_en  (frame_s2 || read_s2),
      .rd_addr(frame_s2 ? vid_s2 : index_s2[VLAN_W-1:0]),
      .rd_data(entry_s3),
      .wr_en  (write_en),
      .wr_addr(write_index),
      .wr_data(write_entry)
  );

  // Ingress port membership
  gg_port_t in_port_s3;
  gg_port_t in_port_s4;
  logic read_s3;
  logic read_s4;
  logic index_ok_s3;
  logic index_ok_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s3 <= 1'b0;
      read_s4 <= 1'b0;
    end else begin
      read_s3 <= read_s2;
      read_s4 <= read_s3;
    end
  end

  always_ff @(posedge clk) begin
    entry_s4 <= entry_s3;
    in_port_s3 <= in_port_s2;
    in_port_s4 <= in_port_s3;
    index_ok_s3 <= index_s2 < CMD_INDEX_W'(NUM_VLANS);
    index_ok_s4 <= index_ok_s3;
  end

  assign in_member_s4 = entry_s4.member[in_port_s4];

  always_ff @(posedge clk) begin
    member_s5 <= entry_s4.member;
    untag_s5  <= entry_s4.untag;
  end

  // Read-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_s5 <= '0;
    end else begin
      rsp_s5 <= '0;
      if (read_s4) begin
        rsp_s5.valid <= 1'b1;
        if (index_ok_s4) begin
          rsp_s5.data <= CMD_DATA_W'(entry_s4);
        end
      end
    end
  end

endmodule
