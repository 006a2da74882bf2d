// Stream gates. The lists of all gates sit in one RAM, and each gate keeps in
// flops only the state it shows, the end of its current entry and the state
// of the entry after it, so every gate can switch on its own in the cycle its
// entry ends. A shared fetch pipeline reads the next entry after every switch,
// and a shared remainder places new lists on their cycle boundary. For the
// frame check each gate also keeps its state before the last change and the
// local time of that change, until the sweep marks the change settled.
module gg_psfp_gate
  import gg_pkg::*;
  import gg_psfp_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input gg_time_t     tb_now,
    // The lists run in whole ns, so the fraction bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_ptp_time_t tb_ptp_now,
    /* verilator lint_on UNUSEDSIGNAL */

    // Clearing after reset
    input logic                      init_busy,
    input logic [SG_LIST_ADDR_W-1:0] init_index,

    // Ordered item at the filter's second stage. Only its command, sweep and
    // time fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_item_t item_s1,
    /* verilator lint_on UNUSEDSIGNAL */

    // Gate view for a frame
    input  logic          [SGATE_W-1:0] view_gate,
    output psfp_sg_view_t               view,

    // Read-back, one cycle after item_s1
    output logic [CMD_DATA_W-1:0] gate_rsp_s2
);

  localparam int GATE_DATA_W = $bits(psfp_sgate_t) - 1;
  localparam logic [CMD_INDEX_W-1:0] GCL_INDEX_LIMIT = CMD_INDEX_W'(NUM_SGATES * SGATE_LIST);

  logic cmd_sgate;
  logic cmd_gcl;
  logic cmd_write;
  logic cmd_read;
  logic [SGATE_W-1:0] cmd_gate;
  logic [SGATE_W-1:0] gcl_gate;
  logic [SG_INDEX_W-1:0] gcl_entry;
  // The reserved bits of the gate entry are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  psfp_sgate_t cmd_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  psfp_sgate_entry_t cmd_entry;

  logic admin_wr_en;
  logic [SGATE_W-1:0] admin_wr_addr;
  logic [GATE_DATA_W-1:0] admin_wr_data;
  logic [GATE_DATA_W-1:0] admin_rd_data;

  logic list_read;
  logic list_wr_en;
  logic [SG_LIST_ADDR_W-1:0] list_wr_addr;
  psfp_sgate_entry_t list_wr_data;
  logic [SG_LIST_ADDR_W-1:0] list_admin_addr;
  logic list_rd_en;
  logic [SG_LIST_ADDR_W-1:0] list_rd_addr;
  psfp_sgate_entry_t list_rd_data;

  logic [SG_NS_W-1:0] now_q;

  // Config change decode
  logic change_write;
  logic admin_valid;
  psfp_sg_place_t start_job;
  logic start_valid_q;
  psfp_sg_place_t start_job_q;
  logic [SG_NS_W-1:0] base_lead;
  logic base_ahead;
  logic [NUM_SGATES-1:0] direct_accept;
  logic [NUM_SGATES-1:0] place_accept;
  logic [NUM_SGATES-1:0] stop_gate;
  logic [NUM_SGATES-1:0] start_gate;

  // Per-gate state
  psfp_sg_state_t [NUM_SGATES-1:0] state_q;
  psfp_sg_state_t [NUM_SGATES-1:0] prev_state_q;
  gg_time_t [NUM_SGATES-1:0] change_time_q;
  logic [NUM_SGATES-1:0] settled_q;
  logic [NUM_SGATES-1:0] changed_q;
  logic [NUM_SGATES-1:0] running_q;
  logic [NUM_SGATES-1:0] bank_q;
  logic [NUM_SGATES-1:0] service_q;
  logic [NUM_SGATES-1:0] fresh_q;
  logic [NUM_SGATES-1:0][SG_NS_W-1:0] end_q;
  psfp_sg_state_t [NUM_SGATES-1:0] next_state_q;
  logic [NUM_SGATES-1:0] pending_q;
  logic [NUM_SGATES-1:0] placed_q;
  logic [NUM_SGATES-1:0] first_ready_q;
  logic [NUM_SGATES-1:0][SG_GEN_W-1:0] generation_q;
  logic [NUM_SGATES-1:0][SG_NS_W-1:0] boundary_q;
  psfp_sg_state_t [NUM_SGATES-1:0] first_state_q;

  logic [NUM_SGATES-1:0] switch_due;
  logic [NUM_SGATES-1:0] advance_due;
  logic [NUM_SGATES-1:0] switch_now;
  logic [NUM_SGATES-1:0] advance_now;
  logic [NUM_SGATES-1:0] gate_event;
  logic [NUM_SGATES-1:0] prime_request;

  // Shared engines
  psfp_sg_sched_t sched_wr_data;
  logic place_push;
  psfp_sg_place_t place_job;
  logic place_full;
  logic place_done;
  logic [SGATE_W-1:0] place_gate;
  logic [SG_GEN_W-1:0] place_generation;
  logic [SG_NS_W-1:0] place_boundary;

  logic fetch_rd_en;
  logic [SG_LIST_ADDR_W-1:0] fetch_rd_addr;
  logic service_done;
  logic [SGATE_W-1:0] service_gate;
  logic [SG_NS_W-1:0] service_end;
  psfp_sg_state_t service_next_state;
  logic prime_done;
  logic [SGATE_W-1:0] prime_gate;
  psfp_sg_state_t prime_state;

  logic sweep_hit;
  gg_time_t sweep_bound;

  logic rsp_sgate_q;
  logic rsp_gcl_q;
  logic [SGATE_W-1:0] rsp_gate_q;

  // Command decode
  assign cmd_write = item_s1.kind == ITEM_CMD && item_s1.cmd.op == CMD_WRITE;
  assign cmd_read = item_s1.kind == ITEM_CMD && item_s1.cmd.op == CMD_READ;
  assign cmd_sgate = item_s1.cmd.table_id == TBL_SGATE &&
        item_s1.cmd.index < CMD_INDEX_W'(NUM_SGATES);
  assign cmd_gcl = item_s1.cmd.table_id == TBL_SGATE_GCL && item_s1.cmd.index < GCL_INDEX_LIMIT;
  assign cmd_gate = SGATE_W'(item_s1.cmd.index);
  assign gcl_gate = SGATE_W'(item_s1.cmd.index >> SG_INDEX_W);
  assign gcl_entry = SG_INDEX_W'(item_s1.cmd.index);
  assign cmd_cfg = psfp_sgate_t'(item_s1.cmd.data[$bits(psfp_sgate_t)-1:0]);
  assign cmd_entry = psfp_sgate_entry_t'(item_s1.cmd.data[$bits(psfp_sgate_entry_t)-1:0]);

  // Admin parameters as written, for read-back
  assign admin_wr_en = init_busy || (cmd_write && cmd_sgate);
  assign admin_wr_addr = init_busy ? SGATE_W'(init_index) : cmd_gate;
  assign admin_wr_data = init_busy ? '0 : item_s1.cmd.data[GATE_DATA_W:1];

  gg_ram_1r1w #(
      .DEPTH(NUM_SGATES),
      .WIDTH(GATE_DATA_W)
  ) u_admin (
      .clk    (clk),
      .rd_en  (cmd_read && cmd_sgate),
      .rd_addr(cmd_gate),
      .rd_data(admin_rd_data),
      .wr_en  (admin_wr_en),
      .wr_addr(admin_wr_addr),
      .wr_data(admin_wr_data)
  );

  // Lists of every gate, both banks. Software reaches the bank that is not
  // running and wins the read port over the fetch.
  assign list_admin_addr = {gcl_gate, !bank_q[gcl_gate], gcl_entry};
  assign list_read = cmd_read && cmd_gcl;
  assign list_wr_en = init_busy || (cmd_write && cmd_gcl);
  assign list_wr_addr = init_busy ? init_index : list_admin_addr;
  assign list_wr_data = init_busy ? '0 : cmd_entry;
  assign list_rd_en = list_read || fetch_rd_en;
  assign list_rd_addr = list_read ? list_admin_addr : fetch_rd_addr;

  gg_ram_1r1w #(
      .DEPTH(NUM_SGATES * 2 * SGATE_LIST),
      .WIDTH($bits(psfp_sgate_entry_t))
  ) u_list (
      .clk    (clk),
      .rd_en  (list_rd_en),
      .rd_addr(list_rd_addr),
      .rd_data(list_rd_data),
      .wr_en  (list_wr_en),
      .wr_addr(list_wr_addr),
      .wr_data(list_wr_data)
  );

  // gPTP time in whole ns, as of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= tb_ptp_now[PTP_TIME_W-1-:SG_NS_W];
    end
  end

  // Config changes. A change that cannot run stops the gate at once. For
  // any other, the cycle after, a base time past the lead is the boundary
  // itself and an earlier one goes to the shared remainder.
  assign change_write = !init_busy && cmd_write && cmd_sgate && cmd_cfg.config_change;
  assign admin_valid = cmd_cfg.enable && cmd_cfg.cycle_time != '0 && cmd_cfg.length != '0 &&
      cmd_cfg.length <= SG_LENGTH_W'(SGATE_LIST);

  always_comb begin
    stop_gate = '0;
    start_gate = '0;
    stop_gate[cmd_gate] = change_write && !admin_valid;
    start_gate[cmd_gate] = change_write && admin_valid;
  end

  assign start_job = '{
          gate: cmd_gate,
          generation: generation_q[cmd_gate] + 1'b1,
          now: now_q,
          base_time: cmd_cfg.base_time,
          cycle_time: cmd_cfg.cycle_time
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
      start_job_q   <= '0;
    end else begin
      start_valid_q <= change_write && admin_valid;
      if (change_write && admin_valid) begin
        start_job_q <= start_job;
      end
    end
  end

  assign base_lead  = start_job_q.base_time - start_job_q.now - SG_CHANGE_LEAD;
  assign base_ahead = base_lead != '0 && !base_lead[SG_NS_W-1];
  assign place_push = start_valid_q && !base_ahead;
  assign place_job  = start_job_q;

  // A boundary is taken only by the latest change of its gate
  for (genvar g = 0; g < NUM_SGATES; g++) begin : g_accept
    assign direct_accept[g] = start_valid_q && base_ahead && start_job_q.gate == SGATE_W'(g) &&
        start_job_q.generation == generation_q[g] && pending_q[g] && !placed_q[g];
    assign place_accept[g] = direct_accept[g] || (place_done && place_gate == SGATE_W'(g) &&
        place_generation == generation_q[g] && pending_q[g] && !placed_q[g]);
  end

  gg_psfp_gate_place u_place (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (place_push),
      .job            (place_job),
      .job_full       (place_full),
      .done_valid     (place_done),
      .done_gate      (place_gate),
      .done_generation(place_generation),
      .done_boundary  (place_boundary)
  );

  // Due checks, every gate in parallel. The switch to a new list wins over
  // the end of an entry of the old one.
  for (genvar g = 0; g < NUM_SGATES; g++) begin : g_due
    assign switch_due[g]  = pending_q[g] && first_ready_q[g] && now_q >= boundary_q[g];
    assign advance_due[g] = running_q[g] && !service_q[g] && now_q >= end_q[g];
  end

  assign switch_now = switch_due & ~stop_gate;
  assign advance_now = advance_due & ~switch_due & ~stop_gate;
  assign gate_event = stop_gate | switch_now | advance_now;
  assign prime_request = pending_q & placed_q & ~first_ready_q;

  assign sched_wr_data = '{cycle_time: cmd_cfg.cycle_time, length: cmd_cfg.length};

  gg_psfp_gate_fetch u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .service_request   (service_q),
      .prime_request     (prime_request),
      .gate_bank         (bank_q),
      .gate_fresh        (fresh_q),
      .gate_start        (end_q),
      .service_flush     (stop_gate | switch_now),
      .prime_flush       (stop_gate | start_gate),
      .sched_wr_en       (change_write && admin_valid),
      .sched_wr_gate     (cmd_gate),
      .sched_wr_bank     (!(bank_q[cmd_gate] ^ switch_now[cmd_gate])),
      .sched_wr_data     (sched_wr_data),
      .list_port_busy    (list_read),
      .list_rd_en        (fetch_rd_en),
      .list_rd_addr      (fetch_rd_addr),
      .list_rd_data      (list_rd_data),
      .service_done      (service_done),
      .service_gate      (service_gate),
      .service_end       (service_end),
      .service_next_state(service_next_state),
      .prime_done        (prime_done),
      .prime_gate        (prime_gate),
      .prime_state       (prime_state)
  );

  // Gate state and schedule position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      prev_state_q <= '0;
      running_q <= '0;
      bank_q <= '0;
      service_q <= '0;
      fresh_q <= '0;
      end_q <= '0;
      next_state_q <= '0;
    end else begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (stop_gate[g]) begin
          state_q[g] <= cmd_cfg.init_state;
        end else if (switch_now[g]) begin
          state_q[g] <= first_state_q[g];
        end else if (advance_now[g]) begin
          state_q[g] <= next_state_q[g];
        end
        if (gate_event[g]) begin
          prev_state_q[g] <= state_q[g];
        end

        if (stop_gate[g]) begin
          running_q[g] <= 1'b0;
          service_q[g] <= 1'b0;
          fresh_q[g]   <= 1'b0;
        end else if (switch_now[g]) begin
          running_q[g] <= 1'b1;
          bank_q[g] <= !bank_q[g];
          end_q[g] <= boundary_q[g];
          service_q[g] <= 1'b1;
          fresh_q[g] <= 1'b1;
        end else if (advance_now[g]) begin
          service_q[g] <= 1'b1;
        end else if (service_done && service_gate == SGATE_W'(g)) begin
          end_q[g] <= service_end;
          next_state_q[g] <= service_next_state;
          service_q[g] <= 1'b0;
          fresh_q[g] <= 1'b0;
        end
      end
    end
  end

  // Pending config change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      placed_q <= '0;
      first_ready_q <= '0;
      generation_q <= '0;
      first_state_q <= '0;
    end else begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (stop_gate[g]) begin
          pending_q[g] <= 1'b0;
          placed_q[g] <= 1'b0;
          first_ready_q[g] <= 1'b0;
        end else if (start_gate[g]) begin
          pending_q[g] <= 1'b1;
          placed_q[g] <= 1'b0;
          first_ready_q[g] <= 1'b0;
          generation_q[g] <= generation_q[g] + 1'b1;
        end else if (switch_now[g]) begin
          pending_q[g] <= 1'b0;
          placed_q[g] <= 1'b0;
          first_ready_q[g] <= 1'b0;
        end else begin
          if (place_accept[g]) begin
            placed_q[g] <= 1'b1;
          end
          if (prime_done && prime_gate == SGATE_W'(g)) begin
            first_state_q[g] <= prime_state;
            first_ready_q[g] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_q <= '0;
    end else begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (place_accept[g]) begin
          boundary_q[g] <= direct_accept[g] ? start_job_q.base_time : place_boundary;
        end
      end
    end
  end

  // Change tracking for the frame check. In the first cycle of a new state
  // the change time is the current local time, taken straight from tb_now.
  assign sweep_bound = item_s1.now - SWEEP_HORIZON;
  assign sweep_hit   = item_s1.kind == ITEM_SWEEP && item_s1.sweep_index < CMD_INDEX_W'(NUM_SGATES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      changed_q <= '0;
      change_time_q <= '0;
      settled_q <= '1;
    end else begin
      changed_q <= gate_event;
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (changed_q[g]) begin
          change_time_q[g] <= tb_now;
          settled_q[g] <= 1'b0;
        end else if (sweep_hit && item_s1.sweep_index[SGATE_W-1:0] == SGATE_W'(g) && gg_time_after(
                sweep_bound, change_time_q[g]
            )) begin
          settled_q[g] <= 1'b1;
        end
      end
    end
  end

  assign view = '{
          state: state_q[view_gate],
          prev_state: prev_state_q[view_gate],
          change_time: changed_q[view_gate] ? tb_now : change_time_q[view_gate],
          settled: settled_q[view_gate] && !changed_q[view_gate]
      };

  // Read-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_sgate_q <= 1'b0;
      rsp_gcl_q   <= 1'b0;
      rsp_gate_q  <= '0;
    end else begin
      rsp_sgate_q <= cmd_read && cmd_sgate;
      rsp_gcl_q   <= list_read;
      rsp_gate_q  <= cmd_gate;
    end
  end

  always_comb begin
    gate_rsp_s2 = '0;
    if (rsp_sgate_q) begin
      gate_rsp_s2[GATE_DATA_W:1] = admin_rd_data;
      gate_rsp_s2[128] = pending_q[rsp_gate_q];
      gate_rsp_s2[129] = running_q[rsp_gate_q];
      gate_rsp_s2[134:130] = state_q[rsp_gate_q];
    end else if (rsp_gcl_q) begin
      gate_rsp_s2[31:0]  = list_rd_data.interval;
      gate_rsp_s2[36:32] = list_rd_data.state;
    end
  end

endmodule
