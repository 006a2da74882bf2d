// Sequence recovery state of every function. We read the state two cycles
// after the item enters, update it in one stage and write it back from the
// next, and the two results not yet in RAM are forwarded to the update stage,
// so items of one function in adjacent cycles each see the one before. The
// lost count is formed behind the loop from the history the frame shifted.
module gg_frer_recov
  import gg_pkg::*;
  import gg_frer_pkg::*;
#(
    parameter  int NUM_FUNCS = 256,
    localparam int FUNC_AW   = $clog2(NUM_FUNCS)
) (
    input logic clk,
    input logic rst_n,

    // Clearing after reset
    input logic               init_write,
    input logic [FUNC_AW-1:0] init_index,

    // Read stage
    input logic                      item_valid_s2,
    input frer_op_t                  op_s2,
    input logic        [FUNC_AW-1:0] func_s2,
    input frer_terms_t               terms_s2,

    // Update results, one cycle behind the update stage
    output frer_op_t                       op_s4,
    output logic         [    FUNC_AW-1:0] func_s4,
    output frer_state_t                    state_s4,
    output frer_result_t                   result_s4,
    output logic         [FRER_LOST_W-1:0] lost_s4,
    output logic                           state_wr_en
);

  logic touch_s2;
  logic read_s2;
  logic hit_new_s2;
  logic hit_old_s2;

  // Update stage
  logic item_valid_s3;
  frer_op_t op_s3;
  logic [FUNC_AW-1:0] func_s3;
  frer_terms_t terms_s3;
  logic touch_s3;
  logic hit_new_s3;
  logic hit_old_s3;
  frer_state_t state_ram_s3;
  frer_state_t state_older_s3;
  logic [FRER_HIST_W-1:0] history_s3;
  frer_state_t state_next_ahead_s3;
  frer_state_t state_next_older_s3;
  frer_result_t result_ahead_s3;
  frer_result_t result_older_s3;
  frer_state_t state_next_s3;
  frer_result_t result_next_s3;

  // Write-back and lost count
  logic item_valid_s4;
  logic touch_s4;
  logic [FRER_HIST_W-1:0] history_old_s4;
  logic [FRER_HIST_W-1:0] history_mask_s4;
  logic [FRER_HIST_W-1:0] window_s4;
  logic [FRER_HIST_W-1:0] missing_s4;

  // Forwarding copy of the result written last
  frer_state_t state_s5;

  logic state_rd_en;
  logic [FUNC_AW-1:0] state_wr_addr;
  frer_state_t state_wr_data;

  // Read stage
  assign touch_s2 = op_s2.frame | op_s2.commit | op_s2.sweep;
  assign read_s2 = touch_s2 | op_s2.read;
  assign hit_new_s2 = touch_s3 && func_s3 == func_s2;
  assign hit_old_s2 = touch_s4 && func_s4 == func_s2;
  assign state_rd_en = read_s2;

  gg_ram_1r1w #(
      .DEPTH(NUM_FUNCS),
      .WIDTH($bits(frer_state_t))
  ) u_state (
      .clk    (clk),
      .rd_en  (state_rd_en),
      .rd_addr(func_s2),
      .rd_data(state_ram_s3),
      .wr_en  (state_wr_en),
      .wr_addr(state_wr_addr),
      .wr_data(state_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s3 <= 1'b0;
      op_s3 <= '0;
      touch_s3 <= 1'b0;
      hit_new_s3 <= 1'b0;
      hit_old_s3 <= 1'b0;
    end else begin
      item_valid_s3 <= item_valid_s2;
      op_s3 <= op_s2;
      touch_s3 <= touch_s2;
      hit_new_s3 <= hit_new_s2;
      hit_old_s3 <= hit_old_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_s2) begin
      func_s3  <= func_s2;
      terms_s3 <= terms_s2;
    end
  end

  // Current state, newest first. The update runs on the result of the item
  // just ahead and on the older state, and the forward hit picks one, which
  // keeps the hit select off the adders.
  assign state_older_s3 = hit_old_s3 ? state_s5 : state_ram_s3;
  assign history_s3 = hit_new_s3 ? state_s4.history : state_older_s3.history;

  gg_frer_update u_update_ahead (
      .op        (op_s3),
      .terms     (terms_s3),
      .state     (state_s4),
      .state_next(state_next_ahead_s3),
      .result    (result_ahead_s3)
  );

  gg_frer_update u_update_older (
      .op        (op_s3),
      .terms     (terms_s3),
      .state     (state_older_s3),
      .state_next(state_next_older_s3),
      .result    (result_older_s3)
  );

  assign state_next_s3  = hit_new_s3 ? state_next_ahead_s3 : state_next_older_s3;
  assign result_next_s3 = hit_new_s3 ? result_ahead_s3 : result_older_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s4 <= 1'b0;
      op_s4 <= '0;
      touch_s4 <= 1'b0;
      result_s4 <= '0;
    end else begin
      item_valid_s4 <= item_valid_s3;
      op_s4 <= op_s3;
      touch_s4 <= touch_s3;
      result_s4 <= result_next_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_s3) begin
      func_s4 <= func_s3;
      state_s4 <= state_next_s3;
      history_old_s4 <= history_s3;
      history_mask_s4 <= terms_s3.history_mask;
    end
  end

  // Lost count: the zero bits among the top shift bits of the old HL-bit history
  always_comb begin
    window_s4 = history_mask_s4 & ~(history_mask_s4 >> result_s4.shift);
    missing_s4 = window_s4 & ~history_old_s4;
    lost_s4 = result_s4.shifted ? FRER_LOST_W'($countones(missing_s4)) : '0;
  end

  // Write-back
  always_comb begin
    if (init_write) begin
      state_wr_en   = 1'b1;
      state_wr_addr = init_index;
      state_wr_data = STATE_RESET;
    end else begin
      state_wr_en   = touch_s4;
      state_wr_addr = func_s4;
      state_wr_data = state_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_s4) begin
      state_s5 <= state_s4;
    end
  end

endmodule
