// Shaper update of the design against the mutant, with the arithmetic inputs
// formed as the shaper forms them and the configuration bounds assumed
module m14_update_bounds (
    input logic        frame_shaped,
    input logic        frame_grouped,
    input logic        inst_write,
    input logic        inst_reset,
    input logic        group_write,
    input logic        group_reset,
    input logic        sweep_inst,
    input logic        sweep_group,
    input logic [39:0] bucket,
    input logic [39:0] burst,
    input logic [39:0] group_time,
    input logic [39:0] arrival,
    input logic [39:0] lc,
    input logic [39:0] deadline,
    input logic [39:0] horizon,
    input logic [39:0] neg_horizon
);

  logic [39:0] neg_arrival;
  logic [39:0] lc_minus_arrival;
  logic [39:0] lc_past_deadline;
  logic [39:0] not_deadline;
  logic [39:0] arrival_plus_lc;
  logic [39:0] gap;
  logic [39:0] elig_gold;
  logic [39:0] elig_gate;
  logic [39:0] bucket_next_gold;
  logic [39:0] bucket_next_gate;
  logic [39:0] burst_next_gold;
  logic [39:0] burst_next_gate;
  logic [39:0] group_next_gold;
  logic [39:0] group_next_gate;
  logic discard_gold;
  logic discard_gate;

  assign neg_arrival = 40'd0 - arrival;
  assign lc_minus_arrival = lc - arrival;
  assign lc_past_deadline = lc + ~deadline;
  assign not_deadline = ~deadline;
  assign arrival_plus_lc = arrival + lc;
  assign gap = bucket + lc - group_time;

  gold u_gold (
      .frame_shaped    (frame_shaped),
      .frame_grouped   (frame_grouped),
      .inst_write      (inst_write),
      .inst_reset      (inst_reset),
      .group_write     (group_write),
      .group_reset     (group_reset),
      .sweep_inst      (sweep_inst),
      .sweep_group     (sweep_group),
      .bucket          (bucket),
      .burst           (burst),
      .group_time      (group_time),
      .arrival         (arrival),
      .neg_arrival     (neg_arrival),
      .lc              (lc),
      .lc_minus_arrival(lc_minus_arrival),
      .lc_past_deadline(lc_past_deadline),
      .not_deadline    (not_deadline),
      .arrival_plus_lc (arrival_plus_lc),
      .horizon         (horizon),
      .neg_horizon     (neg_horizon),
      .elig            (elig_gold),
      .discard         (discard_gold),
      .bucket_next     (bucket_next_gold),
      .burst_next      (burst_next_gold),
      .group_next      (group_next_gold)
  );

  gate u_gate (
      .frame_shaped    (frame_shaped),
      .frame_grouped   (frame_grouped),
      .inst_write      (inst_write),
      .inst_reset      (inst_reset),
      .group_write     (group_write),
      .group_reset     (group_reset),
      .sweep_inst      (sweep_inst),
      .sweep_group     (sweep_group),
      .bucket          (bucket),
      .burst           (burst),
      .group_time      (group_time),
      .arrival         (arrival),
      .neg_arrival     (neg_arrival),
      .lc              (lc),
      .lc_minus_arrival(lc_minus_arrival),
      .lc_past_deadline(lc_past_deadline),
      .not_deadline    (not_deadline),
      .arrival_plus_lc (arrival_plus_lc),
      .horizon         (horizon),
      .neg_horizon     (neg_horizon),
      .elig            (elig_gate),
      .discard         (discard_gate),
      .bucket_next     (bucket_next_gate),
      .burst_next      (burst_next_gate),
      .group_next      (group_next_gate)
  );

  // A shaped frame always has a group. Under the configuration bounds
  // B + L/CIR and G are less than half the wrap apart.
  always_comb begin
    assume (!frame_shaped || frame_grouped);
    assume (gap != 40'h80_0000_0000);
    assert (elig_gold == elig_gate && discard_gold == discard_gate && bucket_next_gold == bucket_next_gate &&
            burst_next_gold == burst_next_gate && group_next_gold == group_next_gate);
  end

endmodule
