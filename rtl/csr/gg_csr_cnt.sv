// Per-port, per-stream, per-recovery-function, preemption and cut-through
// 64-bit counters in RAM with an atomic snapshot. Each set has a three-stage read-modify-write
// pipeline with bypasses. The port and stream sets are fed by ingress events,
// the port set also by per-port accumulators of transmitted, refused and
// gate-dropped copies that are drained in turn, and the FRER set by recovery
// events. A snapshot flips a phase bit, after which the first update of each
// entry, or a sweep, copies its old value to the snapshot bank.
module gg_csr_cnt
  import gg_pkg::*;
#(
    parameter  int                   NUM_PORTS  = 13,
    parameter  int                   NUM_INST   = 512,
    parameter  logic [MAX_PORTS-1:0] PMAC_PORTS = '0,
    parameter  bit                   EN_CUT     = 1'b1,
    localparam int                   NUM_PMAC   = gg_pmac_count(PMAC_PORTS),
    localparam int                   NUM_SRC    = NUM_PORTS + NUM_PMAC
) (
    input logic clk,
    input logic rst_n,

    output logic cnt_clear_done,
    input  logic snap_start,
    output logic snap_busy,
    output logic snap_done,

    input  logic                   rd_en,
    input  logic [            2:0] rd_set,
    input  logic [CMD_INDEX_W-1:0] rd_index,
    input  logic [            3:0] rd_word,
    output logic [ CSR_DATA_W-1:0] rd_data,

    input logic                       in_evt_valid,
    input gg_in_evt_t                 in_evt,
    input logic       [NUM_PORTS-1:0] drop_valid,
    input gg_len_t                    drop_len,
    input logic       [  NUM_SRC-1:0] tx_valid,
    input gg_len_t    [  NUM_SRC-1:0] tx_len,
    input logic       [  NUM_SRC-1:0] gate_drop_valid,
    input gg_len_t    [  NUM_SRC-1:0] gate_drop_len,
    input logic       [NUM_PORTS-1:0] hold_valid,

    input logic        [  NUM_SRC-1:0] cut_valid,
    input gg_cut_evt_e [  NUM_SRC-1:0] cut_evt,
    input logic        [NUM_PORTS-1:0] bound_valid,

    input logic         frer_evt_valid,
    input gg_frer_evt_t frer_evt
);

  localparam int CNT_W = 64;
  localparam int KINDS = 16;
  localparam int KIND_TX = 12;
  localparam int KIND_REFUSED = 13;
  localparam int KIND_GATE_DROP = 14;
  localparam int KIND_FRER_DROP = 15;
  localparam int PORT_DEPTH = NUM_PORTS * KINDS;
  localparam int PORT_ADDR_W = $clog2(PORT_DEPTH);
  localparam int STREAM_ADDR_W = (NUM_INST > 1) ? $clog2(NUM_INST) : 1;
  localparam int STREAM_CNTS = 8;
  localparam int NUM_FUNCS = NUM_INST / 2;
  localparam int FRER_ADDR_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int FRER_CNTS = 8;
  localparam int FRER_CNT_LOST = 4;
  localparam int ACC_KINDS = 3;
  localparam int NUM_ACC = ACC_KINDS * NUM_PORTS;
  localparam int ACC_IDX_W = $clog2(NUM_ACC);
  localparam int ACC_FRAMES_W = 16;
  localparam int ACC_OCTETS_W = LEN_W + 16;
  localparam int ACC_LEN_W = LEN_W + 1;
  localparam int PMAC_DEPTH = NUM_PORTS * PMAC_KINDS;
  localparam int PMAC_ADDR_W = $clog2(PMAC_DEPTH);
  localparam int CUT_DEPTH = NUM_PORTS * 8;
  localparam int CUT_ADDR_W = $clog2(CUT_DEPTH);
  localparam logic [2:0] SET_PORT = 3'd0;
  localparam logic [2:0] SET_FRER = 3'd1;
  localparam logic [2:0] SET_STREAM = 3'd2;
  localparam logic [2:0] SET_PMAC = 3'd3;
  localparam logic [2:0] SET_CUT = 3'd4;
  localparam int CLEAR_DEPTH = (PORT_DEPTH > NUM_INST) ? PORT_DEPTH : NUM_INST;
  localparam int CLEAR_W = $clog2(CLEAR_DEPTH + 1);
  localparam int EVT_FIFO_DEPTH = 4;

  typedef struct packed {
    logic [CNT_W-1:0] frames;
    logic [CNT_W-1:0] octets;
  } port_entry_t;

  typedef logic [STREAM_CNTS-1:0][CNT_W-1:0] stream_entry_t;

  typedef struct packed {
    logic                    valid;
    logic                    phase;
    logic [PORT_ADDR_W-1:0]  addr;
    logic [ACC_FRAMES_W-1:0] frames;
    logic [ACC_OCTETS_W-1:0] octets;
  } port_op_t;

  typedef logic [FRER_CNTS-1:0][CNT_W-1:0] frer_entry_t;

  typedef struct packed {
    logic                     valid;
    logic                     phase;
    logic [STREAM_ADDR_W-1:0] addr;
    logic [STREAM_CNTS-1:0]   incr;
  } stream_op_t;

  typedef struct packed {
    logic                                  valid;
    logic                                  phase;
    logic [FRER_ADDR_W-1:0]                addr;
    logic [FRER_CNTS-1:0][FRER_LOST_W-1:0] add;
  } frer_op_t;

  typedef struct packed {
    logic       phase;
    gg_in_evt_t evt;
  } evt_entry_t;

  typedef struct packed {
    logic         phase;
    gg_frer_evt_t evt;
  } frer_entry_evt_t;

  // Reset clear of both banks
  logic               clear_q;
  logic [CLEAR_W-1:0] clear_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q      <= 1'b1;
      clear_addr_q <= '0;
    end else if (clear_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == CLEAR_W'(CLEAR_DEPTH - 1)) begin
        clear_q <= 1'b0;
      end
    end
  end

  assign cnt_clear_done = !clear_q;

  // Event input registers
  logic                         in_evt_valid_q;
  gg_in_evt_t                   in_evt_q;
  logic         [NUM_PORTS-1:0] drop_valid_q;
  gg_len_t                      drop_len_q;
  logic         [  NUM_SRC-1:0] tx_valid_q;
  gg_len_t      [  NUM_SRC-1:0] tx_len_q;
  logic         [  NUM_SRC-1:0] gate_drop_valid_q;
  gg_len_t      [  NUM_SRC-1:0] gate_drop_len_q;
  logic         [NUM_PORTS-1:0] hold_valid_q;
  logic                         frer_evt_valid_q;
  gg_frer_evt_t                 frer_evt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_evt_valid_q    <= 1'b0;
      drop_valid_q      <= '0;
      tx_valid_q        <= '0;
      gate_drop_valid_q <= '0;
      hold_valid_q      <= '0;
      frer_evt_valid_q  <= 1'b0;
    end else begin
      in_evt_valid_q    <= in_evt_valid;
      drop_valid_q      <= drop_valid;
      tx_valid_q        <= tx_valid;
      gate_drop_valid_q <= gate_drop_valid;
      hold_valid_q      <= hold_valid;
      frer_evt_valid_q  <= frer_evt_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_evt_valid) begin
      in_evt_q <= in_evt;
    end
    if (frer_evt_valid) begin
      frer_evt_q <= frer_evt;
    end
    if (drop_valid != '0) begin
      drop_len_q <= drop_len;
    end
    for (int p = 0; p < NUM_SRC; p++) begin
      if (tx_valid[p]) begin
        tx_len_q[p] <= tx_len[p];
      end
      if (gate_drop_valid[p]) begin
        gate_drop_len_q[p] <= gate_drop_len[p];
      end
    end
  end

  // Snapshot phase
  logic                                      pmac_sweep_busy;
  logic                                      cut_sweep_busy;
  logic                                      phase_q;
  logic                                      snap_busy_q;
  logic                                      port_sweep_q;
  logic                                      stream_sweep_q;
  logic                                      frer_sweep_q;
  logic       [             PORT_ADDR_W-1:0] port_sweep_addr_q;
  logic       [           STREAM_ADDR_W-1:0] stream_sweep_addr_q;
  logic       [             FRER_ADDR_W-1:0] frer_sweep_addr_q;

  // Ingress event queue. Both pipelines pop it together, ahead of everything
  // else, so a sweep op never overtakes an event that came before it.
  evt_entry_t                                evt_head;
  logic                                      evt_empty;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, which checks that the queue never overflows.
  logic                                      evt_full;
  logic       [$clog2(EVT_FIFO_DEPTH+1)-1:0] evt_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                      evt_pop;

  gg_fifo #(
      .WIDTH($bits(evt_entry_t)),
      .DEPTH(EVT_FIFO_DEPTH)
  ) u_evt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (in_evt_valid_q),
      .push_data({phase_q, in_evt_q}),
      .full     (evt_full),
      .pop      (evt_pop),
      .pop_data (evt_head),
      .empty    (evt_empty),
      .count    (evt_count)
  );

  assign evt_pop = !evt_empty && !clear_q;

  // Recovery event queue, popped ahead of the FRER sweep for the same reason
  frer_entry_evt_t                                frer_head;
  logic                                           frer_empty;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, which checks that the queue never overflows.
  logic                                           frer_full;
  logic            [$clog2(EVT_FIFO_DEPTH+1)-1:0] frer_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           frer_pop;

  gg_fifo #(
      .WIDTH($bits(frer_entry_evt_t)),
      .DEPTH(EVT_FIFO_DEPTH)
  ) u_frer_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (frer_evt_valid_q),
      .push_data({phase_q, frer_evt_q}),
      .full     (frer_full),
      .pop      (frer_pop),
      .pop_data (frer_head),
      .empty    (frer_empty),
      .count    (frer_count)
  );

  assign frer_pop = !frer_empty && !clear_q;

  // Copy accumulators, one bank per kind: transmitted, refused, gate-dropped
  gg_drop_evt_t [NUM_ACC-1:0] acc_q;
  gg_drop_evt_t [NUM_ACC-1:0] acc_next;
  gg_drop_evt_t [NUM_ACC-1:0] pend_q;
  logic [NUM_ACC-1:0][1:0] acc_incoming;
  logic [NUM_ACC-1:0][ACC_LEN_W-1:0] acc_incoming_len;
  logic [NUM_ACC-1:0] drain_req;
  logic [NUM_ACC-1:0] drain_gnt;
  logic [ACC_IDX_W-1:0] drain_index;
  logic drain_any;
  logic drain_take;
  gg_drop_evt_t drain_value;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      acc_incoming[p] = {1'b0, tx_valid_q[p]};
      acc_incoming_len[p] = tx_valid_q[p] ? ACC_LEN_W'(tx_len_q[p]) : '0;
      acc_incoming[NUM_PORTS+p] = {1'b0, drop_valid_q[p]};
      acc_incoming_len[NUM_PORTS+p] = drop_valid_q[p] ? ACC_LEN_W'(drop_len_q) : '0;
      acc_incoming[2*NUM_PORTS+p] = {1'b0, gate_drop_valid_q[p]};
      acc_incoming_len[2*NUM_PORTS+p] = gate_drop_valid_q[p] ? ACC_LEN_W'(gate_drop_len_q[p]) : '0;
    end
    for (int i = 0; i < NUM_PMAC; i++) begin
      int port;
      port = gg_pmac_port(PMAC_PORTS, i);
      if (tx_valid_q[NUM_PORTS+i]) begin
        acc_incoming[port] = acc_incoming[port] + 1'b1;
        acc_incoming_len[port] = acc_incoming_len[port] + ACC_LEN_W'(tx_len_q[NUM_PORTS+i]);
      end
      if (gate_drop_valid_q[NUM_PORTS+i]) begin
        acc_incoming[2*NUM_PORTS+port] = acc_incoming[2*NUM_PORTS+port] + 1'b1;
        acc_incoming_len[2*NUM_PORTS+port] = acc_incoming_len[2*NUM_PORTS+port] +
            ACC_LEN_W'(gate_drop_len_q[NUM_PORTS+i]);
      end
    end
    for (int i = 0; i < NUM_ACC; i++) begin
      drain_req[i] = acc_q[i].frames != '0;
    end
  end

  gg_rr_arb #(
      .N(NUM_ACC)
  ) u_drain_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (drain_req),
      .advance  (drain_take),
      .gnt      (drain_gnt),
      .gnt_index(drain_index),
      .gnt_valid(drain_any)
  );

  always_comb begin
    for (int i = 0; i < NUM_ACC; i++) begin
      acc_next[i] = (drain_take && drain_gnt[i]) ? '0 : acc_q[i];
      acc_next[i].frames = acc_next[i].frames + ACC_FRAMES_W'(acc_incoming[i]);
      acc_next[i].octets = acc_next[i].octets + ACC_OCTETS_W'(acc_incoming_len[i]);
    end
  end

  always_comb begin
    drain_value = '0;
    for (int i = 0; i < NUM_ACC; i++) begin
      if (drain_gnt[i]) begin
        drain_value = acc_q[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q  <= '0;
      pend_q <= '0;
    end else begin
      acc_q <= acc_next;
      if (snap_start && !snap_busy_q) begin
        pend_q <= acc_next;
      end
    end
  end

  // Port pipeline issue, events first
  port_op_t port_s0;
  port_op_t port_s1_q;
  port_op_t port_s2_q;
  logic sweep_turn_q;
  logic port_sweep_take;
  logic [PORT_ADDR_W-1:0] drain_addr;

  // Accumulator index to counter address and back
  function automatic logic [PORT_ADDR_W-1:0] acc_addr(logic [ACC_IDX_W-1:0] index);
    logic [ACC_IDX_W-1:0] port;
    logic [3:0] kind;
    if (index >= ACC_IDX_W'(2 * NUM_PORTS)) begin
      port = index - ACC_IDX_W'(2 * NUM_PORTS);
      kind = 4'(KIND_GATE_DROP);
    end else if (index >= ACC_IDX_W'(NUM_PORTS)) begin
      port = index - ACC_IDX_W'(NUM_PORTS);
      kind = 4'(KIND_REFUSED);
    end else begin
      port = index;
      kind = 4'(KIND_TX);
    end
    return PORT_ADDR_W'(port) * PORT_ADDR_W'(KINDS) + PORT_ADDR_W'(kind);
  endfunction

  // The three drop codes of recovery share kind 15, because 12 to 14 are taken
  // by the egress kinds. The reception limit drop has no port kind and counts
  // in the preemption set alone.
  function automatic logic [3:0] in_kind(gg_drop_e drop);
    case (drop)
      DROP_FRER_DUP, DROP_FRER_ROGUE, DROP_FRER_NOSEQ: return 4'(KIND_FRER_DROP);
      default: return 4'(drop);
    endcase
  endfunction

  assign port_sweep_take = !clear_q && evt_empty && port_sweep_q && (sweep_turn_q || !drain_any);
  assign drain_take = !clear_q && evt_empty && drain_any && !port_sweep_take;
  assign drain_addr = acc_addr(drain_index);

  always_comb begin
    port_s0 = '0;
    port_s0.phase = phase_q;
    if (evt_pop) begin
      port_s0.valid = evt_head.evt.drop != DROP_RX_PMAC_LIMIT;
      port_s0.phase = evt_head.phase;
      port_s0.addr = PORT_ADDR_W'(evt_head.evt.in_port) * PORT_ADDR_W'(KINDS) +
          PORT_ADDR_W'(in_kind(evt_head.evt.drop));
      port_s0.frames = ACC_FRAMES_W'(1);
      port_s0.octets = ACC_OCTETS_W'(evt_head.evt.len);
    end else if (port_sweep_take) begin
      port_s0.valid = 1'b1;
      port_s0.addr  = port_sweep_addr_q;
    end else if (drain_take) begin
      port_s0.valid  = 1'b1;
      port_s0.addr   = drain_addr;
      port_s0.frames = drain_value.frames;
      port_s0.octets = drain_value.octets;
    end
  end

  // Stream pipeline issue, events first
  stream_op_t stream_s0;
  logic stream_sweep_take;

  assign stream_sweep_take = !clear_q && evt_empty && stream_sweep_q;

  always_comb begin
    stream_s0 = '0;
    stream_s0.phase = phase_q;
    if (evt_pop && evt_head.evt.stream_hit) begin
      stream_s0.valid = 1'b1;
      stream_s0.phase = evt_head.phase;
      stream_s0.addr = STREAM_ADDR_W'(evt_head.evt.stream);
      stream_s0.incr[0] = 1'b1;
      stream_s0.incr[1] = evt_head.evt.drop == DROP_NONE;
      stream_s0.incr[2] = evt_head.evt.drop == DROP_SDU;
      stream_s0.incr[3] = evt_head.evt.drop == DROP_BLOCKED;
      stream_s0.incr[4] = evt_head.evt.drop == DROP_GATE;
      stream_s0.incr[5] = evt_head.evt.drop == DROP_RED;
      stream_s0.incr[6] = evt_head.evt.drop == DROP_RESIDENCE;
      stream_s0.incr[7] = evt_head.evt.color == COLOR_YELLOW;
    end else if (stream_sweep_take) begin
      stream_s0.valid = 1'b1;
      stream_s0.addr  = stream_sweep_addr_q;
    end
  end

  // FRER pipeline issue, events first
  frer_op_t frer_s0;
  logic frer_sweep_take;

  assign frer_sweep_take = !clear_q && frer_empty && frer_sweep_q;

  always_comb begin
    frer_s0 = '0;
    frer_s0.phase = phase_q;
    if (frer_pop) begin
      frer_s0.valid = 1'b1;
      frer_s0.phase = frer_head.phase;
      frer_s0.addr = FRER_ADDR_W'(frer_head.evt.func);
      frer_s0.add[0] = FRER_LOST_W'(frer_head.evt.passed);
      frer_s0.add[1] = FRER_LOST_W'(frer_head.evt.discarded);
      frer_s0.add[2] = FRER_LOST_W'(frer_head.evt.out_of_order);
      frer_s0.add[3] = FRER_LOST_W'(frer_head.evt.rogue);
      frer_s0.add[FRER_CNT_LOST] = frer_head.evt.lost;
      frer_s0.add[5] = FRER_LOST_W'(frer_head.evt.tagless);
      frer_s0.add[6] = FRER_LOST_W'(frer_head.evt.reset);
      frer_s0.add[7] = FRER_LOST_W'(frer_head.evt.latent_reset);
    end else if (frer_sweep_take) begin
      frer_s0.valid = 1'b1;
      frer_s0.addr  = frer_sweep_addr_q;
    end
  end

  // Snapshot control
  logic port_sweep_last;
  logic stream_sweep_last;
  logic frer_sweep_last;
  logic sweep_in_flight;
  logic [1:0] sweep_flight_q;

  assign port_sweep_last   = port_sweep_addr_q == PORT_ADDR_W'(PORT_DEPTH - 1);
  assign stream_sweep_last = stream_sweep_addr_q == STREAM_ADDR_W'(NUM_INST - 1);
  assign frer_sweep_last   = frer_sweep_addr_q == FRER_ADDR_W'(NUM_FUNCS - 1);
  assign sweep_in_flight   = sweep_flight_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q             <= 1'b0;
      snap_busy_q         <= 1'b0;
      snap_done           <= 1'b0;
      port_sweep_q        <= 1'b0;
      stream_sweep_q      <= 1'b0;
      frer_sweep_q        <= 1'b0;
      port_sweep_addr_q   <= '0;
      stream_sweep_addr_q <= '0;
      frer_sweep_addr_q   <= '0;
      sweep_turn_q        <= 1'b0;
      sweep_flight_q      <= '0;
    end else begin
      snap_done <= 1'b0;
      sweep_flight_q <= {
        sweep_flight_q[0], port_sweep_take || stream_sweep_take || frer_sweep_take
      };
      if (snap_start && !snap_busy_q) begin
        phase_q             <= !phase_q;
        snap_busy_q         <= 1'b1;
        port_sweep_q        <= 1'b1;
        stream_sweep_q      <= 1'b1;
        frer_sweep_q        <= 1'b1;
        port_sweep_addr_q   <= '0;
        stream_sweep_addr_q <= '0;
        frer_sweep_addr_q   <= '0;
      end else if (snap_busy_q && !port_sweep_q && !stream_sweep_q && !frer_sweep_q &&
                   !sweep_in_flight && !pmac_sweep_busy && !cut_sweep_busy) begin
        snap_busy_q <= 1'b0;
        snap_done   <= 1'b1;
      end
      if (port_sweep_take) begin
        port_sweep_addr_q <= port_sweep_addr_q + 1'b1;
        if (port_sweep_last) begin
          port_sweep_q <= 1'b0;
        end
      end
      if (stream_sweep_take) begin
        stream_sweep_addr_q <= stream_sweep_addr_q + 1'b1;
        if (stream_sweep_last) begin
          stream_sweep_q <= 1'b0;
        end
      end
      if (frer_sweep_take) begin
        frer_sweep_addr_q <= frer_sweep_addr_q + 1'b1;
        if (frer_sweep_last) begin
          frer_sweep_q <= 1'b0;
        end
      end
      if (port_sweep_take || drain_take) begin
        sweep_turn_q <= !port_sweep_take;
      end
    end
  end

  assign snap_busy = snap_busy_q;

  // Port set read-modify-write
  port_entry_t port_rd_data;
  port_entry_t port_value_q;
  port_entry_t port_new;
  port_entry_t port_last_q;
  logic [PORT_ADDR_W-1:0] port_last_addr_q;
  logic port_last_valid_q;
  logic [2**PORT_ADDR_W-1:0] port_copied_q;
  logic port_copy;
  port_entry_t port_copy_data;
  logic [ACC_IDX_W-1:0] port_s1_acc;
  logic port_s1_pending;
  logic [ACC_IDX_W-1:0] port_s2_acc_q;
  logic port_s2_pending_q;
  gg_drop_evt_t pend_value;

  gg_ram_1r1w #(
      .DEPTH(PORT_DEPTH),
      .WIDTH($bits(port_entry_t))
  ) u_port_live (
      .clk    (clk),
      .rd_en  (port_s0.valid),
      .rd_addr(port_s0.addr),
      .rd_data(port_rd_data),
      .wr_en  (clear_q || port_s2_q.valid),
      .wr_addr(clear_q ? PORT_ADDR_W'(clear_addr_q) : port_s2_q.addr),
      .wr_data(clear_q ? '0 : port_new)
  );

  always_comb begin
    port_new.frames = port_value_q.frames + CNT_W'(port_s2_q.frames);
    port_new.octets = port_value_q.octets + CNT_W'(port_s2_q.octets);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_s1_q         <= '0;
      port_s2_q         <= '0;
      port_last_valid_q <= 1'b0;
    end else begin
      port_s1_q         <= port_s0;
      port_s2_q         <= port_s1_q;
      port_last_valid_q <= port_s2_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (port_s1_q.valid) begin
      if (port_s2_q.valid && port_s2_q.addr == port_s1_q.addr) begin
        port_value_q <= port_new;
      end else if (port_last_valid_q && port_last_addr_q == port_s1_q.addr) begin
        port_value_q <= port_last_q;
      end else begin
        port_value_q <= port_rd_data;
      end
    end
    if (port_s2_q.valid) begin
      port_last_q      <= port_new;
      port_last_addr_q <= port_s2_q.addr;
    end
  end

  // The copy of a TX, REFUSED or TX_GATE_DROP entry adds what its accumulator
  // held at the snapshot, because those copies reach the RAM only later. The
  // accumulator index is decoded a stage early to keep the add short.
  always_comb begin
    logic [3:0] kind;
    logic [PORT_ADDR_W-5:0] port;
    kind = port_s1_q.addr[3:0];
    port = port_s1_q.addr[PORT_ADDR_W-1:4];
    port_s1_pending = kind == 4'(KIND_TX) || kind == 4'(KIND_REFUSED) || kind == 4'(KIND_GATE_DROP);
    case (kind)
      4'(KIND_REFUSED): port_s1_acc = ACC_IDX_W'(port) + ACC_IDX_W'(NUM_PORTS);
      4'(KIND_GATE_DROP): port_s1_acc = ACC_IDX_W'(port) + ACC_IDX_W'(2 * NUM_PORTS);
      default: port_s1_acc = ACC_IDX_W'(port);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_s2_acc_q <= '0;
      port_s2_pending_q <= 1'b0;
    end else begin
      port_s2_acc_q <= port_s1_acc;
      port_s2_pending_q <= port_s1_pending;
    end
  end

  always_comb begin
    pend_value = '0;
    for (int i = 0; i < NUM_ACC; i++) begin
      if (port_s2_acc_q == ACC_IDX_W'(i)) begin
        pend_value = pend_q[i];
      end
    end
    port_copy = port_s2_q.valid && port_s2_q.phase == phase_q &&
        port_copied_q[port_s2_q.addr] != phase_q;
    port_copy_data = port_value_q;
    if (port_s2_pending_q) begin
      port_copy_data.frames = port_value_q.frames + CNT_W'(pend_value.frames);
      port_copy_data.octets = port_value_q.octets + CNT_W'(pend_value.octets);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_copied_q <= '0;
    end else if (port_copy) begin
      port_copied_q[port_s2_q.addr] <= phase_q;
    end
  end

  port_entry_t port_snap_rd_data;

  gg_ram_1r1w #(
      .DEPTH(PORT_DEPTH),
      .WIDTH($bits(port_entry_t))
  ) u_port_snap (
      .clk    (clk),
      .rd_en  (rd_en && rd_set == SET_PORT),
      .rd_addr(PORT_ADDR_W'(rd_index)),
      .rd_data(port_snap_rd_data),
      .wr_en  (clear_q || port_copy),
      .wr_addr(clear_q ? PORT_ADDR_W'(clear_addr_q) : port_s2_q.addr),
      .wr_data(clear_q ? '0 : port_copy_data)
  );

  // Stream and FRER sets
  stream_entry_t stream_snap_rd_data;
  frer_entry_t   frer_snap_rd_data;

  gg_csr_cnt_set #(
      .DEPTH   (NUM_INST),
      .COUNTERS(STREAM_CNTS),
      .ADD_W   (1)
  ) u_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear_q),
      .clear_addr(STREAM_ADDR_W'(clear_addr_q)),
      .phase     (phase_q),
      .op_valid  (stream_s0.valid),
      .op_phase  (stream_s0.phase),
      .op_addr   (stream_s0.addr),
      .op_add    (stream_s0.incr),
      .rd_en     (rd_en && rd_set == SET_STREAM),
      .rd_addr   (STREAM_ADDR_W'(rd_index)),
      .rd_data   (stream_snap_rd_data)
  );

  gg_csr_cnt_set #(
      .DEPTH   (NUM_FUNCS),
      .COUNTERS(FRER_CNTS),
      .ADD_W   (FRER_LOST_W)
  ) u_frer (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear_q),
      .clear_addr(FRER_ADDR_W'(clear_addr_q)),
      .phase     (phase_q),
      .op_valid  (frer_s0.valid),
      .op_phase  (frer_s0.phase),
      .op_addr   (frer_s0.addr),
      .op_add    (frer_s0.add),
      .rd_en     (rd_en && rd_set == SET_FRER),
      .rd_addr   (FRER_ADDR_W'(rd_index)),
      .rd_data   (frer_snap_rd_data)
  );

  // Preemption set
  logic [2*CNT_W-1:0] pmac_words;

  if (NUM_PMAC > 0) begin : g_pmac
    gg_csr_cnt_pmac #(
        .NUM_PORTS (NUM_PORTS),
        .PMAC_PORTS(PMAC_PORTS)
    ) u_pmac (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear_q),
        .clear_addr(PMAC_ADDR_W'(clear_addr_q)),
        .phase     (phase_q),
        .snap_take (snap_start && !snap_busy_q),
        .sweep_free(!clear_q && evt_empty),
        .sweep_busy(pmac_sweep_busy),
        .evt_valid (evt_pop),
        .evt_phase (evt_head.phase),
        .evt       (evt_head.evt),
        .tx_valid  (tx_valid_q[NUM_SRC-1:NUM_PORTS]),
        .tx_len    (tx_len_q[NUM_SRC-1:NUM_PORTS]),
        .hold_valid(hold_valid_q),
        .rd_en     (rd_en && rd_set == SET_PMAC),
        .rd_addr   (PMAC_ADDR_W'(rd_index)),
        .rd_data   (pmac_words)
    );
  end else begin : g_no_pmac
    logic unused_pmac;

    assign unused_pmac = ^hold_valid_q;
    assign pmac_sweep_busy = 1'b0;
    assign pmac_words = '0;
  end

  // Cut-through set
  logic [2*CNT_W-1:0] cut_words;

  if (EN_CUT) begin : g_cut
    gg_csr_cnt_cut #(
        .NUM_PORTS (NUM_PORTS),
        .PMAC_PORTS(PMAC_PORTS)
    ) u_cut (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear_q),
        .clear_addr (CUT_ADDR_W'(clear_addr_q)),
        .snap_take  (snap_start && !snap_busy_q),
        .sweep_busy (cut_sweep_busy),
        .cut_valid  (cut_valid),
        .cut_evt    (cut_evt),
        .tx_len_q   (tx_len_q),
        .bound_valid(bound_valid),
        .rd_en      (rd_en && rd_set == SET_CUT),
        .rd_addr    (CUT_ADDR_W'(rd_index)),
        .rd_data    (cut_words)
    );
  end else begin : g_no_cut
    logic unused_cut;

    assign unused_cut = ^{cut_valid, cut_evt, bound_valid};
    assign cut_sweep_busy = 1'b0;
    assign cut_words = '0;
  end

  // Window read
  logic [                  2:0] rd_set_q;
  logic                         rd_in_range_q;
  logic [                  3:0] rd_word_q;
  logic [          2*CNT_W-1:0] port_words;
  logic [STREAM_CNTS*CNT_W-1:0] stream_words;
  logic [  FRER_CNTS*CNT_W-1:0] frer_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_set_q      <= SET_PORT;
      rd_in_range_q <= 1'b0;
      rd_word_q     <= '0;
    end else if (rd_en) begin
      rd_set_q <= rd_set;
      case (rd_set)
        SET_PORT: rd_in_range_q <= rd_index < CMD_INDEX_W'(PORT_DEPTH);
        SET_FRER: rd_in_range_q <= rd_index < CMD_INDEX_W'(NUM_FUNCS);
        SET_STREAM: rd_in_range_q <= rd_index < CMD_INDEX_W'(NUM_INST);
        SET_PMAC: rd_in_range_q <= rd_index < CMD_INDEX_W'(PMAC_DEPTH);
        SET_CUT: rd_in_range_q <= rd_index < CMD_INDEX_W'(CUT_DEPTH);
        default: rd_in_range_q <= 1'b0;
      endcase
      rd_word_q <= rd_word;
    end
  end

  assign port_words   = {port_snap_rd_data.octets, port_snap_rd_data.frames};
  assign stream_words = stream_snap_rd_data;
  assign frer_words   = frer_snap_rd_data;

  always_comb begin
    rd_data = '0;
    if (rd_in_range_q) begin
      case (rd_set_q)
        SET_STREAM: rd_data = stream_words[rd_word_q*CSR_DATA_W+:CSR_DATA_W];
        SET_FRER:   rd_data = frer_words[rd_word_q*CSR_DATA_W+:CSR_DATA_W];
        SET_PMAC: begin
          if (rd_word_q < 4'd4) begin
            rd_data = pmac_words[rd_word_q[1:0]*CSR_DATA_W+:CSR_DATA_W];
          end
        end
        SET_CUT: begin
          if (rd_word_q < 4'd4) begin
            rd_data = cut_words[rd_word_q[1:0]*CSR_DATA_W+:CSR_DATA_W];
          end
        end
        default: begin
          if (rd_word_q < 4'd4) begin
            rd_data = port_words[rd_word_q[1:0]*CSR_DATA_W+:CSR_DATA_W];
          end
        end
      endcase
    end
  end

endmodule
