// RAM wrappers against a reference array, at flop and macro sizes
module tb_ram;
  import gg_pkg::*;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // One-port wrappers: wide (macro), deep narrow (macro), small (flops)
  localparam int D0 = 512, W0 = 256;
  localparam int D1 = 4096, W1 = 14;
  localparam int D2 = 64, W2 = 16;
  localparam int D3 = 300, W3 = 40;

  logic en0, we0, en1, we1, en2, we2, en3, we3;
  logic [$clog2(D0)-1:0] addr0;
  logic [$clog2(D1)-1:0] addr1;
  logic [$clog2(D2)-1:0] addr2;
  logic [$clog2(D3)-1:0] addr3;
  logic [W0-1:0] wdata0, rdata0, ref0[D0];
  logic [W1-1:0] wdata1, rdata1, ref1[D1];
  logic [W2-1:0] wdata2, rdata2, ref2[D2];
  logic [W3-1:0] wdata3, rdata3, ref3[D3];

  gg_ram_1p #(.DEPTH(D0), .WIDTH(W0)) u_ram0 (.clk(clk), .en(en0), .we(we0), .addr(addr0), .wdata(wdata0), .rdata(rdata0));
  gg_ram_1p #(.DEPTH(D1), .WIDTH(W1)) u_ram1 (.clk(clk), .en(en1), .we(we1), .addr(addr1), .wdata(wdata1), .rdata(rdata1));
  gg_ram_1p #(.DEPTH(D2), .WIDTH(W2)) u_ram2 (.clk(clk), .en(en2), .we(we2), .addr(addr2), .wdata(wdata2), .rdata(rdata2));

  // One-read one-write wrapper at macro size
  logic rd_en3, wr_en3;
  logic [$clog2(D3)-1:0] rd_addr3;
  gg_ram_1r1w #(.DEPTH(D3), .WIDTH(W3)) u_ram3 (.clk(clk), .rd_en(rd_en3), .rd_addr(rd_addr3), .rd_data(rdata3), .wr_en(wr_en3), .wr_addr(addr3), .wr_data(wdata3));

  int errors = 0;
  int checks = 0;
  logic [W0-1:0] exp0;
  logic [W1-1:0] exp1;
  logic [W2-1:0] exp2;
  logic [W3-1:0] exp3;
  logic chk0, chk1, chk2, chk3;
  bit valid0[D0], valid1[D1], valid2[D2], valid3[D3];

  initial begin
    {en0, we0, en1, we1, en2, we2, rd_en3, wr_en3} = '0;
    {chk0, chk1, chk2, chk3} = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (chk0 && rdata0 !== exp0) begin errors++; $error("1p wide: got %h expected %h", rdata0, exp0); end
      if (chk1 && rdata1 !== exp1) begin errors++; $error("1p deep: got %h expected %h", rdata1, exp1); end
      if (chk2 && rdata2 !== exp2) begin errors++; $error("1p flops: got %h expected %h", rdata2, exp2); end
      if (chk3 && rdata3 !== exp3) begin errors++; $error("1r1w: got %h expected %h", rdata3, exp3); end
      checks += chk0 + chk1 + chk2 + chk3;
      en0 = $urandom_range(1); we0 = $urandom_range(1); addr0 = $urandom_range(D0 - 1);
      wdata0 = {8{$urandom()}};
      en1 = $urandom_range(1); we1 = $urandom_range(1); addr1 = $urandom_range(D1 - 1);
      wdata1 = $urandom();
      en2 = $urandom_range(1); we2 = $urandom_range(1); addr2 = $urandom_range(D2 - 1);
      wdata2 = $urandom();
      wr_en3 = $urandom_range(1); addr3 = $urandom_range(D3 - 1); wdata3 = {$urandom(), $urandom()};
      rd_en3 = $urandom_range(1); rd_addr3 = (cycle % 7 == 0) ? addr3 : $urandom_range(D3 - 1);
      chk0 = en0 && !we0 && valid0[addr0]; exp0 = ref0[addr0];
      chk1 = en1 && !we1 && valid1[addr1]; exp1 = ref1[addr1];
      chk2 = en2 && !we2 && valid2[addr2]; exp2 = ref2[addr2];
      chk3 = rd_en3 && valid3[rd_addr3]; exp3 = ref3[rd_addr3];
      if (en0 && we0) begin ref0[addr0] = wdata0; valid0[addr0] = 1; end
      if (en1 && we1) begin ref1[addr1] = wdata1; valid1[addr1] = 1; end
      if (en2 && we2) begin ref2[addr2] = wdata2; valid2[addr2] = 1; end
      if (wr_en3) begin ref3[addr3] = wdata3; valid3[addr3] = 1; end
    end
    // Held outputs when the one-port wrappers are idle are not checked
    if (errors == 0 && checks > 1000) $display("TEST PASSED (%0d reads compared)", checks);
    else $error("%0d errors in %0d reads", errors, checks);
    $finish;
  end

endmodule
