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

  localparam int HALF_W = CBS_W / 2;
  localparam int HIGH_W = TIME_W - HALF_W;

  logic                  valid_s1;
  gg_time_t              partial_low_s1;
  logic     [HIGH_W-1:0] partial_high_s1;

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
      partial_low_s1  <= TIME_W'(multiplicand[HALF_W-1:0] * tpb);
      partial_high_s1 <= HIGH_W'(multiplicand[CBS_W-1:HALF_W] * tpb);
    end
  end

  // Final sum
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      product <= partial_low_s1 + {partial_high_s1, {HALF_W{1'b0}}};
    end
  end

endmodule
