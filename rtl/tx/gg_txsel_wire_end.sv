// Wire end of one port. A MAC with a FIFO takes a frame's beats before the
// frame ahead of it has left, so the frame goes on the wire at the end of that
// one, up to the lead after its first beat. We chain the estimated ends as the wire
// sends the frames, and the gate is judged from the later of J and that
// end. A drain leaves the wire alone. In the cycle after a start, now_q is
// the time of the first beat. A preemption port follows its wire model
// (gg_txsel_wire) instead.
module gg_txsel_wire_end
  import gg_pkg::*;
  import gg_tx_pkg::*;
  import gg_txsel_pkg::*;
#(
    parameter bit PMAC = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input gg_etime_t             now_ext,
    input gg_etime_t             now_q,
    input logic                  active_q,
    input logic      [TPB_W-1:0] tpb_q,
    input logic      [      1:0] add_frag_q,
    input logic                  floor_on_q,
    input gg_etime_t             floor_time_q,

    input logic      start_seen_q,
    input logic      tx_txsel_dropped,
    input gg_etime_t tx_txsel_busy_end,
    input logic      start_seen_p_q,
    input gg_class_t busy_class_p,
    input gg_etime_t busy_end_p,

    output logic      wire_on_q,
    output gg_etime_t wire_end_q,
    output logic      wire_late,
    output logic      wire_late_p,
    output gg_etime_t wire_port_end,
    output gg_etime_t wire_gap_q,
    output gg_etime_t wire_chain_end,
    output logic      wire_gap_used,
    output logic      fast_on_q,
    output logic      fast_x_q,
    output gg_etime_t fast_end_q,
    output gg_etime_t model_port_end,
    output gg_etime_t model_express_end,
    output logic      frame_on,
    output gg_class_t frame_class,
    output logic      quiet_all,
    output logic      commit_quiet_express,
    output logic      commit_quiet_all,
    output logic      commit_quiet_cross
);

  gg_etime_t wire_sum;
  logic wire_gap_late;
  logic wire_chain_on;
  logic wire_port_on;
  logic quiet_express;
  logic model_port_on;

  assign wire_late   = wire_on_q && gg_etime_after(wire_end_q, now_q);
  assign wire_late_p = wire_port_on && gg_etime_after(wire_port_end, now_q);

  // The time from now_q to the wire end is registered a cycle ahead from
  // now_ext, so the chained end is one add and the local time stays out of
  // it. The wire end moves in the cycle before a start is seen only as the
  // port goes idle, and then no gap is added, so the chained end is exact.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_gap_q <= '0;
    end else begin
      wire_gap_q <= etime_sub(wire_chain_end, now_ext);
    end
  end

  assign wire_gap_late = wire_chain_on && wire_gap_q != '0 && !wire_gap_q[ETIME_W-1];
  assign wire_sum = etime_add(tx_txsel_busy_end, wire_gap_q);

  if (PMAC) begin : g_wire_model
    logic express_on;
    gg_etime_t express_end;
    logic frame_cuttable;
    logic quiet_before_q;
    logic cut_before_q;
    logic fast_take;
    logic fast_mode_q;
    logic fast_preempt_q;
    gg_etime_t wire_sum_p;

    gg_txsel_wire u_wire (
        .clk           (clk),
        .rst_n         (rst_n),
        .now_q         (now_q),
        .active_q      (active_q),
        .start_seen_e  (start_seen_q),
        .busy_end_e    (tx_txsel_busy_end),
        .start_seen_p  (start_seen_p_q),
        .busy_end_p    (busy_end_p),
        .busy_class_p  (busy_class_p),
        .tpb_q         (tpb_q),
        .add_frag_size (add_frag_q),
        .floor_on      (floor_on_q),
        .floor_time    (floor_time_q),
        .express_on    (express_on),
        .express_end   (express_end),
        .port_on       (model_port_on),
        .port_end      (model_port_end),
        .frame_on      (frame_on),
        .frame_class   (frame_class),
        .frame_cuttable(frame_cuttable),
        .quiet_express (quiet_express),
        .quiet_all     (quiet_all)
    );

    // Fast wire end. The model takes up to eight cycles for an event, and a
    // commit that waited for it would leave a 64-byte frame at 10 Gb/s
    // barely half a cycle of slack. Most events end at max(t, port wire end)
    // plus T, which we form at once from the gap registered a cycle ahead, as
    // a port without preemption does. We judge from that sum until the model
    // has taken the event. An express event that may cut the pMAC frame, a
    // frame committed by the release rule, a start while the model is busy
    // and a mode change before the model takes the event all wait for the
    // model instead.
    assign wire_chain_on = model_port_on;
    assign wire_chain_end = model_port_end;
    assign wire_sum_p = etime_add(busy_end_p, wire_gap_q);

    // We take the model's state in the cycle of the first beat, which the
    // quiet flag makes final, so the compare of P stays off the enable of the
    // sum. A P that ends in that cycle still counts, which costs only speed.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quiet_before_q <= 1'b0;
        cut_before_q   <= 1'b0;
      end else begin
        quiet_before_q <= quiet_all;
        cut_before_q   <= frame_on && frame_cuttable;
      end
    end

    assign fast_take = quiet_before_q && (start_seen_q ?
        (!start_seen_p_q && (!active_q || !cut_before_q)) : (start_seen_p_q && !floor_on_q));
    assign wire_gap_used = fast_take;

    logic unused_dropped;
    assign unused_dropped = tx_txsel_dropped;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fast_on_q      <= 1'b0;
        fast_x_q       <= 1'b0;
        fast_mode_q    <= 1'b0;
        fast_preempt_q <= 1'b0;
        fast_end_q     <= '0;
      end else if (fast_take) begin
        fast_on_q      <= 1'b1;
        fast_x_q       <= !active_q || start_seen_q;
        fast_mode_q    <= active_q;
        fast_preempt_q <= !start_seen_q;
        if (start_seen_q) begin
          fast_end_q <= wire_gap_late ? wire_sum : tx_txsel_busy_end;
        end else begin
          fast_end_q <= wire_gap_late ? wire_sum_p : busy_end_p;
        end
      end else if (start_seen_q || start_seen_p_q || quiet_all || active_q != fast_mode_q) begin
        fast_on_q <= 1'b0;
      end
    end

    // A pMAC event leaves the express end alone. The express view sees the
    // port's wire end while inactive.
    assign wire_on_q = (fast_on_q && fast_x_q) || (active_q ? express_on : model_port_on);
    assign wire_end_q = (fast_on_q && fast_x_q) ? fast_end_q :
        (active_q ? express_end : model_port_end);
    assign wire_port_on = fast_on_q || model_port_on;
    assign wire_port_end = fast_on_q ? fast_end_q : model_port_end;
    assign model_express_end = express_end;
    assign commit_quiet_express = quiet_express || fast_on_q;
    assign commit_quiet_all = quiet_all || fast_on_q;
    assign commit_quiet_cross = quiet_all || (fast_on_q && !fast_preempt_q);
  end else begin : g_wire_chain
    logic chain_on_q;
    gg_etime_t chain_end_q;
    gg_etime_t chain_busy_q;
    logic chain_follow_q;

    // A cut-through copy moves its busy end once its frame's end is known,
    // and the chained end follows it up to the next start or drain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_on_q     <= 1'b0;
        chain_end_q    <= '0;
        chain_busy_q   <= '0;
        chain_follow_q <= 1'b0;
      end else if (start_seen_q) begin
        chain_on_q     <= 1'b1;
        chain_end_q    <= wire_gap_late ? wire_sum : tx_txsel_busy_end;
        chain_busy_q   <= tx_txsel_busy_end;
        chain_follow_q <= 1'b1;
      end else begin
        if (!wire_late) begin
          chain_on_q <= 1'b0;
        end
        if (tx_txsel_dropped) begin
          chain_follow_q <= 1'b0;
        end
        if (chain_follow_q && tx_txsel_busy_end != chain_busy_q) begin
          chain_end_q  <= chain_end_q + (tx_txsel_busy_end - chain_busy_q);
          chain_busy_q <= tx_txsel_busy_end;
        end
      end
    end

    assign wire_chain_on        = chain_on_q;
    assign wire_chain_end       = chain_end_q;
    assign wire_on_q            = chain_on_q;
    assign wire_end_q           = chain_end_q;
    assign wire_port_on         = chain_on_q;
    assign wire_port_end        = chain_end_q;
    assign frame_on             = 1'b0;
    assign frame_class          = '0;
    assign quiet_express        = 1'b1;
    assign quiet_all            = 1'b1;
    assign commit_quiet_express = 1'b1;
    assign commit_quiet_all     = 1'b1;
    assign commit_quiet_cross   = 1'b1;
    assign fast_on_q            = 1'b0;
    assign fast_x_q             = 1'b0;
    assign fast_end_q           = '0;
    assign model_port_on        = chain_on_q;
    assign model_port_end       = chain_end_q;
    assign model_express_end    = chain_end_q;
    assign wire_gap_used        = 1'b1;

    logic unused_floor;
    assign unused_floor = ^{floor_on_q, floor_time_q, add_frag_q, tpb_q, active_q, start_seen_p_q,
                            busy_class_p, busy_end_p, quiet_express, quiet_all, model_port_on};
  end

endmodule
