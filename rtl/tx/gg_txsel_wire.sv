// Wire model of a preemption port.
// Every first beat accepted on either channel is an event that moves the
// express wire end X or the end P of the preemptable frame on the wire. Events
// wait in one register per channel and pass a three-stage engine one at a
// time, express first, so each stage holds one add or compare.
module gg_txsel_wire
  import gg_pkg::*;
  import gg_tx_pkg::*;
  import gg_txsel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gg_etime_t now_q,
    input logic      active_q,

    input logic                  start_seen_e,
    input gg_etime_t             busy_end_e,
    input logic                  start_seen_p,
    input gg_etime_t             busy_end_p,
    input gg_class_t             busy_class_p,
    input logic      [TPB_W-1:0] tpb_q,
    input logic      [      1:0] add_frag_size,
    input logic                  floor_on,
    input gg_etime_t             floor_time,

    output logic      express_on,
    output gg_etime_t express_end,
    output logic      port_on,
    output gg_etime_t port_end,
    output logic      frame_on,
    output gg_class_t frame_class,
    output logic      frame_cuttable,
    output logic      quiet_express,
    output logic      quiet_all
);

  localparam int SETTLE_CYCLES = 2;

  // Byte-time constants from the exact time per byte. Each is a sum of
  // shifted copies of tpb, so no multiplier is built.
  localparam int PRODUCT_W = TPB_W + 9;

  gg_etime_t final_time_q;
  gg_etime_t cut_time_q;
  gg_etime_t overhead_time_q;
  logic [PRODUCT_W-1:0] tpb_wide;
  logic [PRODUCT_W-1:0] frag_time;
  logic [PRODUCT_W-1:0] final_time;
  logic [PRODUCT_W-1:0] cut_time;
  logic [PRODUCT_W-1:0] overhead_time;

  assign tpb_wide = PRODUCT_W'(tpb_q);

  always_comb begin
    case (add_frag_size)
      2'd0: frag_time = tpb_wide << 6;
      2'd1: frag_time = tpb_wide << 7;
      2'd2: frag_time = (tpb_wide << 7) + (tpb_wide << 6);
      default: frag_time = tpb_wide << 8;
    endcase
  end

  assign final_time = (tpb_wide << 6) + (tpb_wide << 3) + (tpb_wide << 2);
  assign cut_time = (tpb_wide << 6) + (tpb_wide << 4) + frag_time;
  assign overhead_time = (tpb_wide << 4) + (tpb_wide << 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_time_q    <= '0;
      cut_time_q      <= '0;
      overhead_time_q <= '0;
    end else begin
      final_time_q    <= ETIME_W'(final_time);
      cut_time_q      <= ETIME_W'(cut_time);
      overhead_time_q <= ETIME_W'(overhead_time);
    end
  end

  // Waiting events
  logic            held_e_q;
  logic            held_p_q;
  gg_etime_t       held_e_start_q;
  gg_etime_t       held_e_end_q;
  gg_etime_t       held_p_start_q;
  gg_etime_t       held_p_end_q;
  gg_class_t       held_p_class_q;
  logic            held_p_floor_on_q;
  gg_etime_t       held_p_floor_q;
  logic            take;
  logic            take_p;
  logic      [1:0] stage_q;

  assign take   = stage_q == 2'd0 && (held_e_q || held_p_q);
  assign take_p = !held_e_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_e_q          <= 1'b0;
      held_p_q          <= 1'b0;
      held_e_start_q    <= '0;
      held_e_end_q      <= '0;
      held_p_start_q    <= '0;
      held_p_end_q      <= '0;
      held_p_class_q    <= '0;
      held_p_floor_on_q <= 1'b0;
      held_p_floor_q    <= '0;
    end else begin
      if (start_seen_e) begin
        held_e_q       <= 1'b1;
        held_e_start_q <= now_q;
        held_e_end_q   <= busy_end_e;
      end else if (take && !take_p) begin
        held_e_q <= 1'b0;
      end
      if (start_seen_p) begin
        held_p_q          <= 1'b1;
        held_p_start_q    <= now_q;
        held_p_end_q      <= busy_end_p;
        held_p_class_q    <= busy_class_p;
        held_p_floor_on_q <= floor_on;
        held_p_floor_q    <= floor_time;
      end else if (take && take_p) begin
        held_p_q <= 1'b0;
      end
    end
  end

  // Model state
  logic      x_valid_q;
  gg_etime_t x_end_q;
  logic      p_valid_q;
  gg_etime_t p_end_q;
  logic      p_cuttable_q;
  gg_class_t p_class_q;

  // Engine. The event is taken with its frame time, stage 1 forms the later
  // of the start and the ends, stage 2 the sums, and stage 3 applies them.
  // X and P change only when an event is applied, so the sums that start from
  // P are formed in stages 1 and 2 from the same P that stage 3 sees.
  logic      ev_preempt_q;
  logic      ev_active_q;
  gg_class_t ev_class_q;
  gg_etime_t ev_start;
  gg_etime_t ev_end;
  gg_etime_t ev_start_q;
  logic      ev_floor_on_q;
  gg_etime_t ev_floor_q;
  logic      floor_top;
  gg_etime_t ev_time_q;
  gg_etime_t ev_after_x_q;
  gg_etime_t ev_after_all_q;
  gg_etime_t sum_after_x_q;
  gg_etime_t sum_after_all_q;
  gg_etime_t sum_cut_q;
  gg_etime_t p_after_time_q;
  gg_etime_t p_cut_end_q;
  logic      long_enough_q;
  logic      x_late;
  logic      p_late;
  logic      p_over_x;

  assign ev_start = take_p ? held_p_start_q : held_e_start_q;
  assign ev_end = take_p ? held_p_end_q : held_e_end_q;

  assign x_late = x_valid_q && gg_etime_after(x_end_q, ev_start_q);
  assign p_late = p_valid_q && gg_etime_after(p_end_q, ev_start_q);
  assign p_over_x = gg_etime_after(p_end_q, x_end_q);

  // A frame that the hold may cut ends no earlier than its whole frame time
  // after the release plus one overhead
  assign floor_top = ev_floor_on_q && gg_etime_after(
      ev_floor_q, ev_start_q
  ) && (!x_late || gg_etime_after(
      ev_floor_q, x_end_q
  )) && (!p_late || gg_etime_after(
      ev_floor_q, p_end_q
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q         <= '0;
      ev_preempt_q    <= 1'b0;
      ev_active_q     <= 1'b0;
      ev_class_q      <= '0;
      ev_start_q      <= '0;
      ev_floor_on_q   <= 1'b0;
      ev_floor_q      <= '0;
      ev_time_q       <= '0;
      ev_after_x_q    <= '0;
      ev_after_all_q  <= '0;
      sum_after_x_q   <= '0;
      sum_after_all_q <= '0;
      sum_cut_q       <= '0;
      p_after_time_q  <= '0;
      p_cut_end_q     <= '0;
      long_enough_q   <= 1'b0;
    end else begin
      if (take) begin
        stage_q       <= 2'd1;
        ev_preempt_q  <= take_p;
        ev_active_q   <= active_q;
        ev_class_q    <= held_p_class_q;
        ev_start_q    <= ev_start;
        ev_time_q     <= etime_sub(ev_end, ev_start);
        ev_floor_on_q <= take_p && held_p_floor_on_q;
        ev_floor_q    <= held_p_floor_q;
      end else if (stage_q == 2'd3) begin
        stage_q <= 2'd0;
      end else if (stage_q != 2'd0) begin
        stage_q <= stage_q + 2'd1;
      end

      if (stage_q == 2'd1) begin
        ev_after_x_q <= x_late ? x_end_q : ev_start_q;
        ev_after_all_q <= floor_top ? ev_floor_q :
            ((p_late && (p_over_x || !x_late)) ? p_end_q : (x_late ? x_end_q : ev_start_q));
        p_after_time_q <= etime_add(p_end_q, ev_time_q);
      end

      if (stage_q == 2'd2) begin
        sum_after_x_q   <= etime_add(ev_after_x_q, ev_time_q);
        sum_after_all_q <= etime_add(ev_after_all_q, ev_time_q);
        sum_cut_q       <= etime_add(ev_after_x_q, final_time_q);
        p_cut_end_q     <= etime_add(p_after_time_q, overhead_time_q);
        long_enough_q   <= ev_time_q >= cut_time_q;
      end
    end
  end

  // Apply
  logic apply;
  logic cut;
  logic behind;

  // X and P are kept while an event waits. Its start lies up to 11 cycles
  // before it is applied, so expiring them against now would lose
  // max(t, X, P) for a first beat taken just before the frame ahead ends.
  logic events_idle;

  assign events_idle = !held_e_q && !held_p_q && stage_q == 2'd0;
  assign apply  = stage_q == 2'd3;
  assign cut    = p_valid_q && p_cuttable_q && gg_etime_after(p_end_q, sum_cut_q);
  assign behind = p_valid_q && gg_etime_after(p_end_q, ev_after_x_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q    <= 1'b0;
      x_end_q      <= '0;
      p_valid_q    <= 1'b0;
      p_end_q      <= '0;
      p_cuttable_q <= 1'b0;
      p_class_q    <= '0;
    end else if (apply) begin
      if (!ev_active_q) begin
        x_valid_q <= 1'b1;
        x_end_q   <= sum_after_all_q;
      end else if (ev_preempt_q) begin
        p_valid_q    <= 1'b1;
        p_end_q      <= sum_after_all_q;
        p_cuttable_q <= long_enough_q || ev_floor_on_q;
        p_class_q    <= ev_class_q;
      end else if (cut) begin
        x_valid_q <= 1'b1;
        x_end_q   <= sum_after_x_q;
        p_end_q   <= p_cut_end_q;
      end else if (behind) begin
        x_valid_q <= 1'b1;
        x_end_q   <= p_after_time_q;
      end else begin
        x_valid_q <= 1'b1;
        x_end_q   <= sum_after_x_q;
      end
    end else if (events_idle) begin
      if (x_valid_q && !gg_etime_after(x_end_q, now_q)) begin
        x_valid_q <= 1'b0;
      end
      if (p_valid_q && !gg_etime_after(p_end_q, now_q)) begin
        p_valid_q <= 1'b0;
      end
    end
  end

  // Port wire end and settling after an update
  logic [1:0] settle_q;
  logic express_event;

  assign express_event = held_e_q || (stage_q != 2'd0 && (!ev_preempt_q || !ev_active_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_on  <= 1'b0;
      port_end <= '0;
      settle_q <= '0;
    end else begin
      port_on  <= x_valid_q || p_valid_q;
      port_end <= (p_valid_q && (!x_valid_q || p_over_x)) ? p_end_q : x_end_q;
      if (apply) begin
        settle_q <= 2'(SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 2'd1;
      end
    end
  end

  assign express_on = x_valid_q;
  assign express_end = x_end_q;
  assign frame_on = p_valid_q && gg_etime_after(p_end_q, now_q);
  assign frame_class = p_class_q;
  assign frame_cuttable = p_cuttable_q;
  assign quiet_all     = !held_e_q && !held_p_q && stage_q == '0 && settle_q == '0 &&
      !start_seen_e && !start_seen_p;
  assign quiet_express = !express_event && !start_seen_e && (settle_q == '0 || (ev_preempt_q && ev_active_q));

endmodule
