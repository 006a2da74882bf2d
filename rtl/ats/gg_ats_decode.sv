// What an item entering the shaper does: frame, sweep, or a table command in range
module gg_ats_decode
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST  = 512
) (
    input  logic                         init_done,
    input  gg_item_e                     kind,
    input  gg_drop_e                     drop,
    input  logic                         bypass,
    input  logic                         ats_en,
    input  logic       [CMD_INDEX_W-1:0] sweep_index,
    input  gg_cmd_op_e                   cmd_op,
    input  gg_table_e                    table_id,
    input  logic       [CMD_INDEX_W-1:0] index,
    input  logic                         inst_reset_flag,
    input  logic                         group_reset_flag,
    output logic                         frame,
    output logic                         shaped,
    output logic                         sweep_inst,
    output logic                         sweep_group,
    output logic                         read,
    output logic                         inst_write,
    output logic                         inst_reset,
    output logic                         inst_read,
    output logic                         group_write,
    output logic                         group_reset,
    output logic                         group_read,
    output logic                         port_group_write,
    output logic                         port_group_read
);

  localparam int NUM_GROUPS = NUM_INST / 2;
  localparam int PORT_GROUPS = NUM_PORTS * 8;

  logic cmd_live;
  logic write;

  // Frames count only when not dropped upstream. Header items and cut EOF
  // records pass like dropped frames, with no look at any table.
  assign cmd_live = init_done && kind == ITEM_CMD;
  assign write = cmd_op == CMD_WRITE;
  assign frame = init_done && kind == ITEM_FRAME && drop == DROP_NONE && !bypass;
  assign shaped = frame && ats_en;
  assign sweep_inst = init_done && kind == ITEM_SWEEP && sweep_index < CMD_INDEX_W'(NUM_INST);
  assign sweep_group = init_done && kind == ITEM_SWEEP && sweep_index < CMD_INDEX_W'(NUM_GROUPS);

  // Table commands
  always_comb begin
    read = 1'b0;
    inst_write = 1'b0;
    inst_reset = 1'b0;
    inst_read = 1'b0;
    group_write = 1'b0;
    group_reset = 1'b0;
    group_read = 1'b0;
    port_group_write = 1'b0;
    port_group_read = 1'b0;
    if (cmd_live) begin
      unique case (table_id)
        TBL_ATS_INST: begin
          read = !write;
          if (index < CMD_INDEX_W'(NUM_INST)) begin
            inst_write = write;
            inst_reset = write && inst_reset_flag;
            inst_read  = !write;
          end
        end
        TBL_ATS_GROUP: begin
          read = !write;
          if (index < CMD_INDEX_W'(NUM_GROUPS)) begin
            group_write = write;
            group_reset = write && group_reset_flag;
            group_read  = !write;
          end
        end
        TBL_ATS_PORT_GROUP: begin
          read = !write;
          if (index < CMD_INDEX_W'(PORT_GROUPS)) begin
            port_group_write = write;
            port_group_read  = !write;
          end
        end
        default: ;
      endcase
    end
  end

endmodule
