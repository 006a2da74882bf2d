// Round-robin arbiter. The grant is combinational; the priority moves past
// the winner when advance is raised.
module gg_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,
    output logic [    N-1:0] gnt,
    output logic [IDX_W-1:0] gnt_index,
    output logic             gnt_valid
);

  logic [N-1:0] mask_q;
  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_plain;

  assign req_masked = req & mask_q;
  assign gnt_masked = req_masked & (~req_masked + 1'b1);
  assign gnt_plain = req & (~req + 1'b1);
  assign gnt = (req_masked != '0) ? gnt_masked : gnt_plain;
  assign gnt_valid = req != '0;

  always_comb begin
    gnt_index = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_index = IDX_W'(i);
      end
    end
  end

  // Requesters above the winner come first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && gnt_valid) begin
      mask_q <= ~((gnt << 1) - 1'b1);
    end
  end

endmodule
