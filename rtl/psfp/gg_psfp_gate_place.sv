// Boundary placement for stream gate config changes whose base time has
// already passed. From start = now + lead, one serial remainder shared by all
// gates finds (start - base) mod cycle_time one bit per cycle, and the new
// list then takes over at start - remainder + cycle_time. Jobs are served in
// order, and one more can wait while a job is in work.
module gg_psfp_gate_place
  import gg_pkg::*;
  import gg_psfp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic           job_valid,
    input  psfp_sg_place_t job,
    output logic           job_full,

    output logic                done_valid,
    output logic [ SGATE_W-1:0] done_gate,
    output logic [SG_GEN_W-1:0] done_generation,
    output logic [ SG_NS_W-1:0] done_boundary
);

  localparam int STEP_W = $clog2(SG_NS_W);
  localparam int REM_W = SG_INTERVAL_W + 1;
  localparam int COUNT_W = 1;

  typedef enum logic [2:0] {
    PLACE_IDLE,
    PLACE_START,
    PLACE_OFFSET,
    PLACE_DIVIDE,
    PLACE_SPAN,
    PLACE_BOUNDARY
  } place_state_e;

  place_state_e state_q;
  psfp_sg_place_t job_q;
  logic [SG_NS_W-1:0] start_q;
  logic [SG_NS_W-1:0] dividend_q;
  psfp_sg_place_t head;
  logic queue_empty;
  logic queue_pop;
  // The queue is never read for its fill
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SG_INTERVAL_W-1:0] remainder_q;
  logic [REM_W-1:0] remainder_shift;
  logic [SG_INTERVAL_W-1:0] remainder_next;
  logic [STEP_W-1:0] step_q;
  logic [SG_INTERVAL_W-1:0] span_q;
  logic done_q;
  logic [SG_NS_W-1:0] boundary_q;

  gg_fifo #(
      .WIDTH($bits(psfp_sg_place_t)),
      .DEPTH(1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_valid),
      .push_data(job),
      .full     (job_full),
      .pop      (queue_pop),
      .pop_data (head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign queue_pop = state_q == PLACE_IDLE && !queue_empty;

  // Restoring remainder, dividend shifted out at the top
  assign remainder_shift = {remainder_q, dividend_q[SG_NS_W-1]};
  assign remainder_next = (remainder_shift >= {1'b0, job_q.cycle_time}) ?
      SG_INTERVAL_W'(remainder_shift - {1'b0, job_q.cycle_time}) : SG_INTERVAL_W'(remainder_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PLACE_IDLE;
      job_q <= '0;
      start_q <= '0;
      dividend_q <= '0;
      remainder_q <= '0;
      step_q <= '0;
      span_q <= '0;
      done_q <= 1'b0;
      boundary_q <= '0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        PLACE_IDLE: begin
          if (!queue_empty) begin
            job_q <= head;
            remainder_q <= '0;
            step_q <= '0;
            state_q <= PLACE_START;
          end
        end
        PLACE_START: begin
          start_q <= job_q.now + SG_CHANGE_LEAD;
          state_q <= PLACE_OFFSET;
        end
        PLACE_OFFSET: begin
          dividend_q <= start_q - job_q.base_time;
          state_q <= PLACE_DIVIDE;
        end
        PLACE_DIVIDE: begin
          remainder_q <= remainder_next;
          dividend_q <= dividend_q << 1;
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(SG_NS_W - 1)) begin
            state_q <= PLACE_SPAN;
          end
        end
        PLACE_SPAN: begin
          span_q  <= job_q.cycle_time - remainder_q;
          state_q <= PLACE_BOUNDARY;
        end
        PLACE_BOUNDARY: begin
          boundary_q <= start_q + SG_NS_W'(span_q);
          done_q <= 1'b1;
          state_q <= PLACE_IDLE;
        end
        default: begin
          state_q <= PLACE_IDLE;
        end
      endcase
    end
  end

  assign done_valid = done_q;
  assign done_gate = job_q.gate;
  assign done_generation = job_q.generation;
  assign done_boundary = boundary_q;

endmodule
