// Top-level testbench of the switch core
`timescale 1ps / 1ps

module tb_top
  import gg_pkg::*;
  import gg_tb_pkg::*;
  import gg_tb_merge_pkg::*;
#(
    parameter int NUM_PORTS = 13,
    parameter int NUM_INST = 512,
    parameter int NUM_CELLS = 4096,
    parameter bit EN_SGATE = 1'b1,
    parameter bit EN_CBS = 1'b1,
    parameter bit EN_TAS = 1'b1,
    parameter bit EN_FRER = 1'b1,
    parameter bit EN_PREEMPT = 1'b1,
    parameter bit EN_CUT = 1'b1,
    parameter logic [MAX_PORTS-1:0] PMAC_PORTS = gg_pmac_default(NUM_PORTS)
);

  localparam int HOST = NUM_PORTS - 1;

  // Cycle 0 of the core, where local time is zero, comes this many cycles
  // after the cycle in which rst_n rises.
  localparam int TIME_ZERO_DELAY = 2;

  logic clk = 1'b0;

  // Reset falls after time zero, so it is an edge that every flop sees before the first clock
  logic rst_n = 1'b1;
  always #1562.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic [NUM_PORTS-1:0] rx_tvalid;
  logic [NUM_PORTS-1:0] rx_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] rx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] rx_tkeep;
  logic [NUM_PORTS-1:0] rx_tlast;
  logic [NUM_PORTS-1:0] rx_tuser;
  logic [PORT_W:0] host_rx_tdest;
  logic [NUM_PORTS-1:0] tx_tvalid;
  logic [NUM_PORTS-1:0] tx_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] tx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep;
  logic [NUM_PORTS-1:0] tx_tlast;
  logic [NUM_PORTS-1:0] tx_tuser;
  logic [PORT_W-1:0] host_tx_tid;
  logic [NUM_PORTS-1:0] pmac_rx_tvalid;
  logic [NUM_PORTS-1:0] pmac_rx_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] pmac_rx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] pmac_rx_tkeep;
  logic [NUM_PORTS-1:0] pmac_rx_tlast;
  logic [NUM_PORTS-1:0] pmac_rx_tuser;
  logic [NUM_PORTS-1:0] pmac_tx_tvalid;
  logic [NUM_PORTS-1:0] pmac_tx_tready;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] pmac_tx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] pmac_tx_tkeep;
  logic [NUM_PORTS-1:0] pmac_tx_tlast;
  logic [NUM_PORTS-1:0] pmac_tx_tuser;
  logic [NUM_PORTS-1:0] mm_hold_req;
  logic [NUM_PORTS-1:0] mm_preempt_active;
  logic irq;

  // Preemption ports of this build
  function automatic bit is_pmac_port(int port);
    return EN_PREEMPT && port >= 0 && port < NUM_PORTS && PMAC_PORTS[port];
  endfunction

  gg_axis_if rx_if[NUM_PORTS] (.clk(clk));
  gg_axis_if tx_if[NUM_PORTS] (.clk(clk));
  gg_axis_if pmac_rx_if[NUM_PORTS] (.clk(clk));
  gg_axis_if pmac_tx_if[NUM_PORTS] (.clk(clk));
  gg_axil_if axil_if (.clk(clk));

  virtual gg_axis_if rx_vif[NUM_PORTS];
  virtual gg_axis_if tx_vif[NUM_PORTS];
  virtual gg_axis_if pmac_rx_vif[NUM_PORTS];
  virtual gg_axis_if pmac_tx_vif[NUM_PORTS];
  bit preempt_active[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign rx_tvalid[p] = rx_if[p].tvalid;
    assign rx_tdata[p] = rx_if[p].tdata;
    assign rx_tkeep[p] = rx_if[p].tkeep;
    assign rx_tlast[p] = rx_if[p].tlast;
    assign rx_tuser[p] = rx_if[p].tuser;
    assign rx_if[p].tready = rx_tready[p];
    assign tx_if[p].tvalid = tx_tvalid[p];
    assign tx_if[p].tdata = tx_tdata[p];
    assign tx_if[p].tkeep = tx_tkeep[p];
    assign tx_if[p].tlast = tx_tlast[p];
    assign tx_if[p].tuser = tx_tuser[p];
    assign tx_if[p].tid = (p == HOST) ? host_tx_tid : '0;
    assign tx_tready[p] = tx_if[p].tready;
    assign pmac_rx_tvalid[p] = pmac_rx_if[p].tvalid;
    assign pmac_rx_tdata[p] = pmac_rx_if[p].tdata;
    assign pmac_rx_tkeep[p] = pmac_rx_if[p].tkeep;
    assign pmac_rx_tlast[p] = pmac_rx_if[p].tlast;
    assign pmac_rx_tuser[p] = pmac_rx_if[p].tuser;
    assign pmac_rx_if[p].tready = pmac_rx_tready[p];
    assign pmac_tx_if[p].tvalid = pmac_tx_tvalid[p];
    assign pmac_tx_if[p].tdata = pmac_tx_tdata[p];
    assign pmac_tx_if[p].tkeep = pmac_tx_tkeep[p];
    assign pmac_tx_if[p].tlast = pmac_tx_tlast[p];
    assign pmac_tx_if[p].tuser = pmac_tx_tuser[p];
    assign pmac_tx_if[p].tid = '0;
    assign pmac_tx_tready[p] = pmac_tx_if[p].tready;
    assign mm_preempt_active[p] = preempt_active[p];
    initial begin
      rx_vif[p] = rx_if[p];
      tx_vif[p] = tx_if[p];
      pmac_rx_vif[p] = pmac_rx_if[p];
      pmac_tx_vif[p] = pmac_tx_if[p];
    end
  end
  assign host_rx_tdest = rx_if[HOST].tdest;

  gg_top #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_INST (NUM_INST),
      .NUM_CELLS(NUM_CELLS),
      .EN_SGATE (EN_SGATE),
      .EN_CBS   (EN_CBS),
      .EN_TAS   (EN_TAS),
      .EN_FRER   (EN_FRER),
      .EN_PREEMPT(EN_PREEMPT),
      .EN_CUT    (EN_CUT),
      .PMAC_PORTS(PMAC_PORTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_tvalid     (rx_tvalid),
      .rx_tready     (rx_tready),
      .rx_tdata      (rx_tdata),
      .rx_tkeep      (rx_tkeep),
      .rx_tlast      (rx_tlast),
      .rx_tuser      (rx_tuser),
      .host_rx_tdest (host_rx_tdest),
      .tx_tvalid     (tx_tvalid),
      .tx_tready     (tx_tready),
      .tx_tdata      (tx_tdata),
      .tx_tkeep      (tx_tkeep),
      .tx_tlast      (tx_tlast),
      .tx_tuser      (tx_tuser),
      .host_tx_tid   (host_tx_tid),
      .pmac_rx_tvalid   (pmac_rx_tvalid),
      .pmac_rx_tready   (pmac_rx_tready),
      .pmac_rx_tdata    (pmac_rx_tdata),
      .pmac_rx_tkeep    (pmac_rx_tkeep),
      .pmac_rx_tlast    (pmac_rx_tlast),
      .pmac_rx_tuser    (pmac_rx_tuser),
      .pmac_tx_tvalid   (pmac_tx_tvalid),
      .pmac_tx_tready   (pmac_tx_tready),
      .pmac_tx_tdata    (pmac_tx_tdata),
      .pmac_tx_tkeep    (pmac_tx_tkeep),
      .pmac_tx_tlast    (pmac_tx_tlast),
      .pmac_tx_tuser    (pmac_tx_tuser),
      .mm_hold_req      (mm_hold_req),
      .mm_preempt_active(mm_preempt_active),
      .s_axil_awvalid(axil_if.awvalid),
      .s_axil_awready(axil_if.awready),
      .s_axil_awaddr (axil_if.awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (axil_if.wvalid),
      .s_axil_wready (axil_if.wready),
      .s_axil_wdata  (axil_if.wdata),
      .s_axil_wstrb  (4'hf),
      .s_axil_bvalid (axil_if.bvalid),
      .s_axil_bready (axil_if.bready),
      .s_axil_bresp  (axil_if.bresp),
      .s_axil_arvalid(axil_if.arvalid),
      .s_axil_arready(axil_if.arready),
      .s_axil_araddr (axil_if.araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (axil_if.rvalid),
      .s_axil_rready (axil_if.rready),
      .s_axil_rdata  (axil_if.rdata),
      .s_axil_rresp  (axil_if.rresp),
      .irq           (irq)
  );

  // Environment
  gg_rx_driver rx_drv[NUM_PORTS];
  gg_tx_monitor tx_mon[NUM_PORTS];
  gg_rx_driver pmac_rx_drv[NUM_PORTS];
  gg_mac_merge merge[NUM_PORTS];
  gg_scoreboard scoreboard;
  gg_axil_master axil;
  gg_regs regs;

  // Receive monitor. Frames go to the model in merge order: by the cycle of
  // their last beat, ascending port within a cycle, and a commit after the
  // frames of its cycle.
  bit rx_in_frame[NUM_PORTS];
  bit pmac_rx_in_frame[NUM_PORTS];
  longint pmac_rx_first_cycle[NUM_PORTS];
  longint pmac_rx_first_accept[NUM_PORTS];
  longint last_frame_end_cycle = -10;
  int commits_next_to_frames;
  longint rx_end_cycles[NUM_PORTS][$];
  longint pmac_rx_end_cycles[NUM_PORTS][$];
  longint rx_first_cycle[NUM_PORTS];
  int rx_first_tdest;
  bit model_on;

  // Cut-through: the header item of an eMAC frame goes into the merge order
  // in the cycle its first cell's last beat is taken without tlast. On a port
  // with cut-through enabled, a frame still running at its reception bound
  // ends there, and its beats up to tlast are left out.
  int rx_beats[NUM_PORTS];
  longint rx_bound_cycle[NUM_PORTS];
  bit rx_bound_hit[NUM_PORTS];
  int bounds_watched;
  localparam int CELL_BEATS = 16;

  always @(posedge clk) begin
    if (!rst_n || !model_on) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx_in_frame[p] = 1'b0;
        pmac_rx_in_frame[p] = 1'b0;
        rx_bound_cycle[p] = -1;
        rx_bound_hit[p] = 1'b0;
      end
      bounds_watched = 0;
    end else if ((|(rx_tvalid & rx_tready)) !== 1'b1 && (|(pmac_rx_tvalid & pmac_rx_tready)) !== 1'b1 &&
                 bounds_watched == 0) begin
      take_commits();
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rx_in_frame[p] && !rx_bound_hit[p] && rx_bound_cycle[p] >= 0 && cycle >= rx_bound_cycle[p]) begin
          longint serial;
          serial = gg_model_rx_bound(p, rx_first_cycle[p], cycle);
          scoreboard.rx_last_cycle[serial] = cycle;
          rx_end_cycles[p].push_back(cycle);
          last_frame_end_cycle = cycle;
          rx_bound_hit[p] = 1'b1;
          bounds_watched--;
        end
        if (rx_tvalid[p] && rx_tready[p] === 1'b1 && rx_bound_hit[p]) begin
          if (rx_tlast[p]) begin
            rx_in_frame[p] = 1'b0;
            rx_bound_hit[p] = 1'b0;
            rx_bound_cycle[p] = -1;
          end
        end else if (rx_tvalid[p] && rx_tready[p] === 1'b1) begin
          automatic int count = 0;
          if (!rx_in_frame[p]) begin
            rx_in_frame[p] = 1'b1;
            rx_first_cycle[p] = cycle;
            rx_beats[p] = 0;
            if (p == HOST) rx_first_tdest = int'(host_rx_tdest);
            rx_bound_cycle[p] = gg_model_cut_bound_cycle(p, cycle);
            if (rx_bound_cycle[p] >= 0) bounds_watched++;
          end
          for (int i = 0; i < 8; i++) if (rx_tkeep[p][i]) count = i + 1;
          for (int i = 0; i < count; i++) gg_model_rx_byte(p, int'(rx_tdata[p][8*i+:8]));
          rx_beats[p]++;
          if (rx_beats[p] == CELL_BEATS && !rx_tlast[p]) void'(gg_model_rx_header(p, rx_first_cycle[p], cycle));
          if (rx_tlast[p] && rx_bound_cycle[p] >= 0) begin
            bounds_watched--;
            rx_bound_cycle[p] = -1;
          end
          if (rx_tlast[p]) begin
            longint serial;
            serial = gg_model_rx_frame(p, rx_first_cycle[p], cycle, int'(rx_tuser[p]),
                                       p == HOST ? rx_first_tdest : 0);
            scoreboard.rx_last_cycle[serial] = cycle;
            rx_end_cycles[p].push_back(cycle);
            last_frame_end_cycle = cycle;
            rx_in_frame[p] = 1'b0;
          end
        end

        // the pMAC frame of a port follows its express frame of the same cycle
        if (is_pmac_port(p) && pmac_rx_tvalid[p] && pmac_rx_tready[p] === 1'b1) begin
          automatic int count = 0;
          if (!pmac_rx_in_frame[p]) begin
            pmac_rx_in_frame[p] = 1'b1;
            pmac_rx_first_cycle[p] = cycle;
            if (pmac_rx_first_accept[p] < 0) pmac_rx_first_accept[p] = cycle;
          end
          for (int i = 0; i < 8; i++) if (pmac_rx_tkeep[p][i]) count = i + 1;
          for (int i = 0; i < count; i++) gg_model_pmac_rx_byte(p, int'(pmac_rx_tdata[p][8*i+:8]));
          if (pmac_rx_tlast[p]) begin
            longint serial;
            serial = gg_model_pmac_rx_frame(p, pmac_rx_first_cycle[p], cycle, int'(pmac_rx_tuser[p]));
            scoreboard.rx_last_cycle[serial] = cycle;
            pmac_rx_end_cycles[p].push_back(cycle);
            last_frame_end_cycle = cycle;
            pmac_rx_in_frame[p] = 1'b0;
          end
        end
      end
      take_commits();
    end
  end

  function automatic void take_commits();
    while (commit_queue.size() > 0 && commit_queue[0].due <= cycle) begin
      if (cycle - last_frame_end_cycle <= 1) commits_next_to_frames++;
      gg_model_commit(cycle, commit_queue[0].table_id, commit_queue[0].index, commit_queue[0].data);
      void'(commit_queue.pop_front());
    end
  endfunction

  // MAC merge control. While preemption is active, the hold request shows
  // the operation of the entry that gPTP time reached four cycles before,
  // and a change of the active input shows two cycles later.
  localparam int HOLD_ENTRY_DELAY = 4;
  localparam int HOLD_ACTIVE_DELAY = 2;
  int hold_errors[NUM_PORTS];
  int hold_rises[NUM_PORTS];
  bit hold_before[NUM_PORTS];
  bit [HOLD_ACTIVE_DELAY-1:0] active_seen[NUM_PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit hold_now, active_now;
      if (merge[p] == null) begin
        if (preempt_active[p]) preempt_active[p] <= 1'b0;
        continue;
      end

      // Write only on a change, because the per-port writes of every cycle
      // were a large share of an idle cycle. The values seen are the same.
      active_now = merge[p].active;
      if (preempt_active[p] != active_now) preempt_active[p] <= active_now;
      hold_now = mm_hold_req[p] === 1'b1;
      if (merge[p].hold_in != hold_now) merge[p].hold_in = hold_now;
      if (!rst_n || in_reset) begin
        hold_before[p] = 1'b0;
        active_seen[p] = '0;
        continue;
      end
      if (hold_now && !hold_before[p]) hold_rises[p]++;
      hold_before[p] = hold_now;

      // hold request against the gate list of a preemption port
      if (is_pmac_port(p)) begin
        bit expected;
        expected = 1'b0;
        if (active_seen[p][HOLD_ACTIVE_DELAY-1] && merge[p].list.running) begin
          bit [7:0] state;
          real hold_from, entry_end;
          merge[p].list.at(merge[p].ns_of(cycle - HOLD_ENTRY_DELAY), state, expected, hold_from, entry_end);
        end
        active_seen[p] = {active_seen[p][HOLD_ACTIVE_DELAY-2:0], mm_preempt_active[p] === 1'b1};
        if (hold_now != expected) hold_error(p, expected);
      end else begin
        active_seen[p] = {active_seen[p][HOLD_ACTIVE_DELAY-2:0], mm_preempt_active[p] === 1'b1};
        if (hold_now) hold_error(p, 1'b0);
      end
    end
  end

  function automatic void hold_error(int port, bit expected);
    hold_errors[port]++;
    if (hold_errors[port] <= 4)
      fail($sformatf("port %0d: hold request %0b, the gate list and active input give %0b", port,
                     mm_hold_req[port], expected));
  endfunction

  // Shaper monitor
  bind gg_top gg_ats_mon u_ats_mon (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .ats_qm_item(ats_qm_item)
  );

  gg_tas_mon #(
      .NUM_PORTS      (NUM_PORTS),
      .EN_TAS         (EN_TAS),
      .TIME_ZERO_DELAY(TIME_ZERO_DELAY)
  ) u_tas_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_tvalid   (rx_tvalid),
      .rx_tready   (rx_tready),
      .rx_tdata    (rx_tdata),
      .rx_tkeep    (rx_tkeep),
      .rx_tlast    (rx_tlast),
      .tx_tvalid   (tx_tvalid),
      .tx_tready   (tx_tready),
      .tx_tdata    (tx_tdata),
      .tx_tkeep    (tx_tkeep),
      .tx_tlast    (tx_tlast),
      .axil_awvalid(axil_if.awvalid),
      .axil_awready(axil_if.awready),
      .axil_awaddr (axil_if.awaddr),
      .axil_wvalid (axil_if.wvalid),
      .axil_wready (axil_if.wready),
      .axil_wdata  (axil_if.wdata),
      .axil_bvalid (axil_if.bvalid),
      .axil_bready (axil_if.bready)
  );

  // Watchdog
  longint watchdog_cycles = 200000;
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles, %0d frames in, %0d copies not sent",
                     watchdog_cycles, gg_model_frames_in(), scoreboard.outstanding()));
      $finish;
    end
  end

  function automatic int port_gbps(int port);
    return (port >= NUM_PORTS - 5) ? 10 : 1;
  endfunction

  // Reset and bring-up
  longint reset_release_cycle;

  task automatic apply_reset(int cycles = 8);
    model_on = 1'b0;
    in_reset = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_drv[p].abort = 1'b1;
      pmac_rx_drv[p].abort = 1'b1;
      tx_mon[p].drop_partial();
    end
    #1000;
    rst_n = 1'b0;
    axil.idle();
    repeat (cycles) @(posedge clk);
    gg_model_flush();
    commit_queue.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      pmac_rx_first_accept[p] = -1;
      hold_rises[p] = 0;
      scoreboard.received[p] = 0;
      scoreboard.received_octets[p] = 0;
      set_tolerant(p, 1'b0);
    end
    pace_transmit(0);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    reset_release_cycle = cycle;
    gg_model_reset(reset_release_cycle + TIME_ZERO_DELAY, TIME_INCR_RESET);
    for (int p = 0; p < NUM_PORTS; p++) merge[p].clear(reset_release_cycle + TIME_ZERO_DELAY);
    regs.time_incr = TIME_INCR_RESET;
    model_on = 1'b1;
  endtask

  // Cut-through on every network port, or off. A test that turns it on gets
  // the cut-through counters and masks checked at its end.
  bit cut_used;
  bit cut_random = 1'b1;

  task automatic set_cut_through(bit on);
    int mask = on ? (1 << (NUM_PORTS - 1)) - 1 : 0;
    regs.set_cut_ctrl(mask);
    pace_transmit(mask);
    if (on) cut_used = 1'b1;
  endtask

  // The start rule assumes that the MAC of a cut-through port takes beats no
  // faster than its line, so those MACs are held to it and only their
  // backpressure slows them further. The other ports keep a MAC that may take
  // a beat in every cycle, which finds a late store-and-forward frame sooner.
  function automatic void pace_transmit(int mask);
    for (int p = 0; p < NUM_PORTS; p++) begin
      // 64 bits at 1 Gb/s take 20.48 cycles
      int pace = mask[p] ? 20_480 / port_gbps(p) : 0;
      tx_mon[p].line_mcycles = pace;
      merge[p].line_mcycles = pace;
    end
  endfunction

  // Counter set 4 against the model. A copy ended early on an errored frame
  // may also have counted as an underrun, so UNDERRUN is checked within that
  // range. On a port that may refuse copies, a frame whose header item found
  // no room falls back to store-and-forward unseen, so CUT_TX may be lower.
  // Every admitted copy counts once in CUT_TX, CUT_ERROR or CUT_FLUSH, which
  // is checked where no copy may be refused or dropped at the gate.
  task automatic check_cut_counters();
    longint frames[CUT_KINDS], octets[CUT_KINDS];
    logic [7:0] mask;
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint sum;
      for (int kind = 0; kind < CUT_KINDS; kind++) begin
        regs.cut_counter(p, kind, frames[kind], octets[kind]);
        if (kind == CNT_CUT_TX && tolerant[p][TOLERATE_REFUSED])
          check(frames[kind] <= gg_model_cut_count(p, kind) &&
                frames[kind] >= gg_model_cut_count(p, kind) - gg_model_cut_tx_unsure(p) &&
                octets[kind] <= gg_model_cut_octets(p, kind),
                $sformatf("port %0d: CUT_TX reads %0d frames, %0d octets, model %0d to %0d frames, %0d octets at most",
                          p, frames[kind], octets[kind], gg_model_cut_count(p, kind) - gg_model_cut_tx_unsure(p),
                          gg_model_cut_count(p, kind), gg_model_cut_octets(p, kind)));
        else if (kind == CNT_UNDERRUN)
          check(frames[kind] >= gg_model_cut_count(p, kind) &&
                frames[kind] <= gg_model_cut_count(p, kind) + gg_model_underruns_maybe(p) && octets[kind] == 0,
                $sformatf("port %0d: UNDERRUN reads %0d frames, %0d octets, model %0d to %0d frames", p,
                          frames[kind], octets[kind], gg_model_cut_count(p, kind),
                          gg_model_cut_count(p, kind) + gg_model_underruns_maybe(p)));
        else
          check(frames[kind] == gg_model_cut_count(p, kind) && octets[kind] == gg_model_cut_octets(p, kind),
                $sformatf("port %0d: cut-through kind %0d reads %0d frames, %0d octets, model %0d, %0d", p, kind,
                          frames[kind], octets[kind], gg_model_cut_count(p, kind), gg_model_cut_octets(p, kind)));
      end
      sum = frames[CNT_CUT_TX] + frames[CNT_CUT_ERROR] + frames[CNT_CUT_FLUSH];
      if (tolerant[p] == 0)
        check(sum == gg_model_cut_admitted(p) - gg_model_cut_missing(p),
              $sformatf("port %0d: %0d cut-through copies counted in CUT_TX, CUT_ERROR and CUT_FLUSH, %0d admitted",
                        p, sum, gg_model_cut_admitted(p) - gg_model_cut_missing(p)));
      regs.cut_mask(p, mask);
      check(int'(mask) == gg_model_cut_prio_mask(p),
            $sformatf("port %0d: CUT_MASK %02h, model %02h", p, mask, gg_model_cut_prio_mask(p)));
    end
    $display("cut-through: %0d frames, %0d copies ended early", gg_model_cut_frames(),
             scoreboard.cut_errors.sum());
  endtask

  // The first access is offered in the first cycle after reset ends, and its
  // handshake must come in the cycle init_done rises.
  task automatic wait_init();
    logic [31:0] value;
    int delay = axil.max_delay;
    axil.max_delay = 0;
    regs.read(REG_ID, value);
    axil.max_delay = delay;
    in_reset = 1'b0;
    check(value == ID_VALUE, $sformatf("ID reads %08h", value));
    check(axil.last_read_cycle == reset_release_cycle + TIME_ZERO_DELAY + gg_init_cycles(NUM_CELLS),
          $sformatf("first read taken in cycle %0d after reset, init_done is due in %0d",
                    axil.last_read_cycle - reset_release_cycle - TIME_ZERO_DELAY, gg_init_cycles(NUM_CELLS)));
  endtask


  `include "gg_tests.svh"
  `include "gg_tests_review.svh"
  `include "gg_tests_mutants.svh"
  `include "gg_tests_features.svh"
  `include "gg_tests_regbus.svh"
  `include "gg_tests_tas.svh"
  `include "gg_tests_release.svh"
  `include "gg_tests_frer.svh"
  `include "gg_tests_review17.svh"
  `include "gg_tests_preempt.svh"
  `include "gg_tests_buffer.svh"
  `include "gg_tests_cbs.svh"
  `include "gg_tests_cut_model.svh"
  `include "gg_tests_cut.svh"
  `include "gg_tests_limits.svh"

  initial begin
    string name;
    longint limit;
    int cut_plusarg;

    // the interface handles are set by the port blocks at time zero
    #1;
    gg_model_init(NUM_PORTS, NUM_INST, NUM_CELLS);
    gg_model_set_features(int'(EN_SGATE), int'(EN_CBS), int'(EN_TAS));
    gg_model_set_frer(int'(EN_FRER));
    gg_model_set_preempt(int'(EN_PREEMPT), int'(PMAC_PORTS));
    gg_model_set_cut(int'(EN_CUT));
    scoreboard = new(NUM_PORTS);
    axil = new(axil_if);
    regs = new(axil);
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_drv[p] = new(rx_vif[p], p, port_gbps(p));
      tx_mon[p] = new(tx_vif[p], p, scoreboard);
      pmac_rx_drv[p] = new(pmac_rx_vif[p], p, port_gbps(p));
      merge[p] = new(tx_vif[p], pmac_tx_vif[p], p, scoreboard);
    end
    axil.idle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        rx_drv[port].run();
        tx_mon[port].run();
        pmac_rx_drv[port].run();
        merge[port].run();
      join_none
    end
    if ($value$plusargs("watchdog=%d", limit)) watchdog_cycles = limit;
    if ($value$plusargs("cut=%d", cut_plusarg)) cut_random = cut_plusarg != 0;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    $display("test %s: %0d ports, %0d instances, %0d cells, gates %0d, shaper %0d, time-aware gate %0d, FRER %0d, preemption %0d on ports %04h",
             name, NUM_PORTS, NUM_INST, NUM_CELLS, EN_SGATE, EN_CBS, EN_TAS, EN_FRER, EN_PREEMPT,
             EN_PREEMPT ? PMAC_PORTS : 16'h0);
    if (is_mutant_test(name)) run_mutant_test(name);
    else if (is_feature_test(name)) run_feature_test(name);
    else if (is_regbus_test(name)) run_regbus_test(name);
    else if (is_tas_test(name)) run_tas_test(name);
    else if (is_release_test(name)) run_release_test(name);
    else if (is_frer_test(name)) run_frer_test(name);
    else if (is_review17_test(name)) run_review17_test(name);
    else if (is_cbs_test(name)) run_cbs_test(name);
    else if (is_preempt_test(name)) run_preempt_test(name);
    else if (is_buffer_test(name)) run_buffer_test(name);
    else if (is_cut_model_test(name)) run_cut_model_test(name);
    else if (is_cut_test(name)) run_cut_test(name);
    else if (is_limits_test(name)) run_limits_test(name);
    else run_test(name);
    finish_test();
  end

endmodule
