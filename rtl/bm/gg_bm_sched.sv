// Cell op scheduler: request eligibility, walker share, class priority and round-robin
module gg_bm_sched
  import gg_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_SRC = NUM_PORTS,
    parameter bit EN_CUT = 1'b1,
    parameter int WALKER_WAIT = 6,
    localparam int SIDX_W = $clog2(NUM_SRC),
    localparam int NUM_BOUNDED = gg_bounded_sources(NUM_PORTS, NUM_SRC, EN_CUT),
    localparam int BIDX_W = $clog2(NUM_BOUNDED)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     init_done,
    input  logic       [NUM_SRC-1:0] rx_bm_wr_req,
    input  gg_wr_req_t [NUM_SRC-1:0] rx_bm_wr,
    output logic       [NUM_SRC-1:0] bm_rx_wr_gnt,
    input  logic       [NUM_SRC-1:0] tx_bm_rd_req,
    input  gg_rd_req_t [NUM_SRC-1:0] tx_bm_rd,
    output logic       [NUM_SRC-1:0] bm_tx_rd_gnt,
    input  logic                     walker_req,
    output logic                     sel_write,
    output logic                     sel_read,
    output logic                     sel_disc,
    output logic       [ SIDX_W-1:0] write_source,
    output logic       [ SIDX_W-1:0] read_source,
    output gg_wr_req_t               write_sel,
    output gg_rd_req_t               read_sel
);

  // Eligible requests
  logic [NUM_SRC-1:0][WORD_CNT_W-1:0] wr_busy_q;
  logic [NUM_SRC-1:0] read_gnt;
  logic [NUM_SRC-1:0][WORD_CNT_W-1:0] rd_busy_q;
  logic [NUM_SRC-1:0] urgent_req;
  logic [NUM_SRC-1:0] urgent_write_req;
  logic [NUM_SRC-1:0] first_req;
  logic [NUM_SRC-1:0] other_req;
  logic [NUM_SRC-1:0] write_req;
  logic [NUM_BOUNDED-1:0] bounded_req;
  logic [NUM_BOUNDED-1:0] bounded_gnt;
  logic [BIDX_W-1:0] bounded_index;
  logic unused_index;
  logic [NUM_SRC-1:0] urgent_gnt;
  logic [NUM_SRC-1:0] urgent_write_gnt;
  logic [NUM_SRC-1:0] first_gnt;
  logic [NUM_SRC-1:0] other_gnt;
  logic [NUM_SRC-1:0] write_gnt;
  logic [SIDX_W-1:0] urgent_port;
  logic [SIDX_W-1:0] urgent_write_port;
  logic [SIDX_W-1:0] other_write_port;
  logic [SIDX_W-1:0] first_port;
  logic [SIDX_W-1:0] other_port;
  logic bounded_any;
  logic bounded_write;
  logic urgent_any;
  logic first_any;
  logic other_any;
  logic write_any;
  logic sel_urgent;
  logic sel_urgent_write;
  logic sel_first;
  logic sel_other;
  logic sel_other_write;
  logic turn_write_q;
  logic [$clog2(WALKER_WAIT+1)-1:0] walker_age_q;
  logic walker_due;
  logic slot_open;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      urgent_req[s] = init_done && tx_bm_rd_req[s] && !tx_bm_rd[s].first && tx_bm_rd[s].urgent &&
          rd_busy_q[s] == '0;
      first_req[s] = init_done && tx_bm_rd_req[s] && tx_bm_rd[s].first && rd_busy_q[s] == '0;
      other_req[s] = init_done && tx_bm_rd_req[s] && !tx_bm_rd[s].first && !tx_bm_rd[s].urgent &&
          rd_busy_q[s] == '0;
      // Only the eMAC writers of the network ports are bounded sources
      urgent_write_req[s] = EN_CUT && s < NUM_PORTS - 1 && init_done && rx_bm_wr_req[s] &&
          rx_bm_wr[s].urgent && wr_busy_q[s] == '0;
      write_req[s] = init_done && rx_bm_wr_req[s] && !urgent_write_req[s] && wr_busy_q[s] == '0;
    end
  end

  // Bounded class: urgent reads are sources 0 to NUM_SRC - 1 and urgent writes of port p are
  // source NUM_SRC + p, all under one pointer
  always_comb begin
    bounded_req = '0;
    for (int b = 0; b < NUM_BOUNDED; b++) begin
      if (b < NUM_SRC) begin
        bounded_req[b] = urgent_req[b];
      end else begin
        bounded_req[b] = urgent_write_req[b-NUM_SRC];
      end
    end
  end

  gg_rr_arb #(
      .N(NUM_BOUNDED)
  ) u_urgent_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (bounded_req),
      .advance  (sel_urgent || sel_urgent_write),
      .gnt      (bounded_gnt),
      .gnt_index(bounded_index),
      .gnt_valid(bounded_any)
  );

  always_comb begin
    urgent_gnt = '0;
    urgent_write_gnt = '0;
    for (int b = 0; b < NUM_BOUNDED; b++) begin
      if (b < NUM_SRC) begin
        urgent_gnt[b] = bounded_gnt[b];
      end else begin
        urgent_write_gnt[b-NUM_SRC] = bounded_gnt[b];
      end
    end
    urgent_port = '0;
    urgent_write_port = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (urgent_gnt[s]) begin
        urgent_port = SIDX_W'(s);
      end
      if (urgent_write_gnt[s]) begin
        urgent_write_port = SIDX_W'(s);
      end
    end
  end

  assign urgent_any = bounded_any;
  assign unused_index = ^bounded_index;
  assign bounded_write = urgent_write_gnt != '0;

  gg_rr_arb #(
      .N(NUM_SRC)
  ) u_first_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (first_req),
      .advance  (sel_first),
      .gnt      (first_gnt),
      .gnt_index(first_port),
      .gnt_valid(first_any)
  );

  gg_rr_arb #(
      .N(NUM_SRC)
  ) u_other_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (other_req),
      .advance  (sel_other),
      .gnt      (other_gnt),
      .gnt_index(other_port),
      .gnt_valid(other_any)
  );

  gg_rr_arb #(
      .N(NUM_SRC)
  ) u_write_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (write_req),
      .advance  (sel_other_write),
      .gnt      (write_gnt),
      .gnt_index(other_write_port),
      .gnt_valid(write_any)
  );

  // Walker share
  // A walker request that has waited WALKER_WAIT cycles takes the next slot ahead of every
  // class. Cell ops need at most 0.61 of the slots, so this share costs no port its line rate.
  assign walker_due = walker_req && walker_age_q == ($clog2(WALKER_WAIT + 1))'(WALKER_WAIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_age_q <= '0;
    end else if (sel_disc) begin
      walker_age_q <= '0;
    end else if (walker_req) begin
      walker_age_q <= walker_age_q + 1'b1;
    end
  end

  // Class priority
  // The bounded class goes ahead of first reads, so a frame in progress keeps its FIFO fed and
  // a cut-through frame keeps ahead of its readers. It leaves the write turn alone, and each
  // class keeps its own round-robin pointer.
  assign slot_open = !walker_due;
  assign sel_read = sel_urgent || sel_first || sel_other;
  assign sel_write = sel_urgent_write || sel_other_write;
  assign sel_urgent = slot_open && urgent_any && !bounded_write;
  assign sel_urgent_write = slot_open && urgent_any && bounded_write;
  assign sel_first = slot_open && !urgent_any && first_any;
  assign sel_other_write = slot_open && !urgent_any && !first_any && write_any &&
      (!other_any || turn_write_q);
  assign sel_other = slot_open && !urgent_any && !first_any && other_any &&
      (!write_any || !turn_write_q);
  assign sel_disc = walker_due ||
      (!urgent_any && !first_any && !write_any && !other_any && walker_req);

  assign read_gnt = (sel_urgent ? urgent_gnt : '0) | (sel_first ? first_gnt : '0) |
      (sel_other ? other_gnt : '0);
  assign bm_rx_wr_gnt = (sel_urgent_write ? urgent_write_gnt : '0) |
      (sel_other_write ? write_gnt : '0);
  assign bm_tx_rd_gnt = read_gnt;

  function automatic logic [WORD_CNT_W-1:0] busy_of(logic [WORD_CNT_W-1:0] words);
    return (words == '0) ? '0 : words - 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_write_q <= 1'b1;
      wr_busy_q <= '0;
      rd_busy_q <= '0;
    end else begin
      if (sel_other_write) begin
        turn_write_q <= 1'b0;
      end else if (sel_other) begin
        turn_write_q <= 1'b1;
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (bm_rx_wr_gnt[s]) begin
          wr_busy_q[s] <= busy_of(rx_bm_wr[s].words);
        end else if (wr_busy_q[s] != '0) begin
          wr_busy_q[s] <= wr_busy_q[s] - 1'b1;
        end
        if (bm_tx_rd_gnt[s]) begin
          rd_busy_q[s] <= busy_of(tx_bm_rd[s].words);
        end else if (rd_busy_q[s] != '0) begin
          rd_busy_q[s] <= rd_busy_q[s] - 1'b1;
        end
      end
    end
  end

  // Fields of the granted requests

  assign read_source = sel_urgent ? urgent_port : (sel_first ? first_port : other_port);
  assign write_source = sel_urgent_write ? urgent_write_port : other_write_port;

  always_comb begin
    write_sel = '0;
    read_sel  = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      write_sel = write_sel | (bm_rx_wr_gnt[s] ? rx_bm_wr[s] : '0);
      read_sel  = read_sel | (read_gnt[s] ? tx_bm_rd[s] : '0);
    end
  end

endmodule
