// Update stage of the shaper. We take the current state, newest first, and run the update twice,
// on the state forwarded from the item just ahead and on the older state, so the forward hit only
// picks a result and drives a few muxes at the end of the stage instead of the inputs of every
// adder.
module gg_ats_step
  import gg_pkg::*;
(
    input logic frame_shaped,
    input logic frame_grouped,
    input logic inst_write,
    input logic inst_reset,
    input logic group_write,
    input logic group_reset,
    input logic sweep_inst,
    input logic sweep_group,

    input logic     hit_inst_new,
    input logic     hit_inst_old,
    input logic     hit_group_new,
    input logic     hit_group_old,
    input gg_time_t bucket_ram,
    input gg_time_t burst_ram,
    input gg_time_t group_time_ram,
    input gg_time_t bucket_new,
    input gg_time_t burst_new,
    input gg_time_t group_time_new,
    input gg_time_t bucket_old,
    input gg_time_t burst_old,
    input gg_time_t group_time_old,

    input gg_time_t arrival,
    input gg_time_t neg_arrival,
    input gg_time_t lc,
    input gg_time_t lc_minus_arrival,
    input gg_time_t lc_past_deadline,
    input gg_time_t not_deadline,
    input gg_time_t arrival_plus_lc,
    input gg_time_t horizon,
    input gg_time_t neg_horizon,

    output gg_time_t bucket,
    output gg_time_t burst,
    output gg_time_t group_time,
    output gg_time_t elig,
    output logic     discard,
    output gg_time_t bucket_next,
    output gg_time_t burst_next,
    output gg_time_t group_next
);

  gg_time_t bucket_older;
  gg_time_t burst_older;
  gg_time_t elig_ahead;
  gg_time_t elig_older;
  logic discard_ahead;
  logic discard_older;
  gg_time_t bucket_next_ahead;
  gg_time_t bucket_next_older;
  gg_time_t burst_next_ahead;
  gg_time_t burst_next_older;
  gg_time_t group_next_ahead;
  gg_time_t group_next_older;

  // Current state, newest first
  always_comb begin
    bucket_older = hit_inst_old ? bucket_old : bucket_ram;
    burst_older = hit_inst_old ? burst_old : burst_ram;
    bucket = hit_inst_new ? bucket_new : bucket_older;
    burst = hit_inst_new ? burst_new : burst_older;
    if (hit_group_new) begin
      group_time = group_time_new;
    end else if (hit_group_old) begin
      group_time = group_time_old;
    end else begin
      group_time = group_time_ram;
    end
  end

  // Both updates
  gg_ats_update u_update_ahead (
      .frame_shaped    (frame_shaped),
      .frame_grouped   (frame_grouped),
      .inst_write      (inst_write),
      .inst_reset      (inst_reset),
      .group_write     (group_write),
      .group_reset     (group_reset),
      .sweep_inst      (sweep_inst),
      .sweep_group     (sweep_group),
      .bucket          (bucket_new),
      .burst           (burst_new),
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
      .elig            (elig_ahead),
      .discard         (discard_ahead),
      .bucket_next     (bucket_next_ahead),
      .burst_next      (burst_next_ahead),
      .group_next      (group_next_ahead)
  );

  gg_ats_update u_update_older (
      .frame_shaped    (frame_shaped),
      .frame_grouped   (frame_grouped),
      .inst_write      (inst_write),
      .inst_reset      (inst_reset),
      .group_write     (group_write),
      .group_reset     (group_reset),
      .sweep_inst      (sweep_inst),
      .sweep_group     (sweep_group),
      .bucket          (bucket_older),
      .burst           (burst_older),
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
      .elig            (elig_older),
      .discard         (discard_older),
      .bucket_next     (bucket_next_older),
      .burst_next      (burst_next_older),
      .group_next      (group_next_older)
  );

  // Result of the forward hit
  always_comb begin
    if (hit_inst_new) begin
      elig = elig_ahead;
      discard = discard_ahead;
      bucket_next = bucket_next_ahead;
      burst_next = burst_next_ahead;
      group_next = group_next_ahead;
    end else begin
      elig = elig_older;
      discard = discard_older;
      bucket_next = bucket_next_older;
      burst_next = burst_next_older;
      group_next = group_next_older;
    end
  end

endmodule
