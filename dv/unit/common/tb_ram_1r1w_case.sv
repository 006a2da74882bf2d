// One one-read one-write wrapper against a reference array, with half the
// addresses drawn from the lines on either side of each macro tile edge
module tb_ram_1r1w_case #(
    parameter int DEPTH  = 4096,
    parameter int WIDTH  = 12,
    parameter int PACK   = 4,
    parameter int CYCLES = 20000,
    parameter int SEED   = 1
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks,
    output int   edge_checks
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int TILE_WORDS = 128 * PACK;

  logic rd_en;
  logic wr_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] rd_data;
  logic [WIDTH-1:0] wr_data;

  logic [WIDTH-1:0] ref_mem[DEPTH];
  bit valid[DEPTH];
  int edges[$];
  bit at_edge[int];
  int pack_errors = 0;
  logic [WIDTH-1:0] expected;
  logic check;
  logic check_edge;

  gg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] pick_address(bit at_edge);
    if (at_edge) begin
      return ADDR_W'(edges[$urandom_range(edges.size()-1)]);
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction


  initial begin
    int seed;
    seed = $urandom(SEED);
    done = 1'b0;
    errors = 0;
    checks = 0;
    edge_checks = 0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    check = 1'b0;
    check_edge = 1'b0;

    // Every word of the first and last two lines of each tile
    for (int tile = 0; tile < DEPTH; tile += TILE_WORDS) begin
      for (int offset = 0; offset < TILE_WORDS && tile + offset < DEPTH; offset += PACK) begin
        if (offset < 2 * PACK || offset >= TILE_WORDS - 2 * PACK) begin
          for (int slot = 0; slot < PACK && tile + offset + slot < DEPTH; slot++) begin
            edges.push_back(tile + offset + slot);
            at_edge[tile+offset+slot] = 1'b1;
          end
        end
      end
    end
    edges.push_back(DEPTH - 1);
    at_edge[DEPTH-1] = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (check) begin
        checks++;
        edge_checks += check_edge;
        if (rd_data !== expected) begin
          errors++;
          $error("%0dx%0d: read %0d got %h expected %h", DEPTH, WIDTH, rd_addr, rd_data, expected);
        end
      end

      // Reads often hit the word written in the same cycle or its line
      wr_en   = $urandom_range(3) != 0;
      wr_addr = pick_address($urandom_range(1));
      wr_data = random_word();
      rd_en   = $urandom_range(3) != 0;
      case ($urandom_range(
          3
      ))
        0: rd_addr = wr_addr;
        1: rd_addr = ADDR_W'((int'(wr_addr) ^ 1) % DEPTH);
        default: rd_addr = pick_address($urandom_range(1));
      endcase

      check = rd_en && valid[rd_addr];
      check_edge = check && at_edge.exists(int'(rd_addr));
      expected = ref_mem[rd_addr];
      if (wr_en) begin
        ref_mem[wr_addr] = wr_data;
        valid[wr_addr]   = 1'b1;
      end
    end
    errors += pack_errors;
    done = 1'b1;
  end

  // Packing factor chosen by the wrapper for this size
  if (DEPTH * WIDTH > 4096) begin : g_pack_check
    initial begin
      if (u_ram.g_macros.PACK != PACK) begin
        pack_errors = 1;
        $error("%0dx%0d: packs %0d words a row, expected %0d", DEPTH, WIDTH, u_ram.g_macros.PACK,
               PACK);
      end
    end
  end

endmodule
