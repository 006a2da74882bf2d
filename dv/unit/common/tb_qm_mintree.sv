// Shaped-queue minimum tree against a reference that ranks heads by their
// distance from a common base, with bases placed around the epoch wrap
module tb_qm_mintree;
  import gg_pkg::*;

  localparam int CYCLES = 20000;
  localparam int LATENCY = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [SHAPED_QUEUES-1:0] leaf_valid;
  gg_etime_t [SHAPED_QUEUES-1:0] leaf_elig;
  gg_len_t [SHAPED_QUEUES-1:0] leaf_len;
  logic hide;
  gg_head_t head;

  gg_qm_mintree u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .leaf_valid(leaf_valid),
      .leaf_elig (leaf_elig),
      .leaf_len  (leaf_len),
      .hide      (hide),
      .head      (head)
  );

  // Expected heads in flight
  gg_head_t expected[$];
  int errors = 0;
  int checks = 0;
  int wrap_checks = 0;

  function automatic gg_head_t reference(gg_etime_t base);
    gg_head_t  best;
    gg_etime_t best_distance;
    gg_etime_t distance;
    best = '0;
    best_distance = '1;
    for (int q = 0; q < SHAPED_QUEUES; q++) begin
      distance = leaf_elig[q] - base;
      if (leaf_valid[q] && (!best.valid || distance < best_distance)) begin
        best.valid = 1'b1;
        best.elig = leaf_elig[q];
        best.len = leaf_len[q];
        best.shaped_queue = SQ_W'(q);
        best_distance = distance;
      end
    end
    best.valid = best.valid && !hide;
    return best;
  endfunction

  // Stimulus: every head within 2^46 units after a base, a quarter of the
  // bases within 2^40 units below the wrap of the extended time. Offsets are
  // formed in 48-bit variables of their own, because under Verilator a sum
  // with a cast concatenation as its operand put heads outside the window.
  task automatic drive(output gg_etime_t base, output logic crosses);
    gg_etime_t draw;
    gg_etime_t offset;
    draw = gg_etime_t'({$urandom, $urandom});
    if ($urandom_range(3) == 0) begin
      base = gg_etime_t'(0) - (draw & gg_etime_t'(48'h00ff_ffff_ffff));
    end else begin
      base = draw;
    end
    crosses = 1'b0;
    for (int q = 0; q < SHAPED_QUEUES; q++) begin
      leaf_valid[q] = $urandom_range(3) != 0;
      draw = gg_etime_t'({$urandom, $urandom});
      case ($urandom_range(
          3
      ))
        0: offset = draw & gg_etime_t'(48'h3fff_ffff_ffff);
        1: offset = draw & gg_etime_t'(48'h0000_00ff_ffff);
        2: offset = gg_etime_t'($urandom_range(4));
        default: offset = q > 0 ? leaf_elig[q-1] - base : '0;
      endcase
      leaf_elig[q] = base + offset;
      if (leaf_valid[q] && leaf_elig[q] < base) crosses = 1'b1;
      leaf_len[q] = gg_len_t'($urandom);
    end
    hide = $urandom_range(15) == 0;
  endtask

  initial begin
    gg_etime_t base;
    logic crosses;
    gg_head_t want;
    gg_head_t seen;
    leaf_valid = '0;
    leaf_elig = '0;
    leaf_len = '0;
    hide = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // The head is compared at the falling edge, where it is stable, with the
    // heads driven LATENCY falling edges before
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expected.size() >= LATENCY) begin
        want = expected.pop_front();
        seen = head;
        checks++;
        if (seen.valid !== want.valid ||
            (want.valid && (seen.elig !== want.elig || seen.len !== want.len ||
                            seen.shaped_queue !== want.shaped_queue))) begin
          errors++;
          if (errors <= 10)
            $error(
                "cycle %0d: head valid %b E %h queue %0d, expected valid %b E %h queue %0d",
                cycle,
                seen.valid,
                seen.elig,
                seen.shaped_queue,
                want.valid,
                want.elig,
                want.shaped_queue
            );
        end
      end
      drive(base, crosses);
      want = reference(base);
      expected.push_back(want);
      if (crosses && want.valid) wrap_checks++;
    end

    if (wrap_checks < 100) begin
      errors++;
      $error("only %0d checks with heads on both sides of the wrap", wrap_checks);
    end
    $display("mintree: %0d checks, %0d across the wrap, %0d errors", checks, wrap_checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
