// RAM wrappers against reference arrays, at flop and macro sizes, and the
// one-read one-write wrapper at every packing of its macro rows
module tb_ram;
  import gg_pkg::*;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // One-port wrappers: wide (macro), deep narrow (macro), small (flops)
  localparam int D0 = 512, W0 = 256;
  localparam int D1 = 4096, W1 = 14;
  localparam int D2 = 64, W2 = 16;

  logic en0, we0, en1, we1, en2, we2;
  logic [$clog2(D0)-1:0] addr0;
  logic [$clog2(D1)-1:0] addr1;
  logic [$clog2(D2)-1:0] addr2;
  logic [W0-1:0] wdata0, rdata0, ref0[D0];
  logic [W1-1:0] wdata1, rdata1, ref1[D1];
  logic [W2-1:0] wdata2, rdata2, ref2[D2];

  gg_ram_1p #(.DEPTH(D0), .WIDTH(W0)) u_ram0 (.clk(clk), .en(en0), .we(we0), .addr(addr0), .wdata(wdata0), .rdata(rdata0));
  gg_ram_1p #(.DEPTH(D1), .WIDTH(W1)) u_ram1 (.clk(clk), .en(en1), .we(we1), .addr(addr1), .wdata(wdata1), .rdata(rdata1));
  gg_ram_1p #(.DEPTH(D2), .WIDTH(W2)) u_ram2 (.clk(clk), .en(en2), .we(we2), .addr(addr2), .wdata(wdata2), .rdata(rdata2));

  // One-read one-write cases: the sizes of the design's arrays for each
  // packing (buffer counts and links, queue descriptors, links and free list,
  // instance state, VLAN table, counters), a flop array and an odd depth
  localparam int CASES = 11;
  localparam int CASE_DEPTH[CASES] = '{4096, 1024, 4096, 2048, 512, 1000, 2048, 4096, 300, 208, 64};
  localparam int CASE_WIDTH[CASES] = '{5, 130, 12, 11, 80, 12, 91, 32, 40, 128, 16};
  localparam int CASE_PACK[CASES] = '{8, 8, 4, 4, 4, 4, 2, 2, 1, 1, 1};
  logic [CASES-1:0] case_done;
  int case_errors[CASES];
  int case_checks[CASES];
  int case_edge_checks[CASES];

  for (genvar index = 0; index < CASES; index++) begin : g_case
    tb_ram_1r1w_case #(
        .DEPTH(CASE_DEPTH[index]),
        .WIDTH(CASE_WIDTH[index]),
        .PACK(CASE_PACK[index]),
        .SEED(index + 1)
    ) u_case (
        .clk(clk),
        .done(case_done[index]),
        .errors(case_errors[index]),
        .checks(case_checks[index]),
        .edge_checks(case_edge_checks[index])
    );
  end

  int errors = 0;
  int checks = 0;
  logic [W0-1:0] exp0;
  logic [W1-1:0] exp1;
  logic [W2-1:0] exp2;
  logic chk0, chk1, chk2;
  bit valid0[D0], valid1[D1], valid2[D2];

  initial begin
    {en0, we0, en1, we1, en2, we2} = '0;
    {chk0, chk1, chk2} = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (chk0 && rdata0 !== exp0) begin errors++; $error("1p wide: got %h expected %h", rdata0, exp0); end
      if (chk1 && rdata1 !== exp1) begin errors++; $error("1p deep: got %h expected %h", rdata1, exp1); end
      if (chk2 && rdata2 !== exp2) begin errors++; $error("1p flops: got %h expected %h", rdata2, exp2); end
      checks += chk0 + chk1 + chk2;
      en0 = $urandom_range(1); we0 = $urandom_range(1); addr0 = $urandom_range(D0 - 1);
      wdata0 = {8{$urandom()}};
      en1 = $urandom_range(1); we1 = $urandom_range(1); addr1 = $urandom_range(D1 - 1);
      wdata1 = $urandom();
      en2 = $urandom_range(1); we2 = $urandom_range(1); addr2 = $urandom_range(D2 - 1);
      wdata2 = $urandom();
      chk0 = en0 && !we0 && valid0[addr0]; exp0 = ref0[addr0];
      chk1 = en1 && !we1 && valid1[addr1]; exp1 = ref1[addr1];
      chk2 = en2 && !we2 && valid2[addr2]; exp2 = ref2[addr2];
      if (en0 && we0) begin ref0[addr0] = wdata0; valid0[addr0] = 1; end
      if (en1 && we1) begin ref1[addr1] = wdata1; valid1[addr1] = 1; end
      if (en2 && we2) begin ref2[addr2] = wdata2; valid2[addr2] = 1; end
    end
    wait (&case_done);
    for (int index = 0; index < CASES; index++) begin
      $display("1r1w %0dx%0d, %0d a row: %0d reads, %0d at edges, %0d errors", CASE_DEPTH[index],
               CASE_WIDTH[index], CASE_PACK[index], case_checks[index], case_edge_checks[index],
               case_errors[index]);
      errors += case_errors[index];
      if (case_checks[index] < 1000 || case_edge_checks[index] < 500) begin
        errors++;
        $error("1r1w %0dx%0d: too few reads compared", CASE_DEPTH[index], CASE_WIDTH[index]);
      end
    end

    // Held outputs when the one-port wrappers are idle are not checked
    if (errors == 0 && checks > 1000) $display("TEST PASSED (%0d one-port reads compared)", checks);
    else $error("%0d errors in %0d one-port reads", errors, checks);
    $finish;
  end

endmodule
