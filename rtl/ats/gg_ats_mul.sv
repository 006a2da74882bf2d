// Two-stage multiplier for L x tpb and CBS x tpb, modulo 2^40
module gg_ats_mul
  import gg_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic     [CBS_W-1:0] multiplicand,
    input  logic     [TPB_W-1:0] tpb,
    output gg_time_t             product
);

  localparam int PARTS = 4;
  localparam int PART_W = CBS_W / PARTS;

  // The tpb input comes late from the instance RAM, so the multiplicand is cut into four slices
  // and each slice's product is one short tree. The slices are summed in the second stage, which
  // has time to spare.
  logic valid_s1;
  gg_time_t [PARTS-1:0] partial_s1;
  gg_time_t sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  // Partial products
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int k = 0; k < PARTS; k++) begin
        partial_s1[k] <= TIME_W'(multiplicand[k*PART_W+:PART_W] * tpb) << (k * PART_W);
      end
    end
  end

  // Final sum
  always_comb begin
    sum = '0;
    for (int k = 0; k < PARTS; k++) begin
      sum = sum + partial_s1[k];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      product <= sum;
    end
  end

endmodule
