// Gate control list engine of the time-aware gate. We run the oper list on
// gPTP time and show the current entry's state and end time. A config change
// latches the admin parameters, finds the first cycle boundary of the new
// schedule after the change (a serial remainder, 65 cycles), fetches its first
// entry and swaps the list banks at that boundary. The list walker shares our
// read port and gets the cycles that software and our own fetches leave.
module gg_gcl
  import gg_pkg::*;
#(
    parameter int DEPTH = 16,
    parameter int STATE_W = 8,
    localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int LENGTH_W = $clog2(DEPTH + 1),
    localparam int INTERVAL_W = 32,
    localparam int NS_W = 64
) (
    input logic clk,
    input logic rst_n,
    // The schedule runs in whole ns, so the fraction bits are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input gg_ptp_time_t ptp_now,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                  list_wr_en,
    input logic [   INDEX_W-1:0] list_wr_index,
    input logic [   STATE_W-1:0] list_wr_state,
    input logic [INTERVAL_W-1:0] list_wr_interval,

    input  logic                  list_rd_en,
    input  logic [   INDEX_W-1:0] list_rd_index,
    output logic [   STATE_W-1:0] list_rd_state,
    output logic [INTERVAL_W-1:0] list_rd_interval,

    input  logic               walk_rd_en,
    input  logic [INDEX_W-1:0] walk_rd_index,
    output logic               walk_rd_grant,

    input logic                  config_change,
    input logic                  admin_enable,
    input logic [   STATE_W-1:0] admin_init_state,
    input logic [      NS_W-1:0] admin_base_time,
    input logic [INTERVAL_W-1:0] admin_cycle_time,
    input logic [  LENGTH_W-1:0] admin_length,

    output logic                  config_pending,
    output logic                  pend_placed,
    output logic [      NS_W-1:0] pend_from,
    output logic [      NS_W-1:0] pend_swap_time,
    output logic [   STATE_W-1:0] pend_first_state,
    output logic [      NS_W-1:0] pend_first_end,
    output logic                  oper_enable,
    output logic                  oper_bank,
    output logic [INTERVAL_W-1:0] oper_cycle_time,
    output logic [  LENGTH_W-1:0] oper_length,
    output logic [   INDEX_W-1:0] oper_index,
    output logic [   STATE_W-1:0] gate_state,
    output logic [      NS_W-1:0] gate_end_time,
    output logic [      NS_W-1:0] gate_cycle_end,
    output logic                  gate_behind,
    output logic                  gate_change
);

  localparam int ENTRY_W = STATE_W + INTERVAL_W;
  localparam int RAM_DEPTH = 2 * DEPTH;
  localparam int RAM_ADDR_W = INDEX_W + 1;
  localparam int STEP_W = $clog2(NS_W + 1);

  // A change is placed on a boundary at least this far ahead, which covers the
  // serial remainder and the first fetch, so it is never taken late.
  localparam logic [NS_W-1:0] CHANGE_LEAD = NS_W'(512);

  // Every entry is shown for at least this many cycles. The prefetch alone
  // would allow four, and the catch-up after a gPTP step is specified at one
  // entry every five cycles.
  localparam int ENTRY_HOLD = 5;
  localparam int HOLD_W = $clog2(ENTRY_HOLD + 1);

  typedef struct packed {
    logic [STATE_W-1:0]    state;
    logic [INTERVAL_W-1:0] interval;
  } gcl_entry_t;

  typedef enum logic [2:0] {
    CFG_IDLE,
    CFG_START,
    CFG_DIVIDE,
    CFG_FINISH,
    CFG_FETCH,
    CFG_SUM,
    CFG_CLAMP,
    CFG_WAIT
  } cfg_state_e;

  typedef enum logic [1:0] {
    NEXT_IDLE,
    NEXT_FETCH,
    NEXT_SUM,
    NEXT_CLAMP
  } next_state_e;

  // Time in whole ns, registered
  logic [NS_W-1:0] now_q;

  // List RAM, two banks
  logic ram_rd_en;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;
  gcl_entry_t ram_rd_data;
  gcl_entry_t ram_wr_data;
  logic oper_bank_q;

  // Oper schedule
  logic oper_enable_q;
  logic [INTERVAL_W-1:0] oper_cycle_time_q;
  logic [LENGTH_W-1:0] oper_length_q;
  logic [INDEX_W-1:0] cur_index_q;
  logic [STATE_W-1:0] cur_state_q;
  logic [NS_W-1:0] entry_end_q;
  logic [NS_W-1:0] cycle_end_q;
  logic change_q;
  logic [HOLD_W-1:0] held_q;

  // Next entry
  next_state_e next_state_q;
  logic next_valid_q;
  logic [INDEX_W-1:0] next_index_q;
  logic [STATE_W-1:0] next_entry_state_q;
  logic [NS_W-1:0] next_sum_q;
  logic [NS_W-1:0] next_cycle_end_q;
  logic [NS_W-1:0] next_end_q;
  logic next_last;

  // Pending config change
  cfg_state_e cfg_state_q;
  logic [INTERVAL_W-1:0] pend_cycle_time_q;
  logic [LENGTH_W-1:0] pend_length_q;
  logic [NS_W-1:0] pend_from_q;
  logic [NS_W-1:0] dividend_q;
  logic [INTERVAL_W:0] remainder_q;
  logic [STEP_W-1:0] step_q;
  logic [NS_W-1:0] change_time_q;
  logic [STATE_W-1:0] first_state_q;
  logic [NS_W-1:0] first_sum_q;
  logic [NS_W-1:0] first_end_q;
  logic [NS_W-1:0] first_cycle_end_q;

  logic admin_valid;
  logic [NS_W-1:0] change_from;
  logic [NS_W-1:0] base_lead;
  logic base_ahead;
  logic [INTERVAL_W:0] remainder_shift;
  logic [INTERVAL_W:0] remainder_next;
  logic advance;
  logic behind;
  logic switch_now;
  logic wrap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= ptp_now[PTP_TIME_W-1-:NS_W];
    end
  end

  // List RAM
  assign ram_wr_data = '{state: list_wr_state, interval: list_wr_interval};

  // Software reads win the read port, then our own fetches, then the walker.
  // Each of them uses the read data only in the cycle after its grant.
  always_comb begin
    ram_rd_en     = 1'b0;
    ram_rd_addr   = '0;
    walk_rd_grant = 1'b0;
    if (list_rd_en) begin
      ram_rd_en   = 1'b1;
      ram_rd_addr = {~oper_bank_q, list_rd_index};
    end else if (next_state_q == NEXT_FETCH) begin
      ram_rd_en   = 1'b1;
      ram_rd_addr = {oper_bank_q, next_index_q};
    end else if (cfg_state_q == CFG_FETCH) begin
      ram_rd_en   = 1'b1;
      ram_rd_addr = {~oper_bank_q, INDEX_W'(0)};
    end else if (walk_rd_en) begin
      ram_rd_en     = 1'b1;
      ram_rd_addr   = {oper_bank_q, walk_rd_index};
      walk_rd_grant = 1'b1;
    end
  end

  gg_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_list (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (list_wr_en),
      .wr_addr({~oper_bank_q, list_wr_index}),
      .wr_data(ram_wr_data)
  );

  assign list_rd_state = ram_rd_data.state;
  assign list_rd_interval = ram_rd_data.interval;

  // Config change
  assign admin_valid = admin_enable && admin_cycle_time != '0 && admin_length != '0 &&
      admin_length <= LENGTH_W'(DEPTH);
  assign change_from = now_q + CHANGE_LEAD;
  assign base_lead = change_time_q - pend_from_q;
  assign base_ahead = base_lead != '0 && !base_lead[NS_W-1];
  assign remainder_shift = {remainder_q[INTERVAL_W-1:0], dividend_q[NS_W-1]};
  assign remainder_next = (remainder_shift >= {1'b0, pend_cycle_time_q}) ?
      remainder_shift - {1'b0, pend_cycle_time_q} : remainder_shift;
  assign switch_now = cfg_state_q == CFG_WAIT && now_q >= change_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state_q <= CFG_IDLE;
      pend_cycle_time_q <= '0;
      pend_length_q <= '0;
      pend_from_q <= '0;
      dividend_q <= '0;
      remainder_q <= '0;
      step_q <= '0;
      change_time_q <= '0;
      first_state_q <= '0;
      first_sum_q <= '0;
      first_end_q <= '0;
      first_cycle_end_q <= '0;
    end else if (config_change) begin
      pend_cycle_time_q <= admin_cycle_time;
      pend_length_q <= admin_length;
      pend_from_q <= change_from;
      remainder_q <= '0;
      step_q <= '0;
      change_time_q <= admin_base_time;
      cfg_state_q <= admin_valid ? CFG_START : CFG_IDLE;
    end else begin
      case (cfg_state_q)
        // The base is compared a cycle after the change, because the admin
        // parameters come straight from the command bus
        CFG_START: begin
          dividend_q  <= pend_from_q - change_time_q;
          cfg_state_q <= base_ahead ? CFG_FETCH : CFG_DIVIDE;
        end
        CFG_DIVIDE: begin
          remainder_q <= remainder_next;
          dividend_q <= dividend_q << 1;
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(NS_W - 1)) begin
            cfg_state_q <= CFG_FINISH;
          end
        end
        CFG_FINISH: begin
          change_time_q <= pend_from_q - NS_W'(remainder_q) + NS_W'(pend_cycle_time_q);
          cfg_state_q   <= CFG_FETCH;
        end
        CFG_FETCH: begin
          if (!list_rd_en && next_state_q != NEXT_FETCH) begin
            cfg_state_q <= CFG_SUM;
          end
        end
        CFG_SUM: begin
          first_state_q <= ram_rd_data.state;
          first_sum_q <= change_time_q + NS_W'(ram_rd_data.interval);
          first_cycle_end_q <= change_time_q + NS_W'(pend_cycle_time_q);
          cfg_state_q <= CFG_CLAMP;
        end
        CFG_CLAMP: begin
          if (pend_length_q == LENGTH_W'(1) || first_sum_q >= first_cycle_end_q) begin
            first_end_q <= first_cycle_end_q;
          end else begin
            first_end_q <= first_sum_q;
          end
          cfg_state_q <= CFG_WAIT;
        end
        CFG_WAIT: begin
          if (switch_now) begin
            cfg_state_q <= CFG_IDLE;
          end
        end
        default: begin
          cfg_state_q <= CFG_IDLE;
        end
      endcase
    end
  end

  // Entry advance
  assign behind = oper_enable_q && now_q >= entry_end_q;
  assign advance = behind && next_valid_q && held_q == HOLD_W'(ENTRY_HOLD) && !switch_now;
  assign wrap = entry_end_q == cycle_end_q;
  assign next_last = next_index_q == INDEX_W'(oper_length_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_enable_q <= 1'b0;
      oper_bank_q <= 1'b0;
      oper_cycle_time_q <= '0;
      oper_length_q <= '0;
      cur_index_q <= '0;
      cur_state_q <= '0;
      entry_end_q <= '1;
      cycle_end_q <= '1;
      change_q <= 1'b0;
      held_q <= HOLD_W'(ENTRY_HOLD);
    end else begin
      change_q <= 1'b0;
      if (switch_now || advance) begin
        held_q <= HOLD_W'(1);
      end else if (held_q != HOLD_W'(ENTRY_HOLD)) begin
        held_q <= held_q + 1'b1;
      end
      if (config_change && !admin_valid) begin
        oper_enable_q <= 1'b0;
        cur_state_q <= admin_init_state;
        entry_end_q <= '1;
        cycle_end_q <= '1;
        change_q <= 1'b1;
      end else if (switch_now) begin
        oper_enable_q <= 1'b1;
        oper_bank_q <= ~oper_bank_q;
        oper_cycle_time_q <= pend_cycle_time_q;
        oper_length_q <= pend_length_q;
        cur_index_q <= '0;
        cur_state_q <= first_state_q;
        entry_end_q <= first_end_q;
        cycle_end_q <= first_cycle_end_q;
        change_q <= 1'b1;
      end else if (advance) begin
        cur_index_q <= next_index_q;
        cur_state_q <= next_entry_state_q;
        entry_end_q <= next_end_q;
        cycle_end_q <= next_cycle_end_q;
        change_q <= 1'b1;
      end
    end
  end

  // Next entry prefetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_state_q <= NEXT_IDLE;
      next_valid_q <= 1'b0;
      next_index_q <= '0;
      next_entry_state_q <= '0;
      next_sum_q <= '0;
      next_cycle_end_q <= '0;
      next_end_q <= '0;
    end else if ((config_change && !admin_valid) || switch_now || advance) begin
      next_valid_q <= 1'b0;
      next_state_q <= NEXT_IDLE;
      if (switch_now || advance) begin
        next_state_q <= NEXT_FETCH;
      end
      if (switch_now) begin
        next_index_q <= (first_end_q == first_cycle_end_q) ? '0 : INDEX_W'(1);
      end else if (advance) begin
        next_index_q <= (next_end_q == next_cycle_end_q) ? '0 : next_index_q + 1'b1;
      end
    end else begin
      case (next_state_q)
        NEXT_FETCH: begin
          if (!list_rd_en) begin
            next_state_q <= NEXT_SUM;
          end
        end
        NEXT_SUM: begin
          next_entry_state_q <= ram_rd_data.state;
          next_sum_q <= entry_end_q + NS_W'(ram_rd_data.interval);
          next_cycle_end_q <= wrap ? cycle_end_q + NS_W'(oper_cycle_time_q) : cycle_end_q;
          next_state_q <= NEXT_CLAMP;
        end
        NEXT_CLAMP: begin
          if (next_last || next_sum_q >= next_cycle_end_q) begin
            next_end_q <= next_cycle_end_q;
          end else begin
            next_end_q <= next_sum_q;
          end
          next_valid_q <= 1'b1;
          next_state_q <= NEXT_IDLE;
        end
        default: begin
          next_state_q <= NEXT_IDLE;
        end
      endcase
    end
  end

  // Outputs
  assign config_pending = cfg_state_q != CFG_IDLE;
  assign pend_placed = cfg_state_q == CFG_WAIT;
  assign pend_from = pend_from_q;
  assign pend_swap_time = change_time_q;
  assign pend_first_state = first_state_q;
  assign pend_first_end = first_end_q;
  assign oper_enable = oper_enable_q;
  assign oper_bank = oper_bank_q;
  assign oper_cycle_time = oper_cycle_time_q;
  assign oper_length = oper_length_q;
  assign oper_index = cur_index_q;
  assign gate_state = cur_state_q;
  assign gate_end_time = entry_end_q;
  assign gate_cycle_end = cycle_end_q;
  assign gate_behind = behind;
  assign gate_change = change_q;

endmodule
