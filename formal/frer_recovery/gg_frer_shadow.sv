// Shadow of one recovery function and one sequence number, with the recovery properties
module gg_frer_shadow
  import gg_pkg::*;
  import gg_psfp_pkg::*;
#(
    parameter  int NUM_INST = 8,
    localparam int FUNC_AW  = $clog2(NUM_INST / 2)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               live,
    input logic [FUNC_AW-1:0] func,
    input logic [  SEQ_W-1:0] seq,

    // The properties read a few fields of each item
    /* verilator lint_off UNUSEDSIGNAL */
    input psfp_stage_t  stage_out,
    input gg_frer_evt_t evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         evt_valid,

    // Stages of a frame inside the unit
    input logic     frame_s3,
    input gg_drop_e drop_in_s3,
    input logic     touch_s3,
    input logic     frame_s4,
    input gg_drop_e drop_in_s4,
    input logic     recov_en_s4,
    input logic     state_wr_en,
    input logic     gen_wr_en,
    input logic     evt_valid_next_s4
);

  gg_item_t out;
  logic commit;
  logic own_event;
  logic reset;
  logic pass;
  logic [SEQ_W-1:0] out_seq;

  // Configuration of the function, and what passed since its last reset
  logic vector_q;
  logic [5:0] history_len_q;
  logic valid_q;
  logic [SEQ_W-1:0] newest_q;
  logic held_q;
  logic passed_once_q;
  logic own_frame_q;

  logic valid_now;
  logic held_now;
  logic [SEQ_W-1:0] ahead;
  logic [SEQ_W-1:0] newest_next;
  logic held_next;
  logic [SEQ_W-1:0] held_age;

  assign out = stage_out.item;
  assign out_seq = out.eof.hdr.rtag_seq;
  assign commit = live && out.kind == ITEM_CMD && out.cmd.op == CMD_WRITE &&
      out.cmd.table_id == TBL_FRER_RECOV && out.cmd.index == CMD_INDEX_W'(func);
  assign own_event = live && evt_valid && evt.func == FRER_FUNC_W'(func);
  assign reset = commit || (own_event && evt.reset);
  assign pass = own_event && evt.passed && !evt.tagless && out.kind == ITEM_FRAME &&
      out.eof.hdr.rtag;

  // A reset counted with a frame comes before the frame is judged
  assign valid_now = valid_q && !reset;
  assign held_now = held_q && !reset;
  assign ahead = out_seq - newest_q;

  always_comb begin
    newest_next = newest_q;
    held_next   = held_now;
    if (pass) begin
      if (!valid_now || (ahead != '0 && !ahead[SEQ_W-1])) begin
        newest_next = out_seq;
      end
      if (out_seq == seq) begin
        held_next = 1'b1;
      end
    end
    held_age = newest_next - seq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_q <= 1'b1;
      history_len_q <= '0;
      valid_q <= 1'b0;
      newest_q <= '0;
      held_q <= 1'b0;
      passed_once_q <= 1'b0;
      own_frame_q <= 1'b0;
    end else begin
      if (commit) begin
        vector_q <= !out.cmd.data[0];
        history_len_q <= out.cmd.data[13:8];
      end
      valid_q  <= valid_now || pass;
      newest_q <= newest_next;
      // A number leaves the window once HL newer numbers have passed
      held_q   <= held_next && held_age < SEQ_W'(history_len_q);
      if (pass && out_seq == seq) begin
        passed_once_q <= 1'b1;
      end
      own_frame_q <= own_event && out.kind == ITEM_FRAME;
    end
  end

  // Scenarios that the properties must see
  logic scenario_pass;
  logic scenario_duplicate;
  logic scenario_pass_after_reset;
  logic scenario_adjacent;
  logic scenario_out_of_order;
  logic scenario_dropped;

  assign scenario_pass = pass && out_seq == seq && vector_q;
  assign scenario_duplicate = own_event && evt.discarded && out_seq == seq && held_now && vector_q;
  assign scenario_pass_after_reset = pass && out_seq == seq && passed_once_q && vector_q && !held_q;
  assign scenario_adjacent = own_event && out.kind == ITEM_FRAME && own_frame_q;
  assign scenario_out_of_order = pass && evt.out_of_order && vector_q;
  assign scenario_dropped = live && frame_s4 && recov_en_s4 && drop_in_s4 != DROP_NONE;

  // Properties
  logic p_pass_once;
  logic p_drop_no_update;
  logic p_drop_no_write;

  assign p_pass_once = !(pass && vector_q && out_seq == seq && held_now);
  assign p_drop_no_update = !(live && frame_s3 && drop_in_s3 != DROP_NONE && touch_s3);
  assign p_drop_no_write = !(live && frame_s4 && drop_in_s4 != DROP_NONE &&
      (state_wr_en || gen_wr_en || evt_valid_next_s4));

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (p_pass_once);
      assert (p_drop_no_update);
      assert (p_drop_no_write);
      c_pass : cover (scenario_pass);
      c_duplicate : cover (scenario_duplicate);
      c_pass_after_reset : cover (scenario_pass_after_reset);
      c_adjacent : cover (scenario_adjacent);
      c_out_of_order : cover (scenario_out_of_order);
      c_dropped : cover (scenario_dropped);
    end
  end
`else
  a_pass_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass && vector_q && out_seq == seq |-> !held_now);
  a_drop_no_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    live && frame_s3 && drop_in_s3 != DROP_NONE |-> !touch_s3);
  a_drop_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    live && frame_s4 && drop_in_s4 != DROP_NONE |->
      !state_wr_en && !gen_wr_en && !evt_valid_next_s4);

  // Cover hits, reported at the end of the run
  int unsigned c_pass_hits = 0;
  int unsigned c_duplicate_hits = 0;
  int unsigned c_pass_after_reset_hits = 0;
  int unsigned c_adjacent_hits = 0;
  int unsigned c_out_of_order_hits = 0;
  int unsigned c_dropped_hits = 0;

  c_pass_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_pass) c_pass_hits++;
  c_duplicate_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_duplicate) c_duplicate_hits++;
  c_pass_after_reset_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_pass_after_reset)
    c_pass_after_reset_hits++;
  c_adjacent_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_adjacent) c_adjacent_hits++;
  c_out_of_order_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_out_of_order) c_out_of_order_hits++;
  c_dropped_sva :
  cover property (@(posedge clk) disable iff (!rst_n) scenario_dropped) c_dropped_hits++;

  function automatic int report_covers();
    int missed = 0;
    $display("%-24s %0d", "c_pass", c_pass_hits);
    missed += int'(c_pass_hits == 0);
    $display("%-24s %0d", "c_duplicate", c_duplicate_hits);
    missed += int'(c_duplicate_hits == 0);
    $display("%-24s %0d", "c_pass_after_reset", c_pass_after_reset_hits);
    missed += int'(c_pass_after_reset_hits == 0);
    $display("%-24s %0d", "c_adjacent", c_adjacent_hits);
    missed += int'(c_adjacent_hits == 0);
    $display("%-24s %0d", "c_out_of_order", c_out_of_order_hits);
    missed += int'(c_out_of_order_hits == 0);
    $display("%-24s %0d", "c_dropped", c_dropped_hits);
    missed += int'(c_dropped_hits == 0);
    return missed;
  endfunction
`endif

endmodule
