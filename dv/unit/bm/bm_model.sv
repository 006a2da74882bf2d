// Cell buffer reference model and cycle checker for the buffer unit testbench
package bm_model_pkg;
  import gg_pkg::*;

  localparam int MAXP = MAX_PORTS + MAX_PMAC;
  localparam int WALKER_WAIT = 6;

  // What the testbench drove and what the buffer answered in one cycle
  typedef struct {
    logic [MAXP-1:0] alloc_req;
    logic [MAXP-1:0] wr_req;
    gg_wr_req_t wr[MAXP];
    gg_word_t wr_words[MAXP][WORDS_PER_CELL];
    logic [MAXP-1:0] rd_req;
    gg_rd_req_t rd[MAXP];
    logic disc_valid;
    gg_disc_t disc;
    logic csr_valid;
    gg_cmd_t csr;
  } bm_in_t;

  typedef struct {
    logic init_done;
    logic [MAXP-1:0] alloc_gnt;
    logic [MAXP-1:0] alloc_ok;
    gg_cell_t alloc_cell[MAXP];
    logic [MAXP-1:0] wr_gnt;
    logic [MAXP-1:0] rd_gnt;
    logic [MAXP-1:0] rd_valid;
    gg_word_t rd_data[MAXP];
    logic [MAXP-1:0] link_valid;
    gg_cell_t link[MAXP];
    logic disc_ready;
    logic [CELL_W:0] free_cells;
    gg_rsp_t rsp;
  } bm_out_t;

  class bm_model;
    int num_ports;
    int num_src;
    int num_bounded;
    bit en_cut;
    int port_of[];
    int num_cells;
    int init_cycles;
    int errors;
    int checks;
    bit trace;

    // Admission table and counters. The exact values leave out frees whose
    // time depends on when the walker ran; those cells sit in maybe_free.
    int reserve[];
    int shift[];
    bit csr_held_valid;
    gg_cmd_t csr_held;
    int free_exact;
    int use_exact[];
    int limit_min[];
    int limit_max[];
    int due_free[longint][$];
    int settling;
    int settling_of[];
    int due_alloc[longint][$];

    // Cells
    bit held[];
    int owner[];
    int gen[];
    int need[];
    int reads_total[];
    int reads_done[];
    int last_read[];
    int walker_total[];
    int walker_accepted[];
    int walker_done[];
    bit maybe_free[int];
    bit floating_free[int];
    int never_used;
    int known_fifo[$];
    gg_word_t data[];
    bit data_known[];
    gg_cell_t link[];
    bit link_known[];

    // Arbitration
    int ptr_alloc;
    int ptr_bounded;
    int ptr_first;
    int ptr_write;
    int ptr_read;
    bit turn_read;
    longint wr_free_at[];
    longint rd_free_at[];

    // Walker
    bit walker_busy;
    longint walker_accept;
    int walker_count;
    int walker_left;
    longint walker_req_at;
    longint walker_last_grant;
    int walker_age;
    int walker_due_grants;
    int walker_cells[$];
    int walker_gens[$];
    bit ready_seen;

    // Expected read words and links by cycle and source
    gg_word_t exp_data[longint];
    bit exp_link_known[longint];
    gg_cell_t exp_link[longint];
    gg_rsp_t exp_rsp[longint];

    // Statistics
    int allocs;
    int refusals;
    int refusal_exact;
    int ambiguous;
    int writes;
    int reads;
    int frees;
    int walker_requests;
    int priority_cases;
    int urgent_cases;
    int urgent_writes;
    int adjacent_reads;
    longint last_read_cycle[int];

    // Sources NUM_PORTS and up are the pMAC interfaces of the ports in pmac_ports, ascending
    function new(int num_ports, logic [MAX_PORTS-1:0] pmac_ports, int num_cells, bit en_cut);
      this.num_ports = num_ports;
      this.en_cut = en_cut;
      this.num_cells = num_cells;
      num_src = num_ports;
      port_of = new[num_ports + MAX_PMAC];
      for (int p = 0; p < num_ports; p++) port_of[p] = p;
      for (int p = 0; p < num_ports; p++) begin
        if (pmac_ports[p]) begin
          port_of[num_src] = p;
          num_src++;
        end
      end
      num_bounded = gg_bounded_sources(num_ports, num_src, en_cut);
      init_cycles = gg_init_cycles(num_cells);
      reserve = new[num_ports];
      shift = new[num_ports];
      use_exact = new[num_ports];
      settling_of = new[num_ports];
      limit_min = new[num_ports];
      limit_max = new[num_ports];
      wr_free_at = new[num_src];
      rd_free_at = new[num_src];
      held = new[num_cells];
      owner = new[num_cells];
      gen = new[num_cells];
      need = new[num_cells];
      reads_total = new[num_cells];
      reads_done = new[num_cells];
      last_read = new[num_cells];
      walker_total = new[num_cells];
      walker_accepted = new[num_cells];
      walker_done = new[num_cells];
      data = new[num_cells * WORDS_PER_CELL];
      data_known = new[num_cells * WORDS_PER_CELL];
      link = new[num_cells];
      link_known = new[num_cells];
      reset();
    endfunction

    function void reset();
      foreach (reserve[p]) begin
        reserve[p] = 16;
        shift[p] = 1;
        use_exact[p] = 0;
        settling_of[p] = 0;
      end
      foreach (wr_free_at[s]) begin
        wr_free_at[s] = 0;
        rd_free_at[s] = 0;
      end
      free_exact = num_cells;
      settling = 0;
      csr_held_valid = 0;
      foreach (held[x]) begin
        held[x] = 0;
        gen[x] = 0;
        link_known[x] = 0;
      end
      foreach (data_known[k]) data_known[k] = 0;
      due_free.delete();
      due_alloc.delete();
      maybe_free.delete();
      floating_free.delete();
      known_fifo.delete();
      exp_data.delete();
      exp_link.delete();
      exp_link_known.delete();
      exp_rsp.delete();
      never_used = 0;
      ptr_alloc = num_src - 1;
      ptr_bounded = num_bounded - 1;
      ptr_first = num_src - 1;
      ptr_write = num_src - 1;
      ptr_read = num_src - 1;
      turn_read = 0;
      walker_busy = 0;
      walker_left = 0;
      walker_age = 0;
      ready_seen = 0;
      update_limits();
    endfunction

    function void fail(string message);
      errors++;
      $error("%s", message);
    endfunction

    // Round-robin pick: the sources above the last grant first, then from zero
    function int pick(logic [MAXP-1:0] mask, int last);
      for (int i = 1; i <= num_src; i++) begin
        int p = (last + i) % num_src;
        if (mask[p]) return p;
      end
      return -1;
    endfunction

    // The bounded class numbers urgent reads 0 to num_src - 1 and the urgent write of port p
    // num_src + p
    function int pick_bounded(logic [63:0] mask, int last);
      for (int i = 1; i <= num_bounded; i++) begin
        int b = (last + i) % num_bounded;
        if (mask[b]) return b;
      end
      return -1;
    endfunction

    function bit bounded_writer(int source);
      return en_cut && source < num_ports - 1;
    endfunction

    // Walker frees that may already show: undecided ones and settled ones not yet due
    function int maybe_count();
      return maybe_free.num() + settling;
    endfunction

    function int maybe_of(int port);
      int n = settling_of[port];
      foreach (maybe_free[x]) if (owner[x] == port) n++;
      return n;
    endfunction

    function int unused_reserve(bit with_maybe);
      int v = 0;
      for (int q = 0; q < num_ports; q++) begin
        int u = use_exact[q] - (with_maybe ? maybe_of(q) : 0);
        if (reserve[q] > u) v += reserve[q] - u;
      end
      return v;
    endfunction

    function void update_limits();
      int f_min = free_exact;
      int f_max = free_exact + maybe_count();
      int s_min = f_min - unused_reserve(0);
      int s_max = f_max - unused_reserve(1);
      if (s_min < 0) s_min = 0;
      if (s_max < 0) s_max = 0;
      for (int p = 0; p < num_ports; p++) begin
        limit_min[p] = reserve[p] + (s_min >> shift[p]);
        limit_max[p] = reserve[p] + (s_max >> shift[p]);
      end
    endfunction

    // Frame bookkeeping from the testbench: copies read and copies flushed
    function void frame_stored(int cells[$], int copies, int read_copies, int flushed);
      foreach (cells[i]) begin
        int x = cells[i];
        need[x] = copies == 0 ? 1 : copies;
        reads_total[x] = read_copies;
        reads_done[x] = 0;
        walker_total[x] = flushed;
        walker_accepted[x] = 0;
        walker_done[x] = 0;
        last_read[x] = -1;
      end
    endfunction

    function void check_maybe(int x);
      if (held[x] && walker_done[x] < walker_total[x] && reads_done[x] == reads_total[x] &&
          walker_accepted[x] == walker_total[x])
        maybe_free[x] = 1;
    endfunction

    function void free_now(int x, longint visible, bit walker);
      held[x] = 0;
      due_free[visible].push_back(walker ? owner[x] + MAXP : owner[x]);
      if (walker) begin
        settling++;
        settling_of[owner[x]]++;
      end
      frees++;
    endfunction

    function void count_op(int x, longint cycle);
      reads_done[x]++;
      last_read[x] = int'(cycle);
      if (walker_done[x] == walker_total[x]) begin
        if (reads_done[x] + walker_done[x] == need[x]) begin
          free_now(x, cycle + 4, 0);
          known_fifo.push_back(x);
        end
      end else begin
        check_maybe(x);
      end
    endfunction

    function void walker_finished(longint cycle);
      foreach (walker_cells[i]) begin
        int x = walker_cells[i];
        if (gen[x] != walker_gens[i] || !held[x]) continue;
        walker_done[x]++;
        if (walker_done[x] == walker_total[x] && reads_done[x] + walker_done[x] == need[x]) begin
          longint visible = cycle + 3;
          if (last_read[x] + 4 > visible) visible = last_read[x] + 4;
          maybe_free.delete(x);
          floating_free[x] = 1;
          free_now(x, visible, 1);
        end
      end
      walker_busy = 0;
    endfunction

    function bit given(int p, bit with_maybe);
      int f = free_exact + (with_maybe ? maybe_count() : 0);
      int u = use_exact[p] - (with_maybe ? maybe_of(p) : 0);
      int l = with_maybe ? limit_max[p] : limit_min[p];
      return f > 0 && u < l;
    endfunction

    function void take_cell(int p, int x, longint cycle);
      if (x < 0 || x >= num_cells) begin
        fail($sformatf("cycle %0d: port %0d given cell %0d out of range", cycle, p, x));
        return;
      end
      if (never_used < num_cells) begin
        if (x != never_used)
          fail($sformatf("cycle %0d: port %0d given cell %0d, expected never-used cell %0d", cycle,
                         p, x, never_used));
        never_used++;
      end else if (known_fifo.size() > 0 && x == known_fifo[0]) begin
        void'(known_fifo.pop_front());
      end else if (floating_free.exists(x)) begin
        floating_free.delete(x);
      end else if (maybe_free.exists(x)) begin
        maybe_free.delete(x);
        held[x] = 0;
        free_exact++;
        use_exact[owner[x]]--;
        frees++;
      end else begin
        fail($sformatf("cycle %0d: port %0d given cell %0d, expected %s", cycle, p, x,
                       known_fifo.size() ? $sformatf("cell %0d", known_fifo[0]) :
                       "no cell from the free list"));
      end
      if (held[x]) fail($sformatf("cycle %0d: cell %0d given while held", cycle, x));
      foreach (known_fifo[i]) begin
        if (known_fifo[i] == x) begin
          known_fifo.delete(i);
          break;
        end
      end
      held[x] = 1;
      owner[x] = p;
      gen[x]++;
      need[x] = 1;
      reads_total[x] = 0;
      reads_done[x] = 0;
      walker_total[x] = 0;
      walker_accepted[x] = 0;
      walker_done[x] = 0;
      due_alloc[cycle+1].push_back(p);
      allocs++;
    endfunction

    function void step(longint cycle, bm_in_t in, bm_out_t out, bit init_expected);
      logic [63:0] bounded_mask;
      logic [MAXP-1:0] first_mask;
      logic [MAXP-1:0] write_mask;
      logic [MAXP-1:0] read_mask;
      logic [MAXP-1:0] exp_wr;
      logic [MAXP-1:0] exp_rd;
      int winner;
      bit give_min;
      bit give_max;
      bit op_ready;
      bit walker_req;
      bit walker_gnt;

      // Counters as they stand at the start of this cycle
      if (due_alloc.exists(cycle)) begin
        for (int i = 0; i < due_alloc[cycle].size(); i++) begin
          free_exact--;
          use_exact[due_alloc[cycle][i]]++;
        end
        due_alloc.delete(cycle);
      end
      if (due_free.exists(cycle)) begin
        for (int i = 0; i < due_free[cycle].size(); i++) begin
          int p = due_free[cycle][i];
          if (p >= MAXP) begin
            p -= MAXP;
            settling--;
            settling_of[p]--;
          end
          free_exact++;
          use_exact[p]--;
        end
        due_free.delete(cycle);
      end

      checks++;
      if (out.init_done !== init_expected)
        fail($sformatf("cycle %0d: init done %b, expected %b", cycle, out.init_done, init_expected));
      if (trace) $display("%0d: F %0d exact %0d maybe %0d ready %b disc %b cnt %0d alloc %b ok %b rd %b", cycle, out.free_cells, free_exact, maybe_count(), out.disc_ready, in.disc_valid, in.disc.cell_cnt, out.alloc_gnt, out.alloc_ok, out.rd_gnt);
      if (int'(out.free_cells) < free_exact || int'(out.free_cells) > free_exact + maybe_count())
        fail($sformatf("cycle %0d: free cells %0d, expected %0d (up to %0d walker frees pending)",
                       cycle, out.free_cells, free_exact, maybe_count()));

      // Allocation
      winner = pick(in.alloc_req, ptr_alloc);
      if (winner < 0) begin
        if (out.alloc_gnt != 0) fail($sformatf("cycle %0d: allocation grant without request", cycle));
      end else begin
        int port = port_of[winner];
        give_min = given(port, 0);
        give_max = given(port, 1);
        if (out.alloc_gnt == 0) begin
          if (!give_max || free_exact + maybe_count() > 3)
            fail($sformatf("cycle %0d: allocation of source %0d not answered", cycle, winner));
        end else if (out.alloc_gnt != (MAXP'(1) << winner)) begin
          fail($sformatf("cycle %0d: allocation grant %b, expected source %0d", cycle,
                         out.alloc_gnt, winner));
        end else begin
          if (give_min != give_max) ambiguous++;
          if (out.alloc_ok[winner] === 1'b1 && !give_max)
            fail($sformatf("cycle %0d: source %0d given a cell, expected refusal (F %0d U %0d L %0d)",
                           cycle, winner, free_exact, use_exact[port], limit_max[port]));
          else if (out.alloc_ok[winner] !== 1'b1 && give_min)
            fail($sformatf("cycle %0d: source %0d refused, expected a cell (F %0d U %0d L %0d)",
                           cycle, winner, free_exact, use_exact[port], limit_min[port]));
          if (out.alloc_ok[winner] === 1'b1) take_cell(port, int'(out.alloc_cell[winner]), cycle);
          else begin
            refusals++;
            if (give_min == give_max) refusal_exact++;
          end
          ptr_alloc = winner;
        end
      end

      // Op arbitration
      bounded_mask = '0;
      first_mask = '0;
      write_mask = '0;
      read_mask = '0;
      for (int p = 0; p < num_src; p++) begin
        if (in.rd_req[p] && cycle >= rd_free_at[p]) begin
          if (in.rd[p].first) first_mask[p] = 1'b1;
          else if (in.rd[p].urgent) bounded_mask[p] = 1'b1;
          else read_mask[p] = 1'b1;
        end
        if (in.wr_req[p] && cycle >= wr_free_at[p]) begin
          if (in.wr[p].urgent && bounded_writer(p)) bounded_mask[num_src+p] = 1'b1;
          else write_mask[p] = 1'b1;
        end
      end
      exp_wr = '0;
      exp_rd = '0;
      op_ready = init_expected;
      walker_req = walker_busy && walker_left > 0 && cycle >= walker_req_at;
      walker_gnt = 0;
      if (op_ready && walker_req && walker_age == WALKER_WAIT) begin
        walker_gnt = 1;
        if (bounded_mask != 0 || first_mask != 0 || write_mask != 0 || read_mask != 0)
          walker_due_grants++;
      end else if (op_ready && bounded_mask != 0) begin
        int b = pick_bounded(bounded_mask, ptr_bounded);
        ptr_bounded = b;
        if (b < num_src) exp_rd[b] = 1'b1;
        else begin
          exp_wr[b-num_src] = 1'b1;
          urgent_writes++;
        end
        if (first_mask != 0) urgent_cases++;
        if (first_mask != 0 || write_mask != 0 || read_mask != 0) priority_cases++;
      end else if (op_ready && first_mask != 0) begin
        exp_rd[pick(first_mask, ptr_first)] = 1'b1;
        if (write_mask != 0 || read_mask != 0) priority_cases++;
      end else if (op_ready && write_mask != 0 && (read_mask == 0 || !turn_read)) begin
        exp_wr[pick(write_mask, ptr_write)] = 1'b1;
        if (read_mask != 0) priority_cases++;
      end else if (op_ready && read_mask != 0) begin
        exp_rd[pick(read_mask, ptr_read)] = 1'b1;
        if (write_mask != 0) priority_cases++;
      end else if (op_ready && walker_req) begin
        walker_gnt = 1;
      end
      if (walker_gnt) begin
        walker_left--;
        walker_req_at = cycle + 2;
        walker_last_grant = cycle;
        walker_age = 0;
      end else if (walker_req) begin
        walker_age++;
      end
      if (out.wr_gnt !== exp_wr || out.rd_gnt !== exp_rd)
        fail($sformatf("cycle %0d: write grants %b read grants %b, expected %b and %b", cycle,
                       out.wr_gnt, out.rd_gnt, exp_wr, exp_rd));

      // Effects of the expected grants
      for (int p = 0; p < num_src; p++) begin
        if (exp_wr[p]) begin
          gg_wr_req_t w = in.wr[p];
          int x = int'(w.cell_index);
          if (!held[x] || owner[x] != port_of[p])
            fail($sformatf("cycle %0d: testbench wrote cell %0d it does not hold", cycle, x));
          for (int k = 0; k < int'(w.words); k++) begin
            data[x*WORDS_PER_CELL+k] = in.wr_words[p][k];
            data_known[x*WORDS_PER_CELL+k] = 1;
          end
          if (w.link_en) begin
            link[x] = w.next_cell;
            link_known[x] = 1;
          end
          wr_free_at[p] = cycle + w.words;
          if (!(w.urgent && bounded_writer(p))) begin
            ptr_write = p;
            turn_read = 1;
          end
          writes++;
        end
        if (exp_rd[p]) begin
          gg_rd_req_t r = in.rd[p];
          int x = int'(r.cell_index);
          if (!held[x]) fail($sformatf("cycle %0d: testbench read free cell %0d", cycle, x));
          for (int k = 0; k < int'(r.words); k++) begin
            if (!data_known[x*WORDS_PER_CELL+k])
              fail($sformatf("cycle %0d: testbench read unwritten word %0d of cell %0d", cycle, k, x));
            exp_data[(cycle+3+k)*MAXP+p] = data[x*WORDS_PER_CELL+k];
          end
          exp_link_known[(cycle+3)*MAXP+p] = link_known[x];
          exp_link[(cycle+3)*MAXP+p] = link[x];
          if (last_read_cycle.exists(x) && last_read_cycle[x] == cycle - 1) adjacent_reads++;
          last_read_cycle[x] = cycle;
          rd_free_at[p] = cycle + r.words;
          if (r.first) ptr_first = p;
          else if (!r.urgent) begin
            ptr_read = p;
            turn_read = 0;
          end
          count_op(x, cycle);
          reads++;
        end
      end

      // Read words and links
      for (int p = 0; p < num_src; p++) begin
        longint key = cycle * MAXP + p;
        if (exp_data.exists(key)) begin
          checks++;
          if (out.rd_valid[p] !== 1'b1 || out.rd_data[p] !== exp_data[key])
            fail($sformatf("cycle %0d: source %0d read valid %b data %h, expected %h", cycle, p,
                           out.rd_valid[p], out.rd_data[p], exp_data[key]));
          exp_data.delete(key);
        end else if (out.rd_valid[p] !== 1'b0) begin
          fail($sformatf("cycle %0d: source %0d read valid %b without a read", cycle, p,
                         out.rd_valid[p]));
        end
        if (exp_link_known.exists(key)) begin
          checks++;
          if (out.link_valid[p] !== 1'b1 ||
              (exp_link_known[key] && out.link[p] !== exp_link[key]))
            fail($sformatf("cycle %0d: source %0d link valid %b link %0d, expected %0d", cycle, p,
                           out.link_valid[p], out.link[p], exp_link[key]));
          exp_link_known.delete(key);
          exp_link.delete(key);
        end else if (out.link_valid[p] !== 1'b0) begin
          fail($sformatf("cycle %0d: source %0d link valid without a read", cycle, p));
        end
      end

      // Walker
      if (!init_expected && out.disc_ready !== 1'b0)
        fail($sformatf("cycle %0d: discard ready before init", cycle));
      if (walker_busy) begin
        bit done = walker_left == 0 && cycle > walker_last_grant;
        if (out.disc_ready !== done)
          fail($sformatf("cycle %0d: walker ready %b after %0d cycles for %0d cells, expected %b",
                         cycle, out.disc_ready, cycle - walker_accept, walker_count, done));
        if (cycle - walker_accept > (WALKER_WAIT + 2) * walker_count)
          fail($sformatf("cycle %0d: walker busy %0d cycles for %0d cells", cycle,
                         cycle - walker_accept, walker_count));
        if (done) walker_finished(cycle);
      end
      if (in.disc_valid && out.disc_ready === 1'b1) begin
        walker_requests++;
        if (in.disc.cell_cnt != 0) begin
          int x = int'(in.disc.head_cell);
          walker_busy = 1;
          walker_accept = cycle;
          walker_count = int'(in.disc.cell_cnt);
          walker_left = walker_count;
          walker_req_at = cycle + 1;
          walker_age = 0;
          walker_cells.delete();
          walker_gens.delete();
          for (int i = 0; i < walker_count; i++) begin
            if (!held[x]) fail($sformatf("cycle %0d: testbench discards free cell %0d", cycle, x));
            walker_cells.push_back(x);
            walker_gens.push_back(gen[x]);
            walker_accepted[x]++;
            check_maybe(x);
            if (i + 1 < walker_count) begin
              if (!link_known[x]) fail($sformatf("cycle %0d: discard follows unknown link", cycle));
              x = int'(link[x]);
            end
          end
        end
      end

      // Admission table
      checks++;
      if (exp_rsp.exists(cycle)) begin
        if (out.rsp !== exp_rsp[cycle])
          fail($sformatf("cycle %0d: response %b %h, expected %b %h", cycle, out.rsp.valid,
                         out.rsp.data, exp_rsp[cycle].valid, exp_rsp[cycle].data));
        exp_rsp.delete(cycle);
      end else if (out.rsp !== '0) begin
        fail($sformatf("cycle %0d: response %h without a read", cycle, out.rsp));
      end

      // The limit register loads from this cycle's values. A command is
      // registered first, so a WRITE lands at the end of the cycle after it.
      update_limits();
      if (csr_held_valid) begin
        int index = int'(csr_held.index);
        if (index < num_ports) begin
          reserve[index] = int'(csr_held.data[13:0]);
          shift[index] = int'(csr_held.data[19:16]);
        end
      end
      csr_held_valid = 0;
      if (in.csr_valid && in.csr.table_id == TBL_BM_ADMIT) begin
        int index = int'(in.csr.index);
        if (in.csr.op == CMD_WRITE) begin
          csr_held_valid = 1;
          csr_held = in.csr;
        end else begin
          gg_rsp_t rsp = '0;
          rsp.valid = 1'b1;
          if (index < num_ports) begin
            rsp.data[13:0] = 14'(reserve[index]);
            rsp.data[19:16] = 4'(shift[index]);
          end
          exp_rsp[cycle+2] = rsp;
        end
      end
    endfunction

    function int held_count();
      int n = 0;
      foreach (held[x]) n += held[x];
      return n;
    endfunction

    function bit pending();
      return exp_data.num() != 0 || exp_link_known.num() != 0 || exp_rsp.num() != 0 ||
          due_free.num() != 0 || due_alloc.num() != 0;
    endfunction
  endclass

endpackage
