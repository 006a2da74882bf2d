// Cut-through counters, a frame and an octet count per port and kind. Every
// event is summed per port and kind in flops, and a fixed rotation drains one
// sum per cycle into a three-stage read-modify-write pipeline. The rotation
// visits each entry once every 5 x NUM_PORTS cycles, so it also serves as the
// snapshot sweep: the ops of one full turn after a snapshot copy their entries,
// with the sums held at the snapshot added.
module gg_csr_cnt_cut
  import gg_pkg::*;
#(
    parameter  int                   NUM_PORTS  = 13,
    parameter  logic [MAX_PORTS-1:0] PMAC_PORTS = '0,
    localparam int                   NUM_PMAC   = gg_pmac_count(PMAC_PORTS),
    localparam int                   NUM_SRC    = NUM_PORTS + NUM_PMAC,
    localparam int                   STRIDE     = 8,
    localparam int                   DEPTH      = NUM_PORTS * STRIDE,
    localparam int                   ADDR_W     = $clog2(DEPTH),
    localparam int                   CNT_WIDTH  = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic              clear,
    input  logic [ADDR_W-1:0] clear_addr,
    input  logic              snap_take,
    output logic              sweep_busy,

    input logic        [  NUM_SRC-1:0] cut_valid,
    input gg_cut_evt_e [  NUM_SRC-1:0] cut_evt,
    input gg_len_t     [  NUM_SRC-1:0] tx_len_q,
    input logic        [NUM_PORTS-1:0] bound_valid,

    input  logic                   rd_en,
    input  logic [     ADDR_W-1:0] rd_addr,
    output logic [2*CNT_WIDTH-1:0] rd_data
);

  localparam int KIND_TX = 0;
  localparam int KIND_ERROR = 1;
  localparam int KIND_UNDERRUN = 2;
  localparam int KIND_FLUSH = 3;
  localparam int KIND_BOUND = 4;
  localparam int KINDS = 5;
  localparam int TURN = NUM_PORTS * KINDS;
  localparam int TURN_W = $clog2(TURN + 1);
  localparam int KIND_W = $clog2(STRIDE);

  // A sum grows by at most two a cycle, from the eMAC and pMAC sources of a
  // port, and is drained once a turn.
  localparam int ACC_FRAMES_W = $clog2(2 * TURN + 1);
  localparam int ACC_OCTETS_W = LEN_W + ACC_FRAMES_W;

  typedef struct packed {
    logic [CNT_WIDTH-1:0] frames;
    logic [CNT_WIDTH-1:0] octets;
  } entry_t;

  typedef struct packed {
    logic                    valid;
    logic                    copy;
    logic [ADDR_W-1:0]       addr;
    logic [ACC_FRAMES_W-1:0] frames;
    logic [ACC_OCTETS_W-1:0] octets;
    logic [ACC_FRAMES_W-1:0] pend_frames;
    logic [ACC_OCTETS_W-1:0] pend_octets;
  } op_t;

  // Source to port
  typedef logic [NUM_SRC-1:0][PORT_W-1:0] source_table_t;

  function automatic source_table_t source_ports(logic [MAX_PORTS-1:0] mask);
    source_table_t ports;
    for (int s = 0; s < NUM_SRC; s++) begin
      ports[s] = (s < NUM_PORTS) ? PORT_W'(s) : PORT_W'(gg_pmac_port(mask, s - NUM_PORTS));
    end
    return ports;
  endfunction

  localparam source_table_t PORT_OF = source_ports(PMAC_PORTS);

  // Event registers. A sent copy takes its length from the transmit event of
  // its source, which the parent has registered in the same cycle.
  logic        [  NUM_SRC-1:0] cut_valid_q;
  gg_cut_evt_e [  NUM_SRC-1:0] cut_evt_q;
  logic        [NUM_PORTS-1:0] bound_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid_q   <= '0;
      bound_valid_q <= '0;
    end else begin
      cut_valid_q   <= cut_valid;
      bound_valid_q <= bound_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SRC; s++) begin
      if (cut_valid[s]) begin
        cut_evt_q[s] <= cut_evt[s];
      end
    end
  end

  // Incoming events per port and kind
  logic [NUM_PORTS-1:0][KINDS-1:0][1:0] incoming;
  logic [NUM_PORTS-1:0][LEN_W:0] incoming_len;

  always_comb begin
    incoming = '0;
    incoming_len = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (cut_valid_q[s]) begin
        case (cut_evt_q[s])
          CUT_EVT_SENT: begin
            incoming[PORT_OF[s]][KIND_TX] = incoming[PORT_OF[s]][KIND_TX] + 1'b1;
            incoming_len[PORT_OF[s]] = incoming_len[PORT_OF[s]] + (LEN_W + 1)'(tx_len_q[s]);
          end
          CUT_EVT_ERROR: begin
            incoming[PORT_OF[s]][KIND_ERROR] = incoming[PORT_OF[s]][KIND_ERROR] + 1'b1;
          end
          CUT_EVT_UNDERRUN: begin
            incoming[PORT_OF[s]][KIND_ERROR] = incoming[PORT_OF[s]][KIND_ERROR] + 1'b1;
            incoming[PORT_OF[s]][KIND_UNDERRUN] = incoming[PORT_OF[s]][KIND_UNDERRUN] + 1'b1;
          end
          default: begin
            incoming[PORT_OF[s]][KIND_FLUSH] = incoming[PORT_OF[s]][KIND_FLUSH] + 1'b1;
          end
        endcase
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      incoming[p][KIND_BOUND] = {1'b0, bound_valid_q[p]};
    end
  end

  // Drain rotation
  logic [PORT_W-1:0] turn_port_q;
  logic [KIND_W-1:0] turn_kind_q;
  logic              drain;

  assign drain = !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_port_q <= '0;
      turn_kind_q <= '0;
    end else if (drain) begin
      if (turn_kind_q == KIND_W'(KINDS - 1)) begin
        turn_kind_q <= '0;
        turn_port_q <= (turn_port_q == PORT_W'(NUM_PORTS - 1)) ? '0 : turn_port_q + 1'b1;
      end else begin
        turn_kind_q <= turn_kind_q + 1'b1;
      end
    end
  end

  // Sums
  logic [NUM_PORTS-1:0][KINDS-1:0][ACC_FRAMES_W-1:0] acc_frames_q;
  logic [NUM_PORTS-1:0][KINDS-1:0][ACC_FRAMES_W-1:0] acc_frames_next;
  logic [NUM_PORTS-1:0][ACC_OCTETS_W-1:0] acc_octets_q;
  logic [NUM_PORTS-1:0][ACC_OCTETS_W-1:0] acc_octets_next;
  logic [NUM_PORTS-1:0][KINDS-1:0][ACC_FRAMES_W-1:0] pend_frames_q;
  logic [NUM_PORTS-1:0][ACC_OCTETS_W-1:0] pend_octets_q;
  logic [NUM_PORTS-1:0][KINDS-1:0] drain_hit;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < KINDS; k++) begin
        drain_hit[p][k] = drain && turn_port_q == PORT_W'(p) && turn_kind_q == KIND_W'(k);
        acc_frames_next[p][k] = (drain_hit[p][k] ? '0 : acc_frames_q[p][k]) +
            ACC_FRAMES_W'(incoming[p][k]);
      end
      acc_octets_next[p] = (drain_hit[p][KIND_TX] ? '0 : acc_octets_q[p]) +
          ACC_OCTETS_W'(incoming_len[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_frames_q  <= '0;
      acc_octets_q  <= '0;
      pend_frames_q <= '0;
      pend_octets_q <= '0;
    end else begin
      acc_frames_q <= acc_frames_next;
      acc_octets_q <= acc_octets_next;
      if (snap_take) begin
        pend_frames_q <= acc_frames_next;
        pend_octets_q <= acc_octets_next;
      end
    end
  end

  // Snapshot turn, starting the cycle after the snapshot is taken
  logic [TURN_W-1:0] sweep_left_q;
  logic [       1:0] sweep_flight_q;
  logic              sweep_op;

  assign sweep_op = sweep_left_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_left_q   <= '0;
      sweep_flight_q <= '0;
    end else begin
      sweep_flight_q <= {sweep_flight_q[0], sweep_op && drain};
      if (snap_take) begin
        sweep_left_q <= TURN_W'(TURN);
      end else if (sweep_op && drain) begin
        sweep_left_q <= sweep_left_q - 1'b1;
      end
    end
  end

  assign sweep_busy = sweep_op || sweep_flight_q != '0;

  // Issue
  op_t op_s0;
  op_t op_s1_q;
  op_t op_s2_q;

  always_comb begin
    op_s0 = '0;
    op_s0.copy = sweep_op;
    op_s0.addr = ADDR_W'({turn_port_q, turn_kind_q});
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < KINDS; k++) begin
        if (drain_hit[p][k]) begin
          op_s0.frames = acc_frames_q[p][k];
          op_s0.pend_frames = pend_frames_q[p][k];
          if (k == KIND_TX) begin
            op_s0.octets = acc_octets_q[p];
            op_s0.pend_octets = pend_octets_q[p];
          end
        end
      end
    end
    op_s0.valid = drain && (sweep_op || op_s0.frames != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1_q <= '0;
      op_s2_q <= '0;
    end else begin
      op_s1_q <= op_s0;
      op_s2_q <= op_s1_q;
    end
  end

  // Read-modify-write. Ops to one entry are a whole turn apart, at least 20
  // cycles, so the value stage needs no forwarding.
  entry_t live_rd_data;
  entry_t value_q;
  entry_t value_new;
  entry_t copy_data;

  gg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_live (
      .clk    (clk),
      .rd_en  (op_s0.valid),
      .rd_addr(op_s0.addr),
      .rd_data(live_rd_data),
      .wr_en  (clear || op_s2_q.valid),
      .wr_addr(clear ? clear_addr : op_s2_q.addr),
      .wr_data(clear ? '0 : value_new)
  );

  always_ff @(posedge clk) begin
    if (op_s1_q.valid) begin
      value_q <= live_rd_data;
    end
  end

  assign value_new.frames = value_q.frames + CNT_WIDTH'(op_s2_q.frames);
  assign value_new.octets = value_q.octets + CNT_WIDTH'(op_s2_q.octets);
  assign copy_data.frames = value_q.frames + CNT_WIDTH'(op_s2_q.pend_frames);
  assign copy_data.octets = value_q.octets + CNT_WIDTH'(op_s2_q.pend_octets);

  // Snapshot bank
  entry_t snap_rd_data;

  gg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_snap (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(snap_rd_data),
      .wr_en  (clear || (op_s2_q.valid && op_s2_q.copy)),
      .wr_addr(clear ? clear_addr : op_s2_q.addr),
      .wr_data(clear ? '0 : copy_data)
  );

  assign rd_data = {snap_rd_data.octets, snap_rd_data.frames};

endmodule
