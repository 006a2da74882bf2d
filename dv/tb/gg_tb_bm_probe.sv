// Buffer probe for the read grant test, bound into gg_bm
module gg_tb_bm_probe
  import gg_pkg::*;
#(
    parameter int NUM_SRC = 13
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     bm_init_done,
    input logic       [NUM_SRC-1:0] rx_bm_wr_req,
    input logic       [NUM_SRC-1:0] bm_rx_wr_gnt,
    input logic       [NUM_SRC-1:0] tx_bm_rd_req,
    input gg_rd_req_t [NUM_SRC-1:0] tx_bm_rd,
    input logic       [NUM_SRC-1:0] bm_tx_rd_gnt,
    input logic                     qm_bm_disc_valid,
    input logic                     bm_qm_disc_ready,
    input gg_disc_t                 qm_bm_disc
);

  longint eligible_from[NUM_SRC];
  longint urgent_from[NUM_SRC];
  logic [31:0] mask_before;
  logic [31:0] urgent_before;
  longint spaced_until[NUM_SRC];

  function automatic void note_wait(int kind, int source, longint wait_cycles);
    gg_tb_pkg::rd_grants[kind]++;
    if (wait_cycles > gg_tb_pkg::rd_wait_most[kind]) begin
      gg_tb_pkg::rd_wait_most[kind] = wait_cycles;
      gg_tb_pkg::rd_wait_source[kind] = source;
      gg_tb_pkg::rd_wait_cycle[kind] = gg_tb_pkg::cycle;
    end
  endfunction

  always @(posedge clk) begin
    int first_readers, writers;
    logic [31:0] mask, urgent_mask;
    if (!rst_n) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        eligible_from[s] = -1;
        urgent_from[s] = -1;
        spaced_until[s] = 0;
      end
      mask_before = '0;
      urgent_before = '0;
    end else begin
      mask = '0;
      urgent_mask = '0;
      first_readers = 0;
      writers = 0;
      for (int s = 0; s < NUM_SRC; s++) begin
        bit eligible, urgent;
        eligible = tx_bm_rd_req[s] === 1'b1 && bm_init_done === 1'b1 && gg_tb_pkg::cycle >= spaced_until[s];
        urgent = eligible && tx_bm_rd[s].urgent === 1'b1 && tx_bm_rd[s].first === 1'b0;
        if (!eligible) begin
          eligible_from[s] = -1;
        end else begin
          if (eligible_from[s] < 0) eligible_from[s] = gg_tb_pkg::cycle;
          mask[s] = 1'b1;
          if (tx_bm_rd[s].first) first_readers++;
        end
        if (!urgent) begin
          urgent_from[s] = -1;
        end else begin
          if (urgent_from[s] < 0) urgent_from[s] = gg_tb_pkg::cycle;
          urgent_mask[s] = 1'b1;
        end

        // wait of a granted read, by kind
        if (bm_tx_rd_gnt[s] === 1'b1 && eligible) begin
          int kind;
          longint wait_cycles;
          kind = tx_bm_rd[s].first ? gg_tb_pkg::RD_FIRST : gg_tb_pkg::RD_NEXT;
          wait_cycles = gg_tb_pkg::cycle - eligible_from[s];
          note_wait(kind, s, wait_cycles);
          if (urgent) note_wait(gg_tb_pkg::RD_URGENT, s, gg_tb_pkg::cycle - urgent_from[s]);
          spaced_until[s] = gg_tb_pkg::cycle + longint'(tx_bm_rd[s].words);
          eligible_from[s] = -1;
          urgent_from[s] = -1;
        end

        if (rx_bm_wr_req[s] === 1'b1) writers++;
        if (bm_rx_wr_gnt[s] === 1'b1) gg_tb_pkg::rd_write_grants++;
      end
      if ($countones(mask | mask_before) > gg_tb_pkg::rd_most_readers) begin
        gg_tb_pkg::rd_most_readers = $countones(mask | mask_before);
        gg_tb_pkg::rd_most_mask = mask | mask_before;
        gg_tb_pkg::rd_most_cycle = gg_tb_pkg::cycle;
      end
      mask_before = mask;
      if ($countones(urgent_mask | urgent_before) > gg_tb_pkg::rd_most_urgent)
        gg_tb_pkg::rd_most_urgent = $countones(urgent_mask | urgent_before);
      urgent_before = urgent_mask;
      if (first_readers > gg_tb_pkg::rd_most_first) gg_tb_pkg::rd_most_first = first_readers;
      if (writers > gg_tb_pkg::rd_most_writers) gg_tb_pkg::rd_most_writers = writers;
      if (qm_bm_disc_valid === 1'b1 && bm_qm_disc_ready === 1'b1 && qm_bm_disc.cell_cnt != 0)
        gg_tb_pkg::rd_walks++;
    end
  end

endmodule

// The gate-level stand-in has no buffer unit to bind to
`ifndef GG_GATE_LEVEL
bind gg_bm gg_tb_bm_probe #(
    .NUM_SRC(NUM_SRC)
) u_tb_bm_probe (
    .clk             (clk),
    .rst_n           (rst_n),
    .bm_init_done    (bm_init_done),
    .rx_bm_wr_req    (rx_bm_wr_req),
    .bm_rx_wr_gnt    (bm_rx_wr_gnt),
    .tx_bm_rd_req    (tx_bm_rd_req),
    .tx_bm_rd        (tx_bm_rd),
    .bm_tx_rd_gnt    (bm_tx_rd_gnt),
    .qm_bm_disc_valid(qm_bm_disc_valid),
    .bm_qm_disc_ready(bm_qm_disc_ready),
    .qm_bm_disc      (qm_bm_disc)
);
`endif
