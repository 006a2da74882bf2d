// Assertions for gg_lkp
module gg_lkp_chk
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13
) (
    input logic     clk,
    // Assertions are disabled in reset, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic     lkp_init_done,
    // Only the fields checked here are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_item_t psfp_lkp_item,
    input gg_item_t lkp_psfp_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     lkp_csr_learn_fail,
    input gg_rsp_t  lkp_csr_rsp
);

  localparam int LATENCY = 6;
  localparam gg_pmask_t PORT_LIMIT = gg_pmask_t'({NUM_PORTS{1'b1}});

  logic in_frame;
  logic in_read;
  logic out_frame;

  assign in_frame = psfp_lkp_item.kind == ITEM_FRAME;
  assign in_read = psfp_lkp_item.kind == ITEM_CMD && psfp_lkp_item.cmd.op == CMD_READ &&
      psfp_lkp_item.cmd.table_id inside {TBL_STREAM_HASH, TBL_STREAM_TCAM, TBL_FDB, TBL_VLAN,
                                         TBL_PORT_IN};
  assign out_frame = lkp_psfp_item.kind == ITEM_FRAME;

  // Input rules
  a_frame_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame |=> !in_frame)
  else $error("frames in adjacent cycles");

  a_idle_during_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lkp_init_done |-> psfp_lkp_item.kind inside {ITEM_NOP, ITEM_SWEEP})
  else $error("frame or commit before initialization is done");

  a_init_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_init_done |=> lkp_init_done)
  else $error("initialization done fell");

  // Fixed latency and order
  a_kind_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      psfp_lkp_item.kind != ITEM_NOP |-> ##LATENCY lkp_psfp_item.kind == $past(
      psfp_lkp_item.kind, LATENCY
  ))
  else $error("item kind changed on its way through");

  a_head_cell_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame |-> ##LATENCY out_frame && lkp_psfp_item.eof.head_cell == $past(
      psfp_lkp_item.eof.head_cell, LATENCY
  ))
  else $error("frame record changed order");

  // Read-back
  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) in_read |-> ##LATENCY lkp_csr_rsp.valid)
  else $error("read without response");

  a_response_cause :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_csr_rsp.valid |-> $past(
      in_read, LATENCY
  ))
  else $error("response without read");

  a_response_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !lkp_csr_rsp.valid |-> lkp_csr_rsp.data == '0)
  else $error("response data while not valid");

  a_learn_fail_frame :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_csr_learn_fail |-> $past(
      in_frame, LATENCY - 1
  ))
  else $error("learn failure without a frame");

  // Destination masks
  a_mask_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_frame |-> (lkp_psfp_item.fwd.dst_mask & ~PORT_LIMIT) == '0)
  else $error("destination beyond the last port");

  a_no_reflection :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_frame |-> !lkp_psfp_item.fwd.dst_mask[lkp_psfp_item.eof.port])
  else $error("frame sent back to its ingress port");

  a_forwarded_has_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_frame && lkp_psfp_item.eof.drop == DROP_NONE |-> lkp_psfp_item.fwd.dst_mask != '0)
  else $error("forwarded frame without destination");

  a_drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame && psfp_lkp_item.eof.drop != DROP_NONE |-> ##LATENCY
      lkp_psfp_item.eof.drop == $past(
      psfp_lkp_item.eof.drop, LATENCY
  ))
  else $error("earlier drop reason overwritten");

  a_no_learn_fail_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame && psfp_lkp_item.eof.drop != DROP_NONE |-> ##(LATENCY - 1) !lkp_csr_learn_fail)
  else $error("dropped frame tried to learn");

endmodule

bind gg_lkp gg_lkp_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_lkp_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lkp_init_done     (lkp_init_done),
    .psfp_lkp_item     (psfp_lkp_item),
    .lkp_psfp_item     (lkp_psfp_item),
    .lkp_csr_learn_fail(lkp_csr_learn_fail),
    .lkp_csr_rsp       (lkp_csr_rsp)
);
