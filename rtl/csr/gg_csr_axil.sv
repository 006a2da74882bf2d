// Registered AXI4-Lite slave front end with one read in flight. Write addresses
// and data each wait in a two-entry buffer, or pass straight through when the
// write can be performed in its handshake cycle. Every ready comes from flops,
// so no input reaches an output in the same cycle. A read waits until the
// writes that were complete at its AR handshake have been performed.
module gg_csr_axil
  import gg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [CSR_DATA_W-1:0] s_axil_wdata,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [CSR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    output logic [CSR_ADDR_W-1:0] wr_addr,
    input  logic                  wr_hold,
    input  logic                  wr_error,
    output logic                  wr_en,
    output logic [CSR_DATA_W-1:0] wr_data,

    output logic                  rd_en,
    output logic [CSR_ADDR_W-1:0] rd_addr,
    input  logic [CSR_DATA_W-1:0] rd_data,
    input  logic                  rd_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int BUFFER_DEPTH = 2;
  localparam int COUNT_W = $clog2(BUFFER_DEPTH + 1);

  // Address and data buffers
  logic                  aw_fire;
  logic                  aw_push;
  logic                  aw_pop;
  logic                  aw_full;
  logic                  aw_empty;
  logic [CSR_ADDR_W-1:0] aw_head;
  logic [   COUNT_W-1:0] aw_count;
  logic                  w_fire;
  logic                  w_push;
  logic                  w_pop;
  logic                  w_full;
  logic                  w_empty;
  logic [CSR_DATA_W-1:0] w_head;
  logic [   COUNT_W-1:0] w_count;
  logic                  bvalid_q;
  logic [           1:0] bresp_q;

  assign s_axil_awready = init_done && !aw_full;
  assign s_axil_wready = init_done && !w_full;
  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;

  gg_fifo #(
      .WIDTH(CSR_ADDR_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_push),
      .push_data(s_axil_awaddr),
      .full     (aw_full),
      .pop      (aw_pop),
      .pop_data (aw_head),
      .empty    (aw_empty),
      .count    (aw_count)
  );

  gg_fifo #(
      .WIDTH(CSR_DATA_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (w_push),
      .push_data(s_axil_wdata),
      .full     (w_full),
      .pop      (w_pop),
      .pop_data (w_head),
      .empty    (w_empty),
      .count    (w_count)
  );

  // Perform the oldest complete write
  assign wr_addr = aw_empty ? s_axil_awaddr : aw_head;
  assign wr_data = w_empty ? s_axil_wdata : w_head;
  assign wr_en = (!aw_empty || aw_fire) && (!w_empty || w_fire) &&
      (!bvalid_q || s_axil_bready) && !wr_hold;

  assign aw_pop = wr_en && !aw_empty;
  assign w_pop = wr_en && !w_empty;
  assign aw_push = aw_fire && !(wr_en && aw_empty);
  assign w_push = w_fire && !(wr_en && w_empty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RESP_OKAY;
    end else if (wr_en) begin
      bvalid_q <= 1'b1;
      bresp_q  <= wr_error ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axil_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = bresp_q;

  // Writes complete at the end of this cycle and not yet performed
  logic [COUNT_W-1:0] aw_count_next;
  logic [COUNT_W-1:0] w_count_next;
  logic [COUNT_W-1:0] writes_waiting;

  assign aw_count_next  = aw_count + COUNT_W'(aw_push) - COUNT_W'(aw_pop);
  assign w_count_next   = w_count + COUNT_W'(w_push) - COUNT_W'(w_pop);
  assign writes_waiting = (aw_count_next < w_count_next) ? aw_count_next : w_count_next;

  // Read channel
  logic                  ar_fire;
  logic                  rd_busy_q;
  logic                  rd_pending_q;
  logic [   COUNT_W-1:0] rd_wait_q;
  logic [CSR_ADDR_W-1:0] rd_addr_q;
  logic                  rd_data_en_q;
  logic                  rvalid_q;
  logic [CSR_DATA_W-1:0] rdata_q;
  logic [           1:0] rresp_q;

  assign s_axil_arready = init_done && !rd_busy_q;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign rd_en = rd_pending_q && rd_wait_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q    <= 1'b0;
      rd_pending_q <= 1'b0;
      rd_wait_q    <= '0;
      rd_addr_q    <= '0;
      rd_data_en_q <= 1'b0;
      rvalid_q     <= 1'b0;
      rdata_q      <= '0;
      rresp_q      <= RESP_OKAY;
    end else begin
      rd_data_en_q <= rd_en;
      if (ar_fire) begin
        rd_busy_q    <= 1'b1;
        rd_pending_q <= 1'b1;
        rd_wait_q    <= writes_waiting;
        rd_addr_q    <= s_axil_araddr;
      end else begin
        if (rvalid_q && s_axil_rready) begin
          rd_busy_q <= 1'b0;
        end
        if (rd_en) begin
          rd_pending_q <= 1'b0;
        end else if (rd_pending_q && wr_en) begin
          rd_wait_q <= rd_wait_q - 1'b1;
        end
      end
      if (rd_data_en_q) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rd_data;
        rresp_q  <= rd_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign rd_addr = rd_addr_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = rresp_q;

endmodule
