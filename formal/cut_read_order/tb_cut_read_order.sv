// Cut-through read order properties under random timing
module tb_cut_read_order;
  import gg_pkg::*;

  localparam int NUM_READERS = 2;
  localparam int CYCLES = 30000;
  localparam int MIN_FRAMES = 500;

  logic clk = 1'b0;
  logic alloc_go;
  logic frame_go;
  logic write_go;
  logic write_last;
  logic [WORD_CNT_W-1:0] last_words;
  gg_word_t write_data;
  logic disc_go;
  logic [NUM_READERS-1:0] read_go;
  logic [NUM_READERS-1:0] read_urgent;

  always #5 clk = ~clk;

  formal_bm_cut #(
      .NUM_READERS(NUM_READERS),
      .DATA_W     (WORD_W)
  ) u_harness (
      .clk        (clk),
      .alloc_go   (alloc_go),
      .frame_go   (frame_go),
      .write_go   (write_go),
      .write_last (write_last),
      .last_words (last_words),
      .write_data (write_data),
      .disc_go    (disc_go),
      .read_go    (read_go),
      .read_urgent(read_urgent)
  );

  // Phases. Readers run ahead of the writer, so they wait on the frontier, or lag behind it.
  int unsigned write_load;
  int unsigned read_load;

  function automatic gg_word_t random_word();
    gg_word_t word;
    for (int i = 0; i < WORD_W / 32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word;
  endfunction

  // A new frame starts only once every reader has taken the one before, so every copy is read
  // and every cell comes back
  task automatic drive();
    logic caught_up;
    caught_up = 1'b1;
    for (int r = 0; r < NUM_READERS; r++) begin
      if (u_harness.read_frame_q[r] != u_harness.frame_q) begin
        caught_up = 1'b0;
      end
      read_go[r] = $urandom_range(99) < read_load;
      read_urgent[r] = $urandom_range(1);
    end
    alloc_go = $urandom_range(3) != 0;
    frame_go = caught_up && $urandom_range(3) == 0;
    write_go = $urandom_range(99) < write_load;
    write_last = $urandom_range(3) == 0;
    last_words = WORD_CNT_W'($urandom_range(NUM_BANKS, 1));
    write_data = random_word();
    disc_go = $urandom_range(1);
  endtask

  int frames;

  always @(posedge clk) begin
    if (u_harness.frame_start) begin
      frames++;
    end
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    alloc_go = 1'b0;
    frame_go = 1'b0;
    write_go = 1'b0;
    write_last = 1'b0;
    last_words = '0;
    write_data = '0;
    disc_go = 1'b0;
    read_go = '0;
    read_urgent = '0;
    write_load = 50;
    read_load = 50;
    wait (u_harness.bm_init_done);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        write_load = $urandom_range(100, 20);
        read_load  = $urandom_range(100, 20);
      end
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    $display("frames %0d", frames);
    if (frames < MIN_FRAMES) begin
      $error("only %0d frames in %0d cycles", frames, CYCLES);
    end
    if (u_harness.report_covers() != 0) begin
      $error("a cover point was never hit");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (CYCLES + 10000));
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
