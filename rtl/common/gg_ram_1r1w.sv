// One-read one-write RAM wrapper, one cycle read latency. A read of the
// address written in the same cycle returns the old data. Arrays up to 4,096
// bits are flops; larger ones are tiled from ASAP7 1R1W register files.
module gg_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  localparam int FLOP_LIMIT = 4096;
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 7;
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end
  end else begin : g_macros
    logic [2**ROW_W-1:0][COLS*TILE_WIDTH-1:0] row_rdata;
    logic [COLS*TILE_WIDTH-1:0] wr_data_padded;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row_q;

    assign wr_data_padded = (COLS * TILE_WIDTH)'(wr_data);
    if (ROWS > 1) begin : g_row_sel
      assign rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);
      assign wr_row = ROW_W'(wr_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    // Rows past the last tile read as zero, so every row select is in range
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_spare_row
      assign row_rdata[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_row == ROW_W'(row))),
            .raddr_in (TILE_ADDR_W'(rd_addr)),
            .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_row == ROW_W'(row))),
            .waddr_in (TILE_ADDR_W'(wr_addr)),
            .wdata_in (wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end

    assign rd_data = WIDTH'(row_rdata[rd_row_q]);
  end

endmodule
