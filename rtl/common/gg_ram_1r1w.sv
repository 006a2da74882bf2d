// One-read one-write RAM wrapper, one cycle read latency. A read of the
// address written in the same cycle returns the old data. Arrays up to 4,096
// bits are flops. Larger ones are tiled from ASAP7 1R1W register files, with a
// power of two words packed into each macro row and written under the
// per-bit mask, which leaves the other words of the row untouched.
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
  localparam int MAX_PACK_LOG2 = 3;

  // Macros needed with 2^pack_log2 words in each row
  function automatic int macro_count(int pack_log2);
    int lines;
    lines = (DEPTH + (1 << pack_log2) - 1) >> pack_log2;
    return ((lines + TILE_DEPTH - 1) / TILE_DEPTH) *
        (((WIDTH << pack_log2) + TILE_WIDTH - 1) / TILE_WIDTH);
  endfunction

  // Fewest macros wins, and the smaller packing on a tie
  function automatic int best_pack_log2();
    int best;
    best = 0;
    for (int pack_log2 = 1; pack_log2 <= MAX_PACK_LOG2; pack_log2++) begin
      if (macro_count(pack_log2) < macro_count(best)) begin
        best = pack_log2;
      end
    end
    return best;
  endfunction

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
    localparam int PACK_LOG2 = best_pack_log2();
    localparam int PACK = 1 << PACK_LOG2;
    localparam int LINES = (DEPTH + PACK - 1) >> PACK_LOG2;
    localparam int LINE_W = (LINES > 1) ? $clog2(LINES) : 1;
    localparam int ROWS = (LINES + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (PACK * WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int SLOT_W = (PACK_LOG2 > 0) ? PACK_LOG2 : 1;
    localparam int BANK_W = COLS * TILE_WIDTH;

    logic [2**ROW_W-1:0][BANK_W-1:0] row_rdata;
    logic [BANK_W-1:0] line_rdata;
    logic [BANK_W-1:0] wr_line_data;
    logic [ROWS-1:0][BANK_W-1:0] wr_row_mask;
    logic [LINE_W-1:0] rd_line;
    logic [LINE_W-1:0] wr_line;
    logic [SLOT_W-1:0] rd_slot;
    logic [SLOT_W-1:0] wr_slot;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [SLOT_W-1:0] rd_slot_q;

    // Address split: word slot in the line, line in the tile, tile row
    if (PACK_LOG2 > 0) begin : g_slots
      assign rd_slot = rd_addr[PACK_LOG2-1:0];
      assign wr_slot = wr_addr[PACK_LOG2-1:0];
    end else begin : g_one_slot
      assign rd_slot = '0;
      assign wr_slot = '0;
    end

    assign rd_line = LINE_W'(rd_addr >> PACK_LOG2);
    assign wr_line = LINE_W'(wr_addr >> PACK_LOG2);

    if (ROWS > 1) begin : g_row_sel
      assign rd_row = ROW_W'(rd_line >> TILE_ADDR_W);
      assign wr_row = ROW_W'(wr_line >> TILE_ADDR_W);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // Write data in every slot
    always_comb begin
      wr_line_data = '0;
      for (int slot = 0; slot < PACK; slot++) begin
        wr_line_data[slot*WIDTH+:WIDTH] = wr_data;
      end
    end

    // A packed array decodes the mask of each tile row from the row and the
    // slot together, so each mask net stays within one tile row. Decoded from
    // the slot alone, one net reached the mask pins of every row, and layout
    // left that net unbuffered once it reached a few hundred pins. An
    // unpacked array keeps its mask tied high.
    always_comb begin
      wr_row_mask = '0;
      for (int row = 0; row < ROWS; row++) begin
        for (int slot = 0; slot < PACK; slot++) begin
          if ((PACK == 1 || wr_row == ROW_W'(row)) && wr_slot == SLOT_W'(slot)) begin
            wr_row_mask[row][slot*WIDTH+:WIDTH] = '1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q  <= rd_row;
        rd_slot_q <= rd_slot;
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
            .raddr_in (TILE_ADDR_W'(rd_line)),
            .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_row == ROW_W'(row))),
            .waddr_in (TILE_ADDR_W'(wr_line)),
            .wdata_in (wr_line_data[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (wr_row_mask[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Word of the line read last
    assign line_rdata = row_rdata[rd_row_q];

    always_comb begin
      rd_data = '0;
      for (int slot = 0; slot < PACK; slot++) begin
        if (rd_slot_q == SLOT_W'(slot)) begin
          rd_data = line_rdata[slot*WIDTH+:WIDTH];
        end
      end
    end
  end

endmodule
