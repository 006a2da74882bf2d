// Cell buffer unit testbench against its own buffer model
module tb_bm;
  import gg_pkg::*;
  import bm_model_pkg::*;

  parameter int NUM_PORTS = 13;
  parameter logic [MAX_PORTS-1:0] PMAC_PORTS = '0;
  parameter int NUM_CELLS = 4096;
  parameter bit EN_CUT = 1'b1;

  localparam int NUM_SRC = NUM_PORTS + gg_pmac_count(PMAC_PORTS);

  function automatic int port_of(int source);
    return source < NUM_PORTS ? source : gg_pmac_port(PMAC_PORTS, source - NUM_PORTS);
  endfunction

  localparam int INIT_CYCLES = gg_init_cycles(NUM_CELLS);

  logic clk;
  logic rst_n;
  logic bm_init_done;
  logic csr_dcmd_valid;
  gg_cmd_t csr_dcmd;
  gg_rsp_t bm_csr_rsp;
  logic [NUM_SRC-1:0] rx_bm_alloc_req;
  logic [NUM_SRC-1:0] bm_rx_alloc_gnt;
  logic [NUM_SRC-1:0] bm_rx_alloc_ok;
  gg_cell_t [NUM_SRC-1:0] bm_rx_alloc_cell;
  logic [NUM_SRC-1:0] rx_bm_wr_req;
  gg_wr_req_t [NUM_SRC-1:0] rx_bm_wr;
  logic [NUM_SRC-1:0] bm_rx_wr_gnt;
  gg_word_t [NUM_SRC-1:0] rx_bm_wr_data;
  logic [NUM_SRC-1:0] tx_bm_rd_req;
  gg_rd_req_t [NUM_SRC-1:0] tx_bm_rd;
  logic [NUM_SRC-1:0] bm_tx_rd_gnt;
  logic [NUM_SRC-1:0] bm_tx_rd_valid;
  gg_word_t [NUM_SRC-1:0] bm_tx_rd_data;
  logic [NUM_SRC-1:0] bm_tx_link_valid;
  gg_cell_t [NUM_SRC-1:0] bm_tx_link;
  logic qm_bm_disc_valid;
  logic bm_qm_disc_ready;
  gg_disc_t qm_bm_disc;
  logic [CELL_W:0] bm_qm_free_cells;

  gg_bm #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SRC   (NUM_SRC),
      .PMAC_PORTS(PMAC_PORTS),
      .NUM_CELLS (NUM_CELLS),
      .EN_CUT    (EN_CUT)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .bm_init_done    (bm_init_done),
      .csr_dcmd_valid  (csr_dcmd_valid),
      .csr_dcmd        (csr_dcmd),
      .bm_csr_rsp      (bm_csr_rsp),
      .rx_bm_alloc_req (rx_bm_alloc_req),
      .bm_rx_alloc_gnt (bm_rx_alloc_gnt),
      .bm_rx_alloc_ok  (bm_rx_alloc_ok),
      .bm_rx_alloc_cell(bm_rx_alloc_cell),
      .rx_bm_wr_req    (rx_bm_wr_req),
      .rx_bm_wr        (rx_bm_wr),
      .bm_rx_wr_gnt    (bm_rx_wr_gnt),
      .rx_bm_wr_data   (rx_bm_wr_data),
      .tx_bm_rd_req    (tx_bm_rd_req),
      .tx_bm_rd        (tx_bm_rd),
      .bm_tx_rd_gnt    (bm_tx_rd_gnt),
      .bm_tx_rd_valid  (bm_tx_rd_valid),
      .bm_tx_rd_data   (bm_tx_rd_data),
      .bm_tx_link_valid(bm_tx_link_valid),
      .bm_tx_link      (bm_tx_link),
      .qm_bm_disc_valid(qm_bm_disc_valid),
      .bm_qm_disc_ready(bm_qm_disc_ready),
      .qm_bm_disc      (qm_bm_disc),
      .bm_qm_free_cells(bm_qm_free_cells)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // A stored frame and a copy of it queued for one transmit port
  class frame_rec;
    int in_port;
    int cells[$];
    int words[$];
    int copies;
    bit cut;
  endclass

  typedef struct {
    frame_rec frame;
    int copies;
  } copy_t;

  typedef struct {
    gg_disc_t disc;
    int cells[$];
  } disc_t;

  bm_model model;

  // Knobs of the running phase, in percent unless named otherwise
  int frame_rate;
  int max_cells;
  int drop_rate;
  int flush_rate;
  int multicast_rate;
  int tx_idle;
  int rx_idle;
  bit tx_pause;
  bit align_starts;
  bit generate_frames;
  int csr_rate;
  int urgent_rate;
  int urgent_write_rate;
  int tx_gap;
  int sweep_port;

  // Waits in the bounded class, from the first eligible cycle to the grant
  localparam int URGENT_BOUND = gg_urgent_read_bound(gg_bounded_sources(NUM_PORTS, NUM_SRC, EN_CUT));
  bit urgent_eligible[NUM_SRC];
  int urgent_wait[NUM_SRC];
  int urgent_wait_max;
  int urgent_grants;
  bit urgent_write_eligible[NUM_SRC];
  int urgent_write_wait[NUM_SRC];
  int urgent_write_wait_max;
  int urgent_write_grants;

  // Receive agents
  bit rx_active[NUM_SRC];
  int rx_planned[NUM_SRC];
  int rx_cells[NUM_SRC][$];
  int rx_words[NUM_SRC][$];
  int rx_written[NUM_SRC];
  bit rx_refused[NUM_SRC];
  gg_word_t rx_plan[NUM_SRC][WORDS_PER_CELL];
  gg_word_t rx_sched[NUM_SRC][longint];

  // Dispatch, transmit and walker queues
  frame_rec stored[$];
  longint stored_at[$];
  copy_t tx_queue[NUM_SRC][$];
  bit tx_busy[NUM_SRC];
  copy_t tx_cur[NUM_SRC];
  int tx_index[NUM_SRC];
  longint tx_next_at[NUM_SRC];
  disc_t disc_queue[$];

  // Sweep of all cells at the end
  int sweep_given;
  int sweep_refused;
  bit sweep_alloc;

  bm_in_t drv;
  longint cycle;
  longint watchdog;
  int errors;
  int frames_done;
  int frames_refused;

  function automatic bm_in_t no_requests();
    bm_in_t none;
    none.alloc_req = '0;
    none.wr_req = '0;
    none.rd_req = '0;
    for (int p = 0; p < MAXP; p++) begin
      none.wr[p] = '0;
      none.rd[p] = '0;
      for (int k = 0; k < WORDS_PER_CELL; k++) none.wr_words[p][k] = '0;
    end
    none.disc_valid = 1'b0;
    none.disc = '0;
    none.csr_valid = 1'b0;
    none.csr = '0;
    return none;
  endfunction

  function automatic gg_word_t random_word();
    return {8{$urandom}};
  endfunction

  function automatic void release_frame(int p);
    frame_rec f = new();
    f.in_port = port_of(p);
    f.cells = rx_cells[p];
    f.words = rx_words[p];
    f.cut = rx_refused[p] && f.cells.size() < rx_planned[p];
    while (f.words.size() > f.cells.size()) void'(f.words.pop_back());
    stored.push_back(f);
    stored_at.push_back(cycle + 2);
    if (rx_refused[p]) frames_refused++;
    frames_done++;
    rx_active[p] = 0;
  endfunction

  // A frame is either dropped, or read by its copies, some of them flushed
  function automatic void dispatch(frame_rec f, bit dropped);
    int read_ports[$];
    int flushed = 0;
    int copies;
    disc_t d;

    if (f.cells.size() == 0) begin
      if ($urandom_range(1)) begin
        d.disc = '0;
        d.disc.head_cell = gg_cell_t'($urandom);
        d.disc.in_port = gg_port_t'(f.in_port);
        disc_queue.push_back(d);
      end
      return;
    end

    if (!dropped) begin
      int wanted = $urandom_range(99) < multicast_rate ? $urandom_range(2, NUM_SRC) : 1;
      int order[$];
      for (int p = 0; p < NUM_SRC; p++) order.push_back(p);
      order.shuffle();
      for (int i = 0; i < wanted; i++) read_ports.push_back(order[i]);
      while ($urandom_range(99) < flush_rate && flushed < 2) flushed++;
    end else begin
      flushed = 1;
    end
    copies = read_ports.size() + flushed;
    model.frame_stored(f.cells, copies, read_ports.size(), flushed);
    f.copies = copies;

    foreach (read_ports[i]) begin
      copy_t c;
      c.frame = f;
      c.copies = (copies == 1 && $urandom_range(1)) ? 0 : copies;
      tx_queue[read_ports[i]].push_back(c);
    end
    for (int i = 0; i < flushed; i++) begin
      d.disc.head_cell = gg_cell_t'(f.cells[0]);
      d.disc.cell_cnt = 8'(f.cells.size());
      d.disc.copies = 5'((copies == 1 && $urandom_range(1)) ? 0 : copies);
      d.disc.in_port = gg_port_t'(f.in_port);
      d.cells = f.cells;
      disc_queue.push_back(d);
    end
  endfunction

  // Agents react to this cycle's answers and plan the next cycle
  function automatic void agents(bm_out_t out);
    bm_in_t next;

    // Allocation answers
    for (int p = 0; p < NUM_SRC; p++) begin
      if (out.alloc_gnt[p] === 1'b1) begin
        if (sweep_alloc) begin
          if (out.alloc_ok[p] === 1'b1) begin
            int cells[$];
            disc_t d;
            cells.push_back(int'(out.alloc_cell[p]));
            sweep_given++;
            model.frame_stored(cells, 1, 0, 1);
            d.disc = '0;
            d.disc.head_cell = out.alloc_cell[p];
            d.disc.cell_cnt = 1;
            d.disc.copies = 1;
            d.disc.in_port = gg_port_t'(port_of(p));
            d.cells = cells;
            disc_queue.push_back(d);
          end else begin
            sweep_refused++;
          end
        end else if (out.alloc_ok[p] === 1'b1) begin
          rx_cells[p].push_back(int'(out.alloc_cell[p]));
        end else begin
          rx_refused[p] = 1;
        end
      end
    end

    // Write grants start the words in the next cycle
    for (int p = 0; p < NUM_SRC; p++) begin
      if (out.wr_gnt[p] === 1'b1 && drv.wr_req[p]) begin
        for (int k = 0; k < int'(drv.wr[p].words); k++) rx_sched[p][cycle+1+k] = drv.wr_words[p][k];
        rx_written[p]++;
        for (int k = 0; k < WORDS_PER_CELL; k++) rx_plan[p][k] = random_word();
      end
      if (rx_active[p] && rx_written[p] == rx_cells[p].size() &&
          (rx_refused[p] || rx_written[p] == rx_planned[p]))
        release_frame(p);
    end

    // Urgent waits. The spacing window of the source's last read is not part of the wait.
    for (int p = 0; p < NUM_SRC; p++) begin
      if (urgent_eligible[p]) begin
        if (out.rd_gnt[p] === 1'b1) begin
          urgent_grants++;
          if (urgent_wait[p] > urgent_wait_max) urgent_wait_max = urgent_wait[p];
          urgent_wait[p] = 0;
        end else begin
          urgent_wait[p]++;
        end
      end else begin
        urgent_wait[p] = 0;
      end
    end

    for (int p = 0; p < NUM_SRC; p++) begin
      if (urgent_write_eligible[p]) begin
        if (out.wr_gnt[p] === 1'b1) begin
          urgent_write_grants++;
          if (urgent_write_wait[p] > urgent_write_wait_max)
            urgent_write_wait_max = urgent_write_wait[p];
          urgent_write_wait[p] = 0;
        end else begin
          urgent_write_wait[p]++;
        end
      end else begin
        urgent_write_wait[p] = 0;
      end
    end

    // Read grants move each copy on
    for (int p = 0; p < NUM_SRC; p++) begin
      if (out.rd_gnt[p] === 1'b1 && tx_busy[p]) begin
        if (tx_gap > 0) tx_next_at[p] = (cycle / tx_gap + 1) * tx_gap;
        tx_index[p]++;
        if (tx_index[p] == tx_cur[p].frame.cells.size()) tx_busy[p] = 0;
      end
    end

    if (drv.disc_valid && out.disc_ready === 1'b1) void'(disc_queue.pop_front());

    // Dispatch stored frames
    while (stored.size() > 0 && stored_at[0] <= cycle) begin
      frame_rec f = stored.pop_front();
      void'(stored_at.pop_front());
      dispatch(f, f.cut || $urandom_range(99) < drop_rate);
    end

    // Plan the next cycle
    next = no_requests();
    for (int p = 0; p < NUM_SRC; p++) begin
      if (!rx_active[p] && generate_frames && !sweep_alloc && $urandom_range(99) < frame_rate) begin
        rx_active[p] = 1;
        rx_planned[p] = $urandom_range(1, max_cells);
        rx_cells[p].delete();
        rx_words[p].delete();
        for (int i = 0; i < rx_planned[p]; i++)
          rx_words[p].push_back(i + 1 == rx_planned[p] ? $urandom_range(1, 4) : 4);
        rx_written[p] = 0;
        rx_refused[p] = 0;
      end
      if (rx_active[p] && !rx_refused[p] && rx_cells[p].size() < rx_planned[p] &&
          rx_cells[p].size() < rx_written[p] + 2 && $urandom_range(99) >= rx_idle)
        next.alloc_req[p] = 1'b1;
      if (sweep_alloc && (port_of(p) == sweep_port || p == (sweep_port + 1) % NUM_PORTS))
        next.alloc_req[p] = 1'b1;
      // A cell is written once its successor is known: the next cell, a refusal or the end
      if (rx_active[p] && rx_written[p] < rx_cells[p].size() &&
          (rx_written[p] + 1 < rx_cells[p].size() || rx_written[p] + 1 == rx_planned[p] ||
           rx_refused[p]) && $urandom_range(99) >= rx_idle) begin
        int i = rx_written[p];
        next.wr_req[p] = 1'b1;
        next.wr[p].cell_index = gg_cell_t'(rx_cells[p][i]);
        next.wr[p].link_en = i + 1 < rx_cells[p].size();
        next.wr[p].next_cell = i + 1 < rx_cells[p].size() ? gg_cell_t'(rx_cells[p][i+1]) :
            gg_cell_t'($urandom);
        next.wr[p].urgent = $urandom_range(99) < urgent_write_rate;
        next.wr[p].words = 3'(rx_words[p][i]);
        for (int k = 0; k < WORDS_PER_CELL; k++) next.wr_words[p][k] = rx_plan[p][k];
      end else begin
        next.wr[p] = gg_wr_req_t'({$urandom, $urandom});
        next.wr[p].words = 3'($urandom_range(1, 4));
      end

      if (!tx_busy[p] && tx_queue[p].size() > 0 && !tx_pause) begin
        tx_cur[p] = tx_queue[p].pop_front();
        tx_busy[p] = 1;
        tx_index[p] = 0;
      end
      if (tx_busy[p] && cycle + 1 >= tx_next_at[p] &&
          (align_starts || $urandom_range(99) >= tx_idle)) begin
        int i = tx_index[p];
        next.rd_req[p] = 1'b1;
        next.rd[p].cell_index = gg_cell_t'(tx_cur[p].frame.cells[i]);
        next.rd[p].first = i == 0;
        next.rd[p].urgent = $urandom_range(99) < urgent_rate;
        next.rd[p].words = 3'(tx_cur[p].frame.words[i]);
        next.rd[p].copies = 5'(tx_cur[p].copies);
        next.rd[p].in_port = gg_port_t'(tx_cur[p].frame.in_port);
      end else begin
        next.rd[p] = gg_rd_req_t'({$urandom, $urandom});
        next.rd[p].words = 3'($urandom_range(1, 4));
      end
    end

    if (disc_queue.size() > 0 && !sweep_alloc && $urandom_range(3) != 0) begin
      next.disc_valid = 1'b1;
      next.disc = disc_queue[0].disc;
    end else begin
      next.disc = gg_disc_t'({$urandom, $urandom});
    end

    if ($urandom_range(999) < csr_rate) begin
      next.csr_valid = 1'b1;
      next.csr.op = gg_cmd_op_e'($urandom_range(1));
      next.csr.table_id = $urandom_range(7) != 0 ? TBL_BM_ADMIT : TBL_QM_ADMIT;
      next.csr.index = 16'($urandom_range(NUM_PORTS + 2));
      next.csr.data = {8{$urandom}};
      next.csr.data[13:0] = 14'($urandom_range(40));
      next.csr.data[19:16] = 4'($urandom_range(4));
    end else begin
      next.csr = '0;
      next.csr.index = 16'($urandom);
    end
    drv = next;
  endfunction

  // Admission table write from the test sequence
  bit csr_force;
  gg_cmd_t csr_forced;

  task automatic admit(int port, int reserve, int share_shift);
    @(posedge clk);
    csr_forced = '0;
    csr_forced.op = CMD_WRITE;
    csr_forced.table_id = TBL_BM_ADMIT;
    csr_forced.index = 16'(port);
    csr_forced.data[13:0] = 14'(reserve);
    csr_forced.data[19:16] = 4'(share_shift);
    csr_force = 1;
    @(posedge clk);
    while (csr_force) @(posedge clk);
  endtask

  // Main cycle loop
  always @(posedge clk) begin
    bm_out_t out;
    if (!rst_n) begin
      cycle <= 0;
      drv = no_requests();
      rx_bm_alloc_req <= '0;
      rx_bm_wr_req <= '0;
      tx_bm_rd_req <= '0;
      qm_bm_disc_valid <= 1'b0;
      csr_dcmd_valid <= 1'b0;
    end else begin
      out.init_done = bm_init_done;
      out.alloc_gnt = MAXP'(bm_rx_alloc_gnt);
      out.alloc_ok = MAXP'(bm_rx_alloc_ok);
      out.wr_gnt = MAXP'(bm_rx_wr_gnt);
      out.rd_gnt = MAXP'(bm_tx_rd_gnt);
      out.rd_valid = MAXP'(bm_tx_rd_valid);
      out.link_valid = MAXP'(bm_tx_link_valid);
      for (int p = 0; p < MAXP; p++) begin
        out.alloc_cell[p] = p < NUM_SRC ? bm_rx_alloc_cell[p] : '0;
        out.rd_data[p] = p < NUM_SRC ? bm_tx_rd_data[p] : '0;
        out.link[p] = p < NUM_SRC ? bm_tx_link[p] : '0;
      end
      out.disc_ready = bm_qm_disc_ready;
      out.free_cells = bm_qm_free_cells;
      out.rsp = bm_csr_rsp;

      for (int p = 0; p < NUM_SRC; p++) begin
        urgent_eligible[p] = drv.rd_req[p] && drv.rd[p].urgent && !drv.rd[p].first &&
            out.init_done === 1'b1 && cycle >= model.rd_free_at[p];
        urgent_write_eligible[p] = drv.wr_req[p] && drv.wr[p].urgent &&
            model.bounded_writer(p) && out.init_done === 1'b1 && cycle >= model.wr_free_at[p];
      end
      model.step(cycle, drv, out, cycle >= INIT_CYCLES);
      agents(out);
      if (csr_force) begin
        drv.csr_valid = 1'b1;
        drv.csr = csr_forced;
        csr_force = 0;
      end

      // Drive the next cycle
      for (int p = 0; p < NUM_SRC; p++) begin
        rx_bm_alloc_req[p] <= drv.alloc_req[p];
        rx_bm_wr_req[p] <= drv.wr_req[p];
        rx_bm_wr[p] <= drv.wr[p];
        tx_bm_rd_req[p] <= drv.rd_req[p];
        tx_bm_rd[p] <= drv.rd[p];
        if (rx_sched[p].exists(cycle + 1)) begin
          rx_bm_wr_data[p] <= rx_sched[p][cycle+1];
          rx_sched[p].delete(cycle + 1);
        end else begin
          rx_bm_wr_data[p] <= random_word();
        end
      end
      qm_bm_disc_valid <= drv.disc_valid;
      qm_bm_disc <= drv.disc;
      csr_dcmd_valid <= drv.csr_valid;
      csr_dcmd <= drv.csr;
      cycle <= cycle + 1;
      if (cycle > watchdog) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic bit quiet();
    bit busy = stored.size() != 0 || disc_queue.size() != 0 || model.walker_busy ||
        model.pending();
    for (int p = 0; p < NUM_SRC; p++)
      busy |= rx_active[p] || tx_busy[p] || tx_queue[p].size() != 0;
    return !busy;
  endfunction

  // Reset in mid-traffic drops every frame, and the model starts over
  task automatic mid_reset();
    generate_frames = 0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int p = 0; p < NUM_SRC; p++) begin
      rx_active[p] = 0;
      rx_cells[p].delete();
      rx_sched[p].delete();
      tx_busy[p] = 0;
      tx_queue[p].delete();
    end
    stored.delete();
    stored_at.delete();
    disc_queue.delete();
    csr_force = 0;
    model.reset();
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    expect_empty("after a reset");
  endtask

  task automatic drain();
    generate_frames = 0;
    tx_pause = 0;
    for (int n = 0; !quiet(); n++) begin
      if (n == 200_000) begin
        $display("stuck: stored %0d discards %0d walker %b pending %b", stored.size(),
                 disc_queue.size(), model.walker_busy, model.pending());
        for (int p = 0; p < NUM_SRC; p++)
          $display("  source %0d: rx %b cells %0d written %0d planned %0d refused %b tx %b queue %0d",
                   p, rx_active[p], rx_cells[p].size(), rx_written[p], rx_planned[p],
                   rx_refused[p], tx_busy[p], tx_queue[p].size());
        $fatal(1, "drain did not finish");
      end
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic run_phase(int cycles);
    generate_frames = 1;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic defaults();
    frame_rate = 10;
    max_cells = 6;
    drop_rate = 5;
    flush_rate = 5;
    multicast_rate = 20;
    tx_idle = 10;
    rx_idle = 10;
    tx_pause = 0;
    align_starts = 0;
    csr_rate = 0;
    urgent_rate = 20;
    urgent_write_rate = 20;
    tx_gap = 0;
  endtask

  task automatic expect_empty(string when);
    errors++;
    if (model.held_count() != 0)
      $error("%s: %0d cells still held in the model", when, model.held_count());
    else if (int'(bm_qm_free_cells) != NUM_CELLS)
      $error("%s: free cells %0d, expected %0d", when, bm_qm_free_cells, NUM_CELLS);
    else errors--;
  endtask

  // Every cell is handed out exactly once, then refused, then freed again
  task automatic sweep_all();
    defaults();
    admit(sweep_port, NUM_CELLS > 16383 ? 16383 : NUM_CELLS, 0);
    for (int p = 0; p < NUM_PORTS; p++) if (p != sweep_port) admit(p, 0, 0);
    repeat (3) @(posedge clk);
    sweep_given = 0;
    sweep_refused = 0;
    sweep_alloc = 1;
    for (int n = 0; sweep_given < NUM_CELLS; n++) begin
      if (n == 20 * NUM_CELLS) begin
        $display("sweep stuck: given %0d refused %0d free cells %0d", sweep_given, sweep_refused,
                 bm_qm_free_cells);
        $fatal(1, "sweep did not finish");
      end
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    sweep_alloc = 0;
    if (sweep_given != NUM_CELLS || int'(bm_qm_free_cells) != 0) begin
      errors++;
      $error("sweep: %0d cells given, free cells %0d", sweep_given, bm_qm_free_cells);
    end
    if (sweep_refused < 20) begin
      errors++;
      $error("sweep: only %0d refusals", sweep_refused);
    end
    drain();
    expect_empty("after the sweep");
    for (int p = 0; p < NUM_PORTS; p++) admit(p, 16, 1);
  endtask

  initial begin
    bit do_directed;
    bit do_random;
    bit do_reset;
    bit do_worst;
    int phases;
    int worst_cycles;

    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3_000_000;
    if (!$value$plusargs("phases=%d", phases)) phases = 8;
    do_directed = $test$plusargs("directed");
    do_random = $test$plusargs("random");
    do_reset = $test$plusargs("midreset");
    do_worst = $test$plusargs("worst");
    if (!$value$plusargs("worst_cycles=%d", worst_cycles)) worst_cycles = 20000;

    model = new(NUM_PORTS, PMAC_PORTS, NUM_CELLS, EN_CUT);
    model.trace = $test$plusargs("trace");
    defaults();
    generate_frames = 0;
    sweep_alloc = 0;
    csr_force = 0;
    sweep_port = 0;
    errors = 0;
    drv = no_requests();
    for (int p = 0; p < NUM_SRC; p++)
      for (int k = 0; k < WORDS_PER_CELL; k++) rx_plan[p][k] = random_word();
    rst_n = 1'b0;
    rx_bm_alloc_req = '0;
    rx_bm_wr_req = '0;
    tx_bm_rd_req = '0;
    qm_bm_disc_valid = 1'b0;
    csr_dcmd_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Receive ports fetch cells during initialization
    repeat (50) @(posedge clk);
    if (do_directed) generate_frames = 1;
    wait (bm_init_done);
    repeat (200) @(posedge clk);

    if (do_directed) begin
      // Multicast copies that start together read each cell in adjacent cycles
      drain();
      frame_rate = 3;
      multicast_rate = 100;
      align_starts = 1;
      tx_idle = 0;
      flush_rate = 30;
      run_phase(3000);
      drain();

      $display("cycle %0d: flood", cycle);
      // One port floods while the transmit side stalls
      defaults();
      admit(3, 4, 2);
      frame_rate = 60;
      max_cells = 40;
      tx_pause = 1;
      run_phase(4000);
      drain();
      expect_empty("after the flood");

      $display("cycle %0d: table traffic", cycle);
      // Table reads and writes mixed with traffic
      defaults();
      csr_rate = 50;
      run_phase(5000);
      drain();
      for (int p = 0; p < NUM_PORTS; p++) admit(p, 16, 1);
    end

    if (do_worst) begin
      // Every source writes and reads at once, every continuing read is urgent, and
      // short multicast frames keep first reads pending on every source
      $display("cycle %0d: worst urgent wait", cycle);
      drain();
      defaults();
      frame_rate = 100;
      rx_idle = 0;
      tx_idle = 0;
      max_cells = 12;
      multicast_rate = 100;
      drop_rate = 20;
      flush_rate = 40;
      align_starts = 1;
      urgent_rate = 100;
      urgent_write_rate = 100;
      tx_gap = 24;
      tx_pause = 1;
      run_phase(3000);
      tx_pause = 0;
      urgent_wait_max = 0;
      urgent_grants = 0;
      urgent_write_wait_max = 0;
      urgent_write_grants = 0;
      run_phase(worst_cycles);
      drain();
      $display("urgent reads %0d, longest wait %0d cycles, bound %0d", urgent_grants,
               urgent_wait_max, URGENT_BOUND);
      $display("urgent writes %0d, longest wait %0d cycles", urgent_write_grants,
               urgent_write_wait_max);
      if (urgent_wait_max > URGENT_BOUND || urgent_write_wait_max > URGENT_BOUND) begin
        errors++;
        $error("bounded class waited %0d (read) and %0d (write) cycles, bound %0d",
               urgent_wait_max, urgent_write_wait_max, URGENT_BOUND);
      end
      if (urgent_grants < 1000) begin
        errors++;
        $error("only %0d urgent reads", urgent_grants);
      end
      if (EN_CUT && urgent_write_grants < 1000) begin
        errors++;
        $error("only %0d urgent writes", urgent_write_grants);
      end
      for (int p = 0; p < NUM_PORTS; p++) admit(p, 16, 1);
    end

    if (do_reset) begin
      defaults();
      frame_rate = 30;
      run_phase(3000);
      mid_reset();
      run_phase(3000);
      drain();
    end

    if (do_random) begin
      for (int n = 0; n < phases; n++) begin
        defaults();
        frame_rate = $urandom_range(2, 40);
        max_cells = $urandom_range(1, 20);
        drop_rate = $urandom_range(0, 30);
        flush_rate = $urandom_range(0, 30);
        multicast_rate = $urandom_range(0, 60);
        tx_idle = $urandom_range(0, 60);
        rx_idle = $urandom_range(0, 40);
        tx_pause = $urandom_range(3) == 0;
        align_starts = $urandom_range(3) == 0;
        csr_rate = $urandom_range(0, 30);
        urgent_rate = $urandom_range(0, 100);
        urgent_write_rate = $urandom_range(0, 100);
        run_phase($urandom_range(2000, 12000));
        if ($urandom_range(1)) drain();
      end
      drain();
      for (int p = 0; p < NUM_PORTS; p++) admit(p, 16, 1);
    end

    drain();
    expect_empty("after traffic");
    $display("cycle %0d: sweep", cycle);
    sweep_port = $urandom_range(NUM_PORTS - 1);
    sweep_all();

    $display("frames %0d (%0d cut short by a refusal), allocations %0d, refusals %0d (%0d exact)",
             frames_done, frames_refused, model.allocs, model.refusals, model.refusal_exact);
    $display("write ops %0d, read ops %0d, frees %0d, discards %0d, adjacent reads %0d",
             model.writes, model.reads, model.frees, model.walker_requests,
             model.adjacent_reads);
    $display("priority cases %0d, urgent reads ahead of a first read %0d, walker ops ahead of a request %0d, ambiguous admissions %0d, checks %0d",
             model.priority_cases, model.urgent_cases, model.walker_due_grants, model.ambiguous,
             model.checks);
    if ((do_random || do_worst) && model.urgent_cases == 0) begin
      errors++;
      $error("no urgent read went ahead of a first read");
    end
    if (model.reads == 0 || model.writes == 0 || model.walker_requests == 0 ||
        model.refusals == 0 || model.priority_cases == 0 || model.walker_due_grants == 0) begin
      errors++;
      $error("scenario exercised too little");
    end
    if (do_directed && model.adjacent_reads == 0) begin
      errors++;
      $error("no adjacent reads of one cell");
    end
    errors += model.errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
