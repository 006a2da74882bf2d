// Reset from unknown state on the gate-level netlist
`timescale 1ps / 1ps

module tb_gate_reset
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int NUM_INST = 64,
    parameter int NUM_CELLS = 1024,
    parameter bit EN_SGATE = 1'b0,
    parameter bit EN_CBS = 1'b0,
    parameter bit EN_TAS = 1'b0,
    parameter bit EN_FRER = 1'b0,
    parameter bit EN_PREEMPT = 1'b0,
    parameter bit EN_CUT = 1'b0
);

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1562.5 clk = ~clk;

  logic [NUM_PORTS-1:0] rx_tvalid;
  logic [NUM_PORTS-1:0] rx_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] rx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep;
  logic [NUM_PORTS-1:0] rx_tlast;
  logic [NUM_PORTS-1:0] rx_tuser;
  logic [PORT_W:0] host_rx_tdest;
  logic [NUM_PORTS-1:0] tx_tvalid;
  logic [NUM_PORTS-1:0] tx_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep;
  logic [NUM_PORTS-1:0] tx_tlast;
  logic [NUM_PORTS-1:0] tx_tuser;
  logic [PORT_W-1:0] host_tx_tid;
  logic [NUM_PORTS-1:0] pmac_rx_tvalid;
  logic [NUM_PORTS-1:0] pmac_rx_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] pmac_rx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] pmac_rx_tkeep;
  logic [NUM_PORTS-1:0] pmac_rx_tlast;
  logic [NUM_PORTS-1:0] pmac_rx_tuser;
  logic [NUM_PORTS-1:0] pmac_tx_tvalid;
  logic [NUM_PORTS-1:0] pmac_tx_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] pmac_tx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] pmac_tx_tkeep;
  logic [NUM_PORTS-1:0] pmac_tx_tlast;
  logic [NUM_PORTS-1:0] pmac_tx_tuser;
  logic [NUM_PORTS-1:0] mm_hold_req;
  logic [NUM_PORTS-1:0] mm_preempt_active;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [CSR_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [CSR_DATA_W-1:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [CSR_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [CSR_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  gg_top #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (NUM_INST),
      .NUM_CELLS(NUM_CELLS),
      .EN_SGATE (EN_SGATE),
      .EN_CBS   (EN_CBS),
      .EN_TAS   (EN_TAS),
      .EN_FRER  (EN_FRER),
      .EN_PREEMPT(EN_PREEMPT),
      .EN_CUT    (EN_CUT)
  ) u_dut (
      .*
  );

  // Idle handshakes, unknown payloads
  assign rx_tvalid = '0;
  assign rx_tdata = 'x;
  assign rx_tkeep = 'x;
  assign rx_tlast = 'x;
  assign rx_tuser = 'x;
  assign host_rx_tdest = 'x;
  assign tx_tready = '1;
  assign pmac_rx_tvalid = '0;
  assign pmac_rx_tdata = 'x;
  assign pmac_rx_tkeep = 'x;
  assign pmac_rx_tlast = 'x;
  assign pmac_rx_tuser = 'x;
  assign pmac_tx_tready = '1;
  assign mm_preempt_active = '0;
  assign s_axil_awvalid = 1'b0;
  assign s_axil_awaddr = 'x;
  assign s_axil_awprot = 'x;
  assign s_axil_wvalid = 1'b0;
  assign s_axil_wdata = 'x;
  assign s_axil_wstrb = 'x;
  assign s_axil_bready = 1'b1;
  assign s_axil_arvalid = 1'b0;
  assign s_axil_araddr = 'x;
  assign s_axil_arprot = 'x;
  assign s_axil_rready = 1'b1;

  logic [5*NUM_PORTS+5:0] control;
  assign control = {
    rx_tready,
    tx_tvalid,
    pmac_rx_tready,
    pmac_tx_tvalid,
    mm_hold_req,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  int unsigned errors = 0;
  int unsigned checks = 0;

  // Control outputs must be known from the first edge in reset on
  task automatic check_known(string phase, int cycle);
    checks++;
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10) begin
        $error("%s cycle %0d: unknown control output %b", phase, cycle, control);
      end
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #100;
      check_known("reset", 0);
    end
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(posedge clk);
      #100;
      check_known("after reset", cycle);
    end
    if (errors == 0 && checks == RESET_CYCLES + RUN_CYCLES) begin
      $display("%0d cycles checked, control outputs known", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd3125 * (RESET_CYCLES + RUN_CYCLES + 100));
    $fatal(1, "watchdog: reset check did not finish");
  end

endmodule
