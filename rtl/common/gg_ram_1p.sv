// One-port RAM wrapper, one cycle read latency. Arrays up to 4,096 bits are
// flops; larger ones are tiled from ASAP7 one-port macros.
module gg_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int FLOP_LIMIT = 4096;

  // Macro choice: wide words, deep narrow words, everything else
  localparam int MACRO_WIDE = 0;
  localparam int MACRO_DEEP = 1;
  localparam int MACRO_SMALL = 2;
  localparam int MACRO = (WIDTH >= 128) ? MACRO_WIDE : (DEPTH >= 2048) ? MACRO_DEEP : MACRO_SMALL;
  localparam int TILE_DEPTH = (MACRO == MACRO_WIDE) ? 256 : (MACRO == MACRO_DEEP) ? 2048 : 256;
  localparam int TILE_WIDTH = (MACRO == MACRO_WIDE) ? 256 : (MACRO == MACRO_DEEP) ? 39 : 64;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem_q[addr] <= wdata;
        end else begin
          rdata <= mem_q[addr];
        end
      end
    end
  end else begin : g_macros
    logic [2**ROW_W-1:0][COLS*TILE_WIDTH-1:0] row_rdata;
    logic [COLS*TILE_WIDTH-1:0] wdata_padded;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_q;

    assign wdata_padded = (COLS * TILE_WIDTH)'(wdata);
    assign tile_addr = TILE_ADDR_W'(addr);
    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_W'(addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // Read row select, held between reads like the macro outputs
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_sel_q <= row_sel;
      end
    end

    // Rows past the last tile read as zero, so every row select is in range
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_spare_row
      assign row_rdata[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic tile_ce;
        assign tile_ce = en && (row_sel == ROW_W'(row));
        gg_ram_1p_tile #(
            .MACRO (MACRO),
            .ADDR_W(TILE_ADDR_W),
            .WIDTH (TILE_WIDTH)
        ) u_tile (
            .clk  (clk),
            .ce   (tile_ce),
            .we   (we),
            .addr (tile_addr),
            .wdata(wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]),
            .rdata(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign rdata = WIDTH'(row_rdata[row_sel_q]);
  end

endmodule
