// Queue entry free list: a never-used counter, then a RAM FIFO of returned entries
module gg_qm_freelist
  import gg_pkg::*;
  import gg_qm_pkg::*;
#(
    parameter int POOL = 8192
) (
    input logic clk,
    input logic rst_n,

    output logic      alloc_avail,
    output qm_entry_t alloc_entry,
    input  logic      alloc_take,

    input logic      free_valid,
    // Entries above the pool size are always zero in smaller builds
    /* verilator lint_off UNUSEDSIGNAL */
    input qm_entry_t free_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [ENTRY_W:0] free_count
);

  localparam int ADDR_W = $clog2(POOL);
  localparam int CNT_W = ADDR_W + 1;
  localparam int BUF_DEPTH = 2;

  logic [CNT_W-1:0] never_used_q;
  logic [ADDR_W-1:0] wr_ptr_q;
  logic [ADDR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] ram_count_q;
  logic read_inflight_q;
  logic [ADDR_W-1:0] ram_rd_data;

  qm_entry_t buf_q[BUF_DEPTH];
  logic [1:0] buf_count_q;

  logic from_buf;
  logic from_never;
  logic take_buf;
  logic read_issue;
  logic [1:0] buf_count_after_take;
  logic [CNT_W-1:0] free_unread;

  // Allocation source
  assign from_buf = buf_count_q != '0;
  assign from_never = !from_buf && never_used_q != CNT_W'(POOL);
  assign alloc_avail = from_buf || from_never;
  assign alloc_entry = from_buf ? buf_q[0] : qm_entry_t'(never_used_q);
  assign take_buf = alloc_take && from_buf;
  assign buf_count_after_take = buf_count_q - {1'b0, take_buf};

  // Keep the prefetch buffer full, counting the read in flight
  assign read_issue = ram_count_q != '0 &&
      (buf_count_after_take + {1'b0, read_inflight_q}) < 2'(BUF_DEPTH);

  gg_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (read_issue),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data),
      .wr_en  (free_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(free_entry[ADDR_W-1:0])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      never_used_q    <= '0;
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      ram_count_q     <= '0;
      read_inflight_q <= 1'b0;
    end else begin
      if (alloc_take && from_never) begin
        never_used_q <= never_used_q + 1'b1;
      end
      if (free_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (free_valid != read_issue) begin
        ram_count_q <= free_valid ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      read_inflight_q <= read_issue;
    end
  end

  // Prefetch buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_count_q <= '0;
    end else begin
      buf_count_q <= buf_count_after_take + {1'b0, read_inflight_q};
    end
  end

  always_ff @(posedge clk) begin
    if (take_buf) begin
      buf_q[0] <= (buf_count_q == 2'd2) ? buf_q[1] : qm_entry_t'(ram_rd_data);
      if (read_inflight_q && buf_count_q == 2'd2) begin
        buf_q[1] <= qm_entry_t'(ram_rd_data);
      end
    end else if (read_inflight_q) begin
      if (buf_count_q == '0) begin
        buf_q[0] <= qm_entry_t'(ram_rd_data);
      end else begin
        buf_q[1] <= qm_entry_t'(ram_rd_data);
      end
    end
  end

  assign free_unread = CNT_W'(POOL) - never_used_q + ram_count_q;
  assign free_count = (ENTRY_W + 1)'(free_unread) + (ENTRY_W + 1)'({1'b0, read_inflight_q} + buf_count_q);

endmodule
