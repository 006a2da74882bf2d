// Bus-functional models, scoreboard and register layer of the top-level testbench
package gg_tb_pkg;

  // Gate state that a commit is judged with, per port, and the TBL_TAS writes
  // on each selector's command bus, driven by the probes bound into gg_txsel
  typedef struct packed {
    logic [7:0] gates;
    logic [7:0] never;
    logic bounded;
  } tas_judged_t;

  tas_judged_t tas_judged[gg_pkg::MAX_PORTS];
  logic tas_write_seen[gg_pkg::MAX_PORTS];

  // Read grant waits at gg_bm, from the probe bound into it. A wait runs from
  // the first cycle in which a read request is eligible (init done, outside
  // its source's spacing window) to its grant. Every continuing read counts
  // as RD_NEXT, and an urgent one also as RD_URGENT, from the first cycle in
  // which it is eligible and urgent. The readers counted at once are those
  // eligible in a cycle or the one before, because the wire of the merge
  // model sets its readers a cycle apart from the others.
  localparam int RD_FIRST = 0;
  localparam int RD_NEXT = 1;
  localparam int RD_URGENT = 2;
  localparam int RD_KINDS = 3;
  longint rd_wait_most[RD_KINDS];
  int rd_wait_source[RD_KINDS];
  longint rd_wait_cycle[RD_KINDS];
  longint rd_grants[RD_KINDS];
  int rd_most_readers;
  logic [31:0] rd_most_mask;
  longint rd_most_cycle;
  int rd_most_first;
  int rd_most_urgent;
  int rd_most_writers;
  longint rd_write_grants;
  longint rd_walks;

  function automatic void rd_probe_clear();
    rd_wait_most = '{default: 0};
    rd_wait_source = '{default: -1};
    rd_wait_cycle = '{default: -1};
    rd_grants = '{default: 0};
    rd_most_readers = 0;
    rd_most_mask = '0;
    rd_most_cycle = -1;
    rd_most_first = 0;
    rd_most_urgent = 0;
    rd_most_writers = 0;
    rd_write_grants = 0;
    rd_walks = 0;
  endfunction

  // Reference model
  import "DPI-C" function void gg_model_init(int num_ports, int num_inst, int num_cells);
  import "DPI-C" function void gg_model_reset(longint zero_cycle, int incr);
  import "DPI-C" function void gg_model_set_incr(longint cycle, int incr, int incr_frac);
  import "DPI-C" function void gg_model_set_max_frame_len(int len);
  import "DPI-C" function void gg_model_commit(longint commit_cycle, int table_id, int index,
                                               input bit [255:0] data);
  import "DPI-C" function void gg_model_rx_byte(int port, int value);
  import "DPI-C" function longint gg_model_rx_frame(int port, longint first_cycle, longint last_cycle,
                                                    int tuser, int tdest);
  import "DPI-C" function int gg_model_next_decision(output longint serial, output int port, output int len,
                                                     output longint arrival, output int drop,
                                                     output longint elig, output int dst_mask,
                                                     output int ats_en, output int ats_inst,
                                                     output int color, output int stream_hit,
                                                     output int stream, output int vid,
                                                     output int rx_prio, output int prio,
                                                     output int untag_mask);
  import "DPI-C" function int gg_model_pending_decisions();
  import "DPI-C" function void gg_model_tx_byte(int port, int value);
  import "DPI-C" function int gg_model_tx_match(int port);
  import "DPI-C" function void gg_model_tx_head(int port, int queue_index, output longint serial,
                                                output longint elig, output int in_port);
  import "DPI-C" function void gg_model_tx_pop(int port, int queue_index);
  import "DPI-C" function void gg_model_tx_clear(int port);
  import "DPI-C" function int gg_model_tx_len(int port);
  import "DPI-C" function void gg_model_tx_report(int port);
  import "DPI-C" function int gg_model_outstanding(int port);
  import "DPI-C" function void gg_model_report_outstanding(int port);
  import "DPI-C" function longint gg_model_drops(int port, int code);
  import "DPI-C" function longint gg_model_frames_in();
  import "DPI-C" function longint gg_model_copies_out();
  import "DPI-C" function longint gg_model_time_at(longint cycle);
  import "DPI-C" function longint gg_model_cycle_of_time(longint time_value);
  import "DPI-C" function void gg_model_flush();
  import "DPI-C" function void gg_model_set_features(int en_sgate, int en_cbs, int en_tas);
  import "DPI-C" function int gg_model_fdb_set(longint mac, int vid);
  import "DPI-C" function int gg_model_stream_set(longint da, int vid, int pcp);
  import "DPI-C" function void gg_model_set_tolerant(int port, int on);
  import "DPI-C" function longint gg_model_refused(int port, int take_rest);
  import "DPI-C" function void gg_model_cancel(longint serial, int in_port, int len);
  import "DPI-C" function longint gg_model_drop_octets(int port, int code);
  import "DPI-C" function longint gg_model_refused_octets(int port);
  import "DPI-C" function longint gg_model_gate_drops(int port);
  import "DPI-C" function longint gg_model_gate_drop_octets(int port);
  import "DPI-C" function void gg_model_qm_item(longint serial, longint item_cycle);
  import "DPI-C" function void gg_model_qm_item_unseen(longint serial, longint item_cycle);
  import "DPI-C" function int gg_model_tx_check(int port, int queue_index, longint first_cycle, longint last_cycle);
  import "DPI-C" function string gg_model_message();
  import "DPI-C" function longint gg_model_starts(int kind);
  import "DPI-C" function longint gg_model_credit_wait_cycles();
  import "DPI-C" function void gg_model_set_input_wait_slack(int cycles);
  import "DPI-C" function void gg_model_ptp_incr(longint write_cycle, int incr);
  import "DPI-C" function void gg_model_ptp_step(longint write_cycle, longint step);
  import "DPI-C" function void gg_model_set_frer(int en_frer);
  import "DPI-C" function int gg_model_frer_settle(longint settle_cycle);
  import "DPI-C" function longint gg_model_elig_disorder();
  import "DPI-C" function int gg_model_frer_fwd(longint serial, output int frer_en, output int seq_valid,
                                                output int seq, output int encode_mask, output int sq_en,
                                                output int sq);
  import "DPI-C" function longint gg_model_frer_counter(int func, int counter);
  import "DPI-C" function int gg_model_frer_resets_unsure(int func);
  import "DPI-C" function int gg_model_frer_latent_pending(int func);
  import "DPI-C" function int gg_model_frer_read(int table_id, int index, output bit [255:0] data);
  import "DPI-C" function longint gg_model_frer_latent_irqs(output int maybe);
  import "DPI-C" function int gg_model_frer_latent_error(int func);
  import "DPI-C" function void gg_model_set_preempt(int en_preempt, int pmac_mask);
  import "DPI-C" function void gg_model_pmac_rx_byte(int port, int value);
  import "DPI-C" function longint gg_model_pmac_rx_frame(int port, longint first_cycle, longint last_cycle,
                                                         int tuser);
  import "DPI-C" function void gg_model_tx_channel(int port, int channel, int mode);
  import "DPI-C" function longint gg_model_preempt_count(int port, int kind, int octets);
  import "DPI-C" function void gg_model_set_cut(int en_cut);
  import "DPI-C" function void gg_model_cut_ctrl(longint from_cycle, int mask);
  import "DPI-C" function int gg_model_cut_prio_mask(int port);
  import "DPI-C" function longint gg_model_cut_bound_cycle(int port, longint first_cycle);
  import "DPI-C" function longint gg_model_rx_header(int port, longint first_cycle, longint header_cycle);
  import "DPI-C" function longint gg_model_rx_bound(int port, longint first_cycle, longint bound_cycle);
  import "DPI-C" function int gg_model_tx_cut_error(int port, int compared);
  import "DPI-C" function void gg_model_tx_done(int port, int queue_index, int octets);
  import "DPI-C" function int gg_model_cut_refused(longint serial, int in_port, int len);
  import "DPI-C" function void gg_model_set_underrun_allowed(int port, int on);
  import "DPI-C" function longint gg_model_underruns_unexplained(int port);
  import "DPI-C" function longint gg_model_underruns_maybe(int port);
  import "DPI-C" function longint gg_model_cut_count(int port, int kind);
  import "DPI-C" function longint gg_model_cut_octets(int port, int kind);
  import "DPI-C" function longint gg_model_cut_admitted(int port);
  import "DPI-C" function longint gg_model_cut_frames();
  import "DPI-C" function longint gg_model_cut_missing(int port);
  import "DPI-C" function longint gg_model_cut_tx_unsure(int port);
  import "DPI-C" function int gg_model_last_cut();
  import "DPI-C" function int gg_model_next_header(int port, int lenient, output longint serial, output longint arrival,
                                                   output int cut, output int dst_mask, output int stream_hit,
                                                   output int stream, output int vid, output int rx_prio,
                                                   output int prio, output int untag_mask);
  import "DPI-C" function int gg_model_pending_headers(int lenient);
  import "DPI-C" function void gg_model_cut_header_missing(longint serial);
  import "DPI-C" function int gg_model_cut_follow(longint serial, int port, int cut, longint header_seen_cycle);

  // Register map
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_BUILD_CELLS = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_MAX_FRAME_LEN = 16'h0020;
  localparam logic [15:0] REG_AGE_PERIOD = 16'h0024;
  localparam logic [15:0] REG_TIME_INCR = 16'h0028;
  localparam logic [15:0] REG_PTP_INCR = 16'h002C;
  localparam logic [15:0] REG_PTP_STEP2 = 16'h0038;
  localparam logic [15:0] REG_NOW0 = 16'h0040;
  localparam logic [15:0] REG_NOW1 = 16'h0044;
  localparam logic [15:0] REG_STAGE0 = 16'h0060;
  localparam logic [15:0] REG_CMD = 16'h0080;
  localparam logic [15:0] REG_CNT_CTRL = 16'h0090;
  localparam logic [15:0] REG_CNT_SEL = 16'h0094;
  localparam logic [15:0] REG_CNT_DATA0 = 16'h0100;
  localparam logic [31:0] ID_VALUE = 32'h4747_0103;
  localparam int TIME_INCR_RESET = 32'h0320_0000;
  localparam int TIME_INCR_FRAC = 24;
  localparam int CMD_BUSY_BIT = 31;
  localparam int CMD_ERROR_BIT = 30;

  // Port counter kinds
  localparam int CNT_RX_GOOD = 0;
  localparam int CNT_TX = 12;
  localparam int CNT_REFUSED = 13;
  localparam int CNT_TX_GATE_DROP = 14;

  // Frame starts counted by the model's selection check
  localparam int START_ALL = 0;
  localparam int START_CONTESTED = 1;
  localparam int START_ATS_CONTESTED = 2;
  localparam int START_GATE_HELD = 3;
  localparam int DROP_CODES = 12;
  localparam int DROP_RX_PMAC_LIMIT_CODE = 15;

  // Cut-through control, its derived priority masks (port p in byte p mod 4
  // of word p / 4) and counter set 4 (entry port x 8 + kind)
  localparam logic [15:0] REG_CUT_CTRL = 16'h00A0;
  localparam logic [15:0] REG_CUT_MASK0 = 16'h00B0;
  localparam logic [31:0] CNT_SEL_CUT = 32'h2000_0000;
  localparam int CUT_KINDS = 5;
  localparam int CNT_CUT_TX = 0;
  localparam int CNT_CUT_ERROR = 1;
  localparam int CNT_UNDERRUN = 2;
  localparam int CNT_CUT_FLUSH = 3;
  localparam int CNT_RX_BOUND = 4;

  // Preemption counters, selected by CNT_SEL bits 31:30 = 3
  localparam int CNT_PMAC_RX = 0;
  localparam int CNT_PMAC_TX = 1;
  localparam int CNT_PMAC_LIMIT = 2;
  localparam int CNT_HOLD = 3;
  localparam int MODE_INACTIVE = 0;
  localparam int MODE_ACTIVE = 1;
  localparam int MODE_UNSURE = 2;

  // Cycle at which an ordered command enters the merge order, after its
  // CMD write cycle H, when the merge takes it at once.
  localparam int CMD_ORDER_DELAY = 1;

  longint cycle;
  longint last_tx_cycle;
  bit [1:0] tolerant[16];
  bit in_reset = 1'b1;
  bit tolerate_nobuf;
  int errors;
  int checks;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // A check that the known-issue list may name by its tag. Its failure is
  // printed with the tag rather than raised with $error, so that the exit
  // status of the run still shows every other error, those of the bound
  // checkers included. The test runner reads these lines.
  function automatic void check_tagged(bit ok, string tag, string message);
    checks++;
    if (ok) return;
    errors++;
    $display("ERROR [%s] cycle %0d: %s", tag, cycle, message);
  endfunction

  // Commits waiting for their merge-order cycle
  typedef struct {
    longint due;
    int table_id;
    int index;
    bit [255:0] data;
  } commit_t;

  commit_t commit_queue[$];

  // A port that may lose copies to egress admission, or to the time-aware
  // gate when they miss their latest start, as long as they are counted
  localparam int TOLERATE_REFUSED = 0;
  localparam int TOLERATE_GATE = 1;

  function automatic void set_tolerant(int port, bit on, int kind = TOLERATE_REFUSED);
    tolerant[port][kind] = on;
    gg_model_set_tolerant(port, int'(tolerant[port]));
  endfunction

  // Frame
  class gg_frame;
    byte unsigned data[$];
    bit tuser;
    int tdest;
    int gap;
    int pause_at;
    int pause_cycles;
    // a MAC that stops for good before this byte, leaving tvalid low
    int hang_at = -1;

    function automatic int len();
      return data.size();
    endfunction
  endclass

  // Header fields and a payload that carries a tag, so that a frame can be
  // told from every other one on the wire.
  function automatic gg_frame make_frame(longint da, longint sa, int vid, int pcp, int len, int tag,
                                         int etype = 16'h88b5, int dei = 0);
    gg_frame frame = new();
    for (int i = 5; i >= 0; i--) frame.data.push_back(byte'(da >> (8 * i)));
    for (int i = 5; i >= 0; i--) frame.data.push_back(byte'(sa >> (8 * i)));
    if (vid >= 0) begin
      frame.data.push_back(8'h81);
      frame.data.push_back(8'h00);
      frame.data.push_back(byte'((pcp << 5) | (dei << 4) | (vid >> 8)));
      frame.data.push_back(byte'(vid));
    end
    frame.data.push_back(byte'(etype >> 8));
    frame.data.push_back(byte'(etype));
    for (int i = 3; i >= 0 && frame.data.size() < len; i--) frame.data.push_back(byte'(tag >> (8 * i)));
    while (frame.data.size() < len) frame.data.push_back(byte'(tag + frame.data.size()));
    while (frame.data.size() > len) void'(frame.data.pop_back());
    frame.tdest = 0;
    return frame;
  endfunction

  function automatic longint mac_of(int station);
    return 48'h02_00_00_00_00_00 | longint'(station);
  endfunction

  // Receive driver, one per port, paced at the port's line rate
  class gg_rx_driver;
    virtual gg_axis_if vif;
    int port;
    int byte_mcycles;

    // Line time after each frame, in bytes: 20 of preamble and gap, or 24
    // with the FCS that the interface leaves out, as the wire carries it
    int overhead_bytes;
    gg_frame pending[$];
    longint next_mcycle;
    bit abort;
    bit busy;
    bit hung;
    int sent;
    longint stalls;
    int bubbles;

    // A link partner that preempts leaves gaps between the fragments of a
    // frame, after at least fragment_bytes of it.
    int fragment_bytes;
    int fragment_gap_max;

    // A MAC that starts the next queued frame in the cycle after the last
    // beat of the one before, so tvalid stays high between frames
    bit back_to_back;

    function new(virtual gg_axis_if vif, int port, int gbps);
      this.vif = vif;
      this.port = port;
      // 320 MHz cycles per byte, in thousandths: 0.256 at 10 Gb/s
      byte_mcycles = (gbps >= 10) ? 256 : 2560;
      overhead_bytes = 20;
      fragment_bytes = 64;
    endfunction

    function automatic bit idle();
      return pending.size() == 0 && !busy;
    endfunction

    // Cycles from the first beat to the last at line rate, for a frame that
    // starts after the previous one's gap has passed
    function automatic int last_beat_cycles(int len);
      return (((len + 7) / 8 - 1) * 8 * byte_mcycles + 999) / 1000;
    endfunction

    task automatic run();
      bit chained = 1'b0;
      vif.tvalid <= 1'b0;
      vif.tlast <= 1'b0;
      vif.tuser <= 1'b0;
      vif.tkeep <= '0;
      vif.tdata <= '0;
      vif.tdest <= '0;
      forever begin
        gg_frame frame;
        if (!(back_to_back && chained && pending.size() > 0)) @(posedge vif.clk);
        chained = 1'b0;
        if (abort) begin
          pending.delete();
          vif.tvalid <= 1'b0;
          abort = 1'b0;
          continue;
        end
        if (pending.size() == 0) continue;
        frame = pending.pop_front();
        busy = 1'b1;
        repeat (frame.gap) @(posedge vif.clk);
        if (next_mcycle < (cycle + 1) * 1000) next_mcycle = (cycle + 1) * 1000;
        for (int beat = 0, fragment = 0; beat * 8 < frame.len(); beat++) begin
          int count = frame.len() - beat * 8;
          logic [63:0] data = '0;
          logic [7:0] keep = '0;
          if (count > 8) count = 8;

          // gaps between fragments, never before the last 64 bytes
          if (frame.pause_cycles > 0 && beat * 8 <= frame.pause_at && frame.pause_at < beat * 8 + 8)
            repeat (frame.pause_cycles) @(posedge vif.clk);
          fragment += count;
          if (fragment_gap_max > 0 && fragment > fragment_bytes && frame.len() - beat * 8 >= 64 &&
              $urandom_range(1)) begin
            repeat ($urandom_range(fragment_gap_max, 1)) @(posedge vif.clk);
            next_mcycle = cycle * 1000;
            fragment = 0;
          end
          for (int i = 0; i < count; i++) begin
            data[8*i+:8] = frame.data[beat*8+i];
            keep[i] = 1'b1;
          end

          if (frame.hang_at >= 0 && beat * 8 >= frame.hang_at) begin
            hung = 1'b1;
            while (!abort) @(posedge vif.clk);
            hung = 1'b0;
            break;
          end

          // wait for the beat's slot at line rate, and now and then a little longer
          while ((cycle + 1) * 1000 < next_mcycle && !abort) @(posedge vif.clk);
          while (bubbles > 0 && $urandom_range(99) < bubbles && !abort) @(posedge vif.clk);
          if (abort) break;
          vif.tdata <= data;
          vif.tkeep <= keep;
          vif.tlast <= (beat + 1) * 8 >= frame.len();
          vif.tuser <= frame.tuser && (beat + 1) * 8 >= frame.len();
          vif.tdest <= 5'(frame.tdest);
          vif.tvalid <= 1'b1;
          @(posedge vif.clk);
          while (vif.tready !== 1'b1 && !abort) begin
            stalls++;
            @(posedge vif.clk);
          end
          vif.tvalid <= 1'b0;
          if (abort) break;

          // a beat held up by tready moves the schedule, a fraction of a cycle does not
          if (cycle > (next_mcycle + 999) / 1000) next_mcycle = cycle * 1000;
          next_mcycle += count * byte_mcycles;
        end
        next_mcycle += overhead_bytes * byte_mcycles;
        vif.tlast <= 1'b0;
        vif.tuser <= 1'b0;
        busy = 1'b0;
        chained = !abort;
        sent++;
        if (abort) begin
          pending.delete();
          abort = 1'b0;
        end
      end
    endtask
  endclass

  // Scoreboard of transmitted frames against the model
  class gg_scoreboard;
    int num_ports;
    int host_port;
    longint rx_last_cycle[longint];
    longint received[16];
    longint received_octets[16];
    longint cut_errors[16];
    longint max_latency;
    longint min_latency;
    longint max_elig_delay;
    longint elig_delay_count;
    longint latency_sum;
    longint latency_count;
    bit elig_delay_watch;

    // Cycle in which each copy was handed over, kept while a test asks for it
    bit keep_done;
    longint done_cycles[16][$];

    function new(int num_ports);
      this.num_ports = num_ports;
      host_port = num_ports - 1;
      min_latency = 64'h7fff_ffff_ffff_ffff;
    endfunction

    // The order check of the selection has a tag of its own, so that the
    // known-issue lists can name it
    function automatic void model_check(int result, bit count_pass);
      if (result == 2) check_tagged(1'b0, "select_order", gg_model_message());
      else if (result != 0) fail(gg_model_message());
      else if (count_pass) checks++;
    endfunction

    function automatic void frame_done(int port, longint first_cycle, int tid, longint previous_end);
      int match = gg_model_tx_match(port);
      longint serial, elig, now_first;
      int in_port;
      checks++;
      if (match < 0) begin
        fail($sformatf("port %0d: %0s frame of %0d bytes", port, match == -1 ? "out-of-order" : "unexpected",
                       gg_model_tx_len(port)));
        gg_model_tx_report(port);
        gg_model_tx_clear(port);
        return;
      end
      gg_model_tx_head(port, match, serial, elig, in_port);
      model_check(gg_model_tx_check(port, match, first_cycle, cycle), 1'b1);
      now_first = gg_model_time_at(first_cycle);
      check(now_first >= elig, $sformatf("port %0d: serial %0d starts at time %0h before E %0h", port, serial,
                                         now_first, elig));
      if (port == host_port)
        check(tid == in_port, $sformatf("host port: serial %0d has TID %0d, ingress port %0d", serial, tid,
                                        in_port));
      if (rx_last_cycle.exists(serial)) begin
        longint latency = first_cycle - rx_last_cycle[serial];
        if (latency > max_latency) max_latency = latency;
        if (latency < min_latency) min_latency = latency;
        latency_sum += latency;
        latency_count++;
      end
      // only copies whose E falls well after they could have left, on a port
      // that was idle at E
      if (elig_delay_watch && rx_last_cycle.exists(serial) &&
          gg_model_cycle_of_time(elig) > rx_last_cycle[serial] + 64 &&
          gg_model_cycle_of_time(elig) > previous_end + 1) begin
        longint delay = first_cycle - gg_model_cycle_of_time(elig);
        if (delay > max_elig_delay) max_elig_delay = delay;
        elig_delay_count++;
      end
      received[port]++;
      received_octets[port] += gg_model_tx_len(port);
      if (keep_done) done_cycles[port].push_back(cycle);
      gg_model_tx_done(port, match, gg_model_tx_len(port));
      gg_model_tx_clear(port);
    endfunction

    // A copy that ended with tuser: the start of a cut-through copy whose frame
    // was errored, or an underrun, which the model cannot predict. The bytes of
    // the last beat are left out of the comparison.
    function automatic void frame_cut_error(int port, longint first_cycle, int last_beat_bytes);
      int compared = gg_model_tx_len(port) - last_beat_bytes;
      int match = gg_model_tx_cut_error(port, compared);
      checks++;
      if (match < 0) begin
        fail($sformatf("port %0d: frame of %0d bytes ended with tuser, and no cut-through copy starts with it", port,
                       gg_model_tx_len(port)));
        gg_model_tx_report(port);
      end else begin
        cut_errors[port]++;
        model_check(gg_model_tx_check(port, match, first_cycle, cycle), 1'b0);
        gg_model_tx_pop(port, match);
      end
      gg_model_tx_clear(port);
    endfunction

    function automatic int outstanding();
      int total = 0;
      for (int port = 0; port < num_ports; port++) total += gg_model_outstanding(port);
      return total;
    endfunction

    function automatic void final_check();
      for (int port = 0; port < num_ports; port++) begin
        int left = gg_model_outstanding(port);
        if (tolerant[port] != 0) begin
          if (left != 0) gg_model_report_outstanding(port);
          continue;
        end
        check(left == 0, $sformatf("port %0d: %0d expected frames never sent", port, left));
        if (left != 0) gg_model_report_outstanding(port);
      end
      check(gg_model_pending_decisions() == 0,
            $sformatf("%0d model decisions never seen after the shaper", gg_model_pending_decisions()));
      check(gg_model_pending_headers(int'(tolerate_nobuf)) == 0,
            $sformatf("%0d header items of the model never seen after the shaper",
                      gg_model_pending_headers(int'(tolerate_nobuf))));
      for (int port = 0; port < num_ports; port++)
        check(gg_model_underruns_unexplained(port) == 0,
              $sformatf("port %0d: %0d cut-through copies ended early on frames without error", port,
                        gg_model_underruns_unexplained(port)));
    endfunction
  endclass

  // Transmit monitor, one per port, with random backpressure
  class gg_tx_monitor;
    virtual gg_axis_if vif;
    int port;
    int backpressure;
    gg_scoreboard scoreboard;
    bit in_frame;
    longint first_cycle;
    int first_tid;
    int frames;
    longint beats;
    longint first_beat_cycle;
    longint last_beat_cycle;
    longint frame_starts[$];
    longint previous_end = -1;

    // On a preemption port under the MAC merge model, the merge drives
    // tready and hands frames to the scoreboard in wire order.
    bit merged;

    // A MAC that takes beats no faster than its line rate, in thousandths of
    // a cycle per beat (zero takes a beat in every cycle)
    int beat_mcycles;
    longint next_beat_mcycle;

    // The line pace of a cut-through port, in the same unit. A beat is never
    // taken before its line time, not even within the cycle, and backpressure
    // only adds to it. A late beat restarts the pace, so the MAC never catches up.
    int line_mcycles;
    longint next_line_mcycle;

    // Cycles in which tvalid fell inside a frame, counted instead of failed
    // while a test allows it
    bit gaps_allowed;
    int gap_cycles;

    function new(virtual gg_axis_if vif, int port, gg_scoreboard scoreboard);
      this.vif = vif;
      this.port = port;
      this.scoreboard = scoreboard;
      first_beat_cycle = -1;
    endfunction

    function automatic void drop_partial();
      in_frame = 1'b0;
      gg_model_tx_clear(port);
    endfunction

    task automatic run();
      vif.tready <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (!in_reset && $isunknown({vif.tvalid, vif.tvalid && vif.tlast}))
          fail($sformatf("port %0d: tvalid or tlast unknown", port));
        if (merged) begin
          in_frame = 1'b0;
          continue;
        end
        if (in_reset) begin
          if (in_frame) drop_partial();
        end else if (vif.tvalid === 1'b1 && vif.tready) begin
          int count = 0;
          beats++;
          last_tx_cycle = cycle;
          if (first_beat_cycle < 0) first_beat_cycle = cycle;
          last_beat_cycle = cycle;
          if (!in_frame) begin
            in_frame = 1'b1;
            first_cycle = cycle;
            first_tid = int'(vif.tid);
            frame_starts.push_back(cycle);
          end
          for (int i = 0; i < 8; i++) if (vif.tkeep[i]) count = i + 1;
          if (beat_mcycles > 0) begin
            if (next_beat_mcycle < cycle * 1000) next_beat_mcycle = cycle * 1000;
            next_beat_mcycle += beat_mcycles;
          end
          if (line_mcycles > 0) begin
            if (next_line_mcycle < cycle * 1000) next_line_mcycle = cycle * 1000;
            next_line_mcycle += line_mcycles;
          end

          // The messages are built only on a failure. An unknown value fails, as it does in check().
          checks += 2;
          if (!bit'(vif.tlast ? (count > 0 && vif.tkeep == 8'((1 << count) - 1)) : vif.tkeep == 8'hff))
            fail($sformatf("port %0d: tkeep %0h with tlast %0d", port, vif.tkeep, vif.tlast));
          if (!bit'(!vif.tuser) && !(vif.tlast === 1'b1 && vif.tuser === 1'b1))
            fail($sformatf("port %0d: tuser raised", port));
          if (port == scoreboard.host_port)
            check(int'(vif.tid) == first_tid, "host port: TID changes inside a frame");
          for (int i = 0; i < count; i++) gg_model_tx_byte(port, int'(vif.tdata[8*i+:8]));
          if (vif.tlast && vif.tuser === 1'b1) begin
            in_frame = 1'b0;
            scoreboard.frame_cut_error(port, first_cycle, count);
            previous_end = cycle;
          end else if (vif.tlast) begin
            in_frame = 1'b0;
            frames++;
            scoreboard.frame_done(port, first_cycle, first_tid, previous_end);
            previous_end = cycle;
          end
        end else if (in_frame && vif.tvalid !== 1'b1) begin
          if (gaps_allowed) gap_cycles++;
          else fail($sformatf("port %0d: tvalid dropped inside a frame", port));
        end
        begin
          bit ready = $urandom_range(99) >= backpressure;
          if (beat_mcycles > 0 && (cycle + 1) * 1000 + 999 < next_beat_mcycle) ready = 1'b0;
          if (line_mcycles > 0 && (cycle + 1) * 1000 < next_line_mcycle) ready = 1'b0;
          vif.tready <= ready;
        end
      end
    endtask
  endclass

  // AXI4-Lite master with random valid timing
  class gg_axil_master;
    virtual gg_axil_if vif;
    int max_delay;
    longint last_write_cycle;
    longint last_read_cycle;
    bit commit_armed;
    commit_t armed_commit;
    bit cut_ctrl_armed;
    int armed_cut_ctrl;

    function new(virtual gg_axil_if vif);
      this.vif = vif;
      max_delay = 3;
    endfunction

    task automatic idle();
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.bready <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.rready <= 1'b0;
      vif.awaddr <= '0;
      vif.wdata <= '0;
      vif.araddr <= '0;
    endtask

    // Returns the response. The write cycle H is kept in last_write_cycle.
    task automatic write(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp);
      int aw_delay = $urandom_range(max_delay);
      int w_delay = $urandom_range(max_delay);
      bit aw_done = 0, w_done = 0;
      while (!(aw_done && w_done)) begin
        if (!aw_done && aw_delay == 0) begin
          vif.awvalid <= 1'b1;
          vif.awaddr <= addr;
        end
        if (!w_done && w_delay == 0) begin
          vif.wvalid <= 1'b1;
          vif.wdata <= data;
        end
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready === 1'b1) begin
          aw_done = 1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready === 1'b1) begin
          w_done = 1;
          vif.wvalid <= 1'b0;
        end

        // One write at a time and BVALID low, so the write is performed in
        // the cycle of its later handshake
        if (aw_done && w_done) begin
          last_write_cycle = cycle;

          // the model must see the commit before the frames of the next cycle
          if (commit_armed) begin
            armed_commit.due = cycle + CMD_ORDER_DELAY;
            commit_queue.push_back(armed_commit);
            commit_armed = 1'b0;
          end

          // and CUT_CTRL before the beats of cycle H + 1
          if (cut_ctrl_armed) begin
            gg_model_cut_ctrl(cycle + 1, armed_cut_ctrl);
            cut_ctrl_armed = 1'b0;
          end
        end
        if (aw_delay > 0) aw_delay--;
        if (w_delay > 0) w_delay--;
      end
      repeat ($urandom_range(max_delay)) @(posedge vif.clk);
      vif.bready <= 1'b1;
      do @(posedge vif.clk); while (vif.bvalid !== 1'b1);
      resp = vif.bresp;
      vif.bready <= 1'b0;
    endtask

    task automatic read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      repeat ($urandom_range(max_delay)) @(posedge vif.clk);
      vif.arvalid <= 1'b1;
      vif.araddr <= addr;
      do @(posedge vif.clk); while (vif.arready !== 1'b1);
      last_read_cycle = cycle;
      vif.arvalid <= 1'b0;
      repeat ($urandom_range(max_delay)) @(posedge vif.clk);
      vif.rready <= 1'b1;
      do @(posedge vif.clk); while (vif.rvalid !== 1'b1);
      data = vif.rdata;
      resp = vif.rresp;
      vif.rready <= 1'b0;
    endtask
  endclass

  // Register layer
  class gg_regs;
    gg_axil_master bus;
    int time_incr;

    function new(gg_axil_master bus);
      this.bus = bus;
      time_incr = TIME_INCR_RESET;
    endfunction

    task automatic write(logic [15:0] addr, logic [31:0] data);
      logic [1:0] resp;
      bus.write(addr, data, resp);
      check(resp == 2'b00, $sformatf("write of %0h to %04h got response %0d", data, addr, resp));
    endtask

    task automatic read(logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      bus.read(addr, data, resp);
      check(resp == 2'b00, $sformatf("read of %04h got response %0d", addr, resp));
    endtask

    task automatic wait_cmd();
      logic [31:0] value;
      int polls = 0;
      do begin
        read(REG_CMD, value);
        polls++;
      end while (value[CMD_BUSY_BIT] && polls < 2000);
      check(!value[CMD_BUSY_BIT], "table command still busy after 2,000 polls");
      check(!value[CMD_ERROR_BIT], $sformatf("table command failed, CMD reads %08h", value));
    endtask

    // Staged write and commit. The model takes the entry in the cycle in
    // which it enters the merge order, after that cycle's frames.
    task automatic table_write(int table_id, int index, bit [255:0] data, bit wait_done = 1);
      commit_t commit;
      for (int word = 0; word < 8; word++) write(REG_STAGE0 + 16'(4 * word), data[32*word+:32]);
      commit.table_id = table_id;
      commit.index = index;
      commit.data = data;
      bus.armed_commit = commit;
      bus.commit_armed = 1'b1;
      write(REG_CMD, 32'((table_id << 16) | (index & 16'hffff)));
      if (wait_done) wait_cmd();
    endtask

    task automatic table_read(int table_id, int index, output bit [255:0] data);
      logic [31:0] value;
      write(REG_CMD, 32'((1 << 24) | (table_id << 16) | (index & 16'hffff)));
      wait_cmd();
      for (int word = 0; word < 8; word++) begin
        read(REG_STAGE0 + 16'(4 * word), value);
        data[32*word+:32] = value;
      end
    endtask

    task automatic set_time_incr(int incr);
      write(REG_TIME_INCR, incr);
      gg_model_set_incr(bus.last_write_cycle + 1, incr, TIME_INCR_FRAC);
      time_incr = incr;
    endtask

    task automatic set_max_frame_len(int len);
      write(REG_MAX_FRAME_LEN, len);
      gg_model_set_max_frame_len(len);
    endtask

    // Counter snapshot and reads
    task automatic snapshot();
      logic [31:0] value;
      int polls = 0;
      write(REG_CNT_CTRL, 1);
      $display("counter snapshot started in cycle %0d", bus.last_write_cycle);
      do begin
        read(REG_CNT_CTRL, value);
        polls++;
      end while (value[0] && polls < 2000);
      check(!value[0], "counter snapshot still busy after 2,000 polls");
    endtask

    task automatic preempt_counter(int port, int kind, output longint frames, output longint octets);
      logic [31:0] low, high;
      write(REG_CNT_SEL, 32'hc000_0000 | (port * 4 + kind));
      read(REG_CNT_DATA0, low);
      read(REG_CNT_DATA0 + 4, high);
      frames = {high, low};
      read(REG_CNT_DATA0 + 8, low);
      read(REG_CNT_DATA0 + 12, high);
      octets = {high, low};
    endtask

    // CUT_CTRL drives the receive units and the decision from cycle H + 1.
    // The model learns it in cycle H, because a frame that starts in H + 1 or a
    // header item that passes the shaper before BVALID already sees the new
    // enables.
    task automatic set_cut_ctrl(int mask);
      bus.armed_cut_ctrl = mask;
      bus.cut_ctrl_armed = 1'b1;
      write(REG_CUT_CTRL, mask);
    endtask

    task automatic cut_mask(int port, output logic [7:0] mask);
      logic [31:0] value;
      read(REG_CUT_MASK0 + 16'(4 * (port / 4)), value);
      mask = value[8*(port%4)+:8];
    endtask

    task automatic cut_counter(int port, int kind, output longint frames, output longint octets);
      logic [31:0] low, high;
      write(REG_CNT_SEL, CNT_SEL_CUT | (port * 8 + kind));
      read(REG_CNT_DATA0, low);
      read(REG_CNT_DATA0 + 4, high);
      frames = {high, low};
      read(REG_CNT_DATA0 + 8, low);
      read(REG_CNT_DATA0 + 12, high);
      octets = {high, low};
    endtask

    task automatic port_counter(int port, int kind, output longint frames, output longint octets);
      logic [31:0] low, high;
      write(REG_CNT_SEL, port * 16 + kind);
      read(REG_CNT_DATA0, low);
      read(REG_CNT_DATA0 + 4, high);
      frames = {high, low};
      read(REG_CNT_DATA0 + 8, low);
      read(REG_CNT_DATA0 + 12, high);
      octets = {high, low};
    endtask
  endclass

endpackage
