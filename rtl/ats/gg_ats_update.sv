// Update stage of the shaper, from the current bucket, burst and group times to the next
module gg_ats_update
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

    input gg_time_t bucket,
    input gg_time_t burst,
    input gg_time_t group_time,

    input gg_time_t arrival,
    input gg_time_t neg_arrival,
    input gg_time_t lc,
    input gg_time_t lc_minus_arrival,
    input gg_time_t lc_past_deadline,
    input gg_time_t not_deadline,
    input gg_time_t arrival_plus_lc,
    input gg_time_t horizon,
    input gg_time_t neg_horizon,

    output gg_time_t elig,
    output logic     discard,
    output gg_time_t bucket_next,
    output gg_time_t burst_next,
    output gg_time_t group_next
);

  localparam int SIGN = TIME_W - 1;

  // One carry-save level and one adder, with the carry-in in the free carry bit
  function automatic gg_time_t add3(gg_time_t x, gg_time_t y, gg_time_t z, logic carry_in);
    gg_time_t sum;
    gg_time_t carry;
    sum = x ^ y ^ z;
    carry = {
      (x[SIGN-1:0] & y[SIGN-1:0]) | (x[SIGN-1:0] & z[SIGN-1:0]) | (y[SIGN-1:0] & z[SIGN-1:0]),
      carry_in
    };
    return sum + carry;
  endfunction

  gg_time_t bucket_lc;
  gg_time_t bucket_lc_vs_arrival;
  gg_time_t bucket_lc_vs_group;
  gg_time_t group_vs_arrival;
  gg_time_t bucket_lc_vs_deadline;
  gg_time_t group_vs_deadline;
  gg_time_t excess_bucket;
  gg_time_t excess_arrival;
  gg_time_t excess_group;
  gg_time_t refill_arrival;
  gg_time_t refill_group;
  gg_time_t refill_bucket;
  gg_time_t bucket_vs_horizon;
  gg_time_t group_vs_horizon;

  logic     pick_bucket;
  logic     pick_group;
  logic     excess;
  gg_time_t bucket_step;

  // Candidates
  assign bucket_lc = bucket + lc;
  assign bucket_lc_vs_arrival = bucket + lc_minus_arrival;
  assign bucket_lc_vs_group = add3(bucket, lc, ~group_time, 1'b1);
  assign group_vs_arrival = group_time + neg_arrival;
  assign bucket_lc_vs_deadline = bucket + lc_past_deadline;
  assign group_vs_deadline = group_time + not_deadline;
  assign excess_bucket = lc + ~burst;
  assign excess_arrival = add3(arrival, ~bucket, ~burst, 1'b1);
  assign excess_group = add3(group_time, ~bucket, ~burst, 1'b1);
  assign refill_arrival = arrival_plus_lc - burst;
  assign refill_group = add3(group_time, lc, ~burst, 1'b1);
  assign refill_bucket = add3(bucket, {lc[SIGN-1:0], 1'b0}, ~burst, 1'b1);
  assign bucket_vs_horizon = bucket + neg_horizon;
  assign group_vs_horizon = group_time + neg_horizon;

  // Latest of a, G and B + L/CIR
  assign pick_bucket = frame_shaped && !bucket_lc_vs_arrival[SIGN] && !bucket_lc_vs_group[SIGN];
  assign pick_group = !pick_bucket && frame_grouped && !group_vs_arrival[SIGN];

  // Deadline and excess tests. A "minus one" form turns "later than" into a sign test.
  always_comb begin
    if (pick_bucket) begin
      elig = bucket_lc;
      discard = !bucket_lc_vs_deadline[SIGN];
      excess = !excess_bucket[SIGN];
      bucket_step = excess ? refill_bucket : bucket_lc;
    end else if (pick_group) begin
      elig = group_time;
      discard = !group_vs_deadline[SIGN];
      excess = !excess_group[SIGN];
      bucket_step = excess ? refill_group : bucket_lc;
    end else begin
      elig = arrival;
      discard = 1'b0;
      excess = !excess_arrival[SIGN];
      bucket_step = excess ? refill_arrival : bucket_lc;
    end
  end

  // Next state
  always_comb begin
    bucket_next = bucket;
    burst_next  = burst;
    group_next  = group_time;
    if (frame_shaped && !discard) begin
      bucket_next = bucket_step;
    end
    if (frame_grouped && !discard) begin
      group_next = elig;
    end
    if (inst_write) begin
      burst_next = lc;
      if (inst_reset) begin
        bucket_next = horizon;
      end
    end
    if (group_write && group_reset) begin
      group_next = horizon;
    end
    if (sweep_inst && bucket_vs_horizon[SIGN]) begin
      bucket_next = horizon;
    end
    if (sweep_group && group_vs_horizon[SIGN]) begin
      group_next = horizon;
    end
  end

endmodule
