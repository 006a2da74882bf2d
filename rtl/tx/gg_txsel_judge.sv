// Judge and pick of one port's class heads.
// Each cycle we register the heads from gg_qm and judge every class at the
// projected start J of its channel: eligibility, the gate close with the
// first-beat hold, the wire end, the hold and the release rule. The qualify
// stage then picks the highest class on each channel by strict priority.
module gg_txsel_judge
  import gg_pkg::*;
  import gg_tx_pkg::*;
  import gg_txsel_pkg::*;
#(
    parameter bit EN_TAS = 1'b1,
    parameter bit PMAC   = 1'b0
) (
    input logic                         clk,
    input logic                         rst_n,
    input gg_head_t  [ NUM_CLASSES-1:0] qm_txsel_head,
    input logic      [TPB_COARSE_W-1:0] tpb_coarse_q,
    input gg_etime_t                    now_q,
    input gg_etime_t                    lead_now_q,
    input logic                         port_busy_q,
    input gg_etime_t                    port_end_q,
    input logic                         port_busy_p_q,
    input gg_etime_t                    port_end_p_q,
    input gg_etime_t                    lead_hold_q,
    input gg_etime_t                    end_hold_q,
    input gg_etime_t                    now_hold_q,
    input gg_etime_t                    lead_hold_p_q,
    input gg_etime_t                    end_hold_p_q,
    input gg_etime_t                    now_hold_p_q,
    input gg_etime_t                    hold_express_q,
    input gg_etime_t                    overhead_time_q,
    input gg_etime_t                    overhead_hold_q,
    input logic                         wire_late,
    input gg_etime_t                    wire_end_q,
    input logic                         wire_late_p,
    input gg_etime_t                    wire_port_end,

    input logic                                    tas_entry_bounded,
    input logic                                    tas_valid,
    input logic      [NUM_CLASSES-1:0]             tas_gates,
    input gg_etime_t                               tas_entry_end,
    input gg_etime_t [NUM_CLASSES-1:0]             tas_close,
    input logic      [NUM_CLASSES-1:0]             tas_never,
    input gg_len_t   [NUM_CLASSES-1:0]             tas_max_sdu,
    input gg_etime_t                               tas_hold_close,
    input logic                                    tas_hold_never,
    input logic      [NUM_CLASSES-1:0]             tas_hold_first,
    input logic                                    tas_release_ok,
    input logic                                    tas_release_here,
    input gg_etime_t                               tas_release_end,
    input logic      [NUM_CLASSES-1:0]             tas_release_gates,
    input logic      [NUM_CLASSES-1:0][SPAN_W-1:0] tas_release_span,
    input logic      [NUM_CLASSES-1:0]             tas_release_never,

    input logic [NUM_CLASSES-1:0] status_q,
    input logic [NUM_CLASSES-1:0] chan_q,
    input logic [NUM_CLASSES-1:0] use_p,
    input logic [NUM_CLASSES-1:0] use_p_q,
    input logic                   hold_q,
    input logic [NUM_CLASSES-1:0] credit_ok,

    output gg_head_t  [NUM_CLASSES-1:0]             head_q,
    output logic      [NUM_CLASSES-1:0]             oversize_q,
    output gg_etime_t [NUM_CLASSES-1:0]             close_q,
    output gg_time_t  [NUM_CLASSES-1:0]             duration_q,
    output logic      [NUM_CLASSES-1:0]             gates_q,
    output logic      [NUM_CLASSES-1:0]             never_q,
    output logic                                    entry_bounded_q,
    output logic                                    walk_ok_q,
    output logic                                    hold_never_q,
    output logic                                    release_ok_q,
    output logic                                    release_here_q,
    output logic      [NUM_CLASSES-1:0]             release_never_q,
    output gg_etime_t                               release_hold_q,
    output logic      [NUM_CLASSES-1:0][SPAN_W-1:0] release_span_q,
    output gg_etime_t                               release_floor_q,
    output logic      [NUM_CLASSES-1:0]             plain_ok,
    output logic      [NUM_CLASSES-1:0]             relaxed,
    output gg_class_t                               winner,
    output gg_class_t                               winner_p,
    output logic                                    any_ok,
    output logic                                    any_ok_p
);

  // Heads as judged, one register after gg_qm
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_head
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[c] <= '0;
      end else begin
        head_q[c] <= qm_txsel_head[c];
      end
    end
  end

  // Choice among the three candidates of J, per view
  logic pick_idle;
  logic pick_end;
  logic pick_idle_p;
  logic pick_end_p;

  assign pick_idle   = !port_busy_q;
  assign pick_end    = port_busy_q && gg_etime_after(port_end_q, now_q);
  assign pick_idle_p = !port_busy_p_q;
  assign pick_end_p  = port_busy_p_q && gg_etime_after(port_end_p_q, now_q);

  function automatic gg_etime_t pick_time(gg_etime_t idle_value, gg_etime_t end_value,
                                          gg_etime_t now_value);
    return pick_idle ? idle_value : (pick_end ? end_value : now_value);
  endfunction

  function automatic logic pick_flag(logic idle_value, logic end_value, logic now_value);
    return pick_idle ? idle_value : (pick_end ? end_value : now_value);
  endfunction

  function automatic gg_etime_t pick_time_p(gg_etime_t idle_value, gg_etime_t end_value,
                                            gg_etime_t now_value);
    return pick_idle_p ? idle_value : (pick_end_p ? end_value : now_value);
  endfunction

  function automatic logic pick_flag_p(logic idle_value, logic end_value, logic now_value);
    return pick_idle_p ? idle_value : (pick_end_p ? end_value : now_value);
  endfunction

  // Per class: eligibility, the time left to the gate close and the frame
  // time, all at J of the class's view
  logic [NUM_CLASSES-1:0] elig_ok_q;
  gg_etime_t close_left_q[NUM_CLASSES];
  gg_etime_t close_wire_q[NUM_CLASSES];
  logic in_entry_q;
  logic in_entry_p_q;
  logic wire_judged_q;
  logic wire_judged_p_q;
  gg_etime_t hold_left_q;
  gg_etime_t hold_wire_q;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_judge
    gg_len_t len_in;
    logic [LEN_W:0] wire_bytes;
    logic [LEN_W+TPB_COARSE_W:0] duration_product;
    gg_time_t duration_in;
    gg_etime_t elig_in;

    gg_len_t sdu_len;

    assign len_in = qm_txsel_head[c].len;
    // A pending head shows the longest frame plus a tag, but the stored frame
    // is at most the longest frame, which the class maximum SDU admits
    assign sdu_len = qm_txsel_head[c].pending ? len_in - LEN_W'(CUT_TAG_GROWTH) : len_in;
    assign elig_in = qm_txsel_head[c].elig;
    assign wire_bytes = ((len_in < LEN_W'(MIN_WIRE_BYTES - TAG_BYTES)) ?
        (LEN_W + 1)'(MIN_WIRE_BYTES) : (LEN_W + 1)'(len_in) + (LEN_W + 1)'(TAG_BYTES)) +
        (LEN_W + 1)'(OVERHEAD_BYTES);
    assign duration_product = wire_bytes * tpb_coarse_q;
    assign duration_in = TIME_W'({duration_product, TPB_DROP_W'(0)});

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        elig_ok_q[c]  <= 1'b0;
        oversize_q[c] <= 1'b0;
      end else begin
        if (use_p[c]) begin
          elig_ok_q[c] <= pick_flag_p(
              !gg_etime_after(
                  elig_in, lead_now_q
              ),
              !gg_etime_after(
                  elig_in, port_end_p_q
              ),
              !gg_etime_after(
                  elig_in, now_q)
          );
        end else begin
          elig_ok_q[c] <= pick_flag(
              !gg_etime_after(
                  elig_in, lead_now_q
              ),
              !gg_etime_after(
                  elig_in, port_end_q
              ),
              !gg_etime_after(
                  elig_in, now_q)
          );
        end
        oversize_q[c] <= tas_max_sdu[c] != '0 && sdu_len > tas_max_sdu[c];
      end
    end

    if (EN_TAS) begin : g_gate
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          duration_q[c]   <= '0;
          close_left_q[c] <= '0;
          close_wire_q[c] <= '0;
          close_q[c]      <= '0;
        end else begin
          duration_q[c] <= duration_in;
          if (use_p[c]) begin
            close_left_q[c] <= pick_time_p(
                etime_sub(
                    tas_close[c], lead_hold_p_q
                ),
                etime_sub(
                    tas_close[c], end_hold_p_q
                ),
                etime_sub(
                    tas_close[c], now_hold_p_q)
            );
            close_wire_q[c] <= etime_sub(tas_close[c], wire_port_end);
            close_q[c] <= tas_hold_first[c] ? tas_hold_close - HOLD_TIME : tas_close[c] - HOLD_TIME;
          end else begin
            close_left_q[c] <= pick_time(
                etime_sub(
                    tas_close[c], lead_hold_q
                ),
                etime_sub(
                    tas_close[c], end_hold_q
                ),
                etime_sub(
                    tas_close[c], now_hold_q)
            );
            close_wire_q[c] <= etime_sub(tas_close[c], wire_end_q);
            close_q[c] <= tas_close[c] - hold_express_q;
          end
        end
      end
    end else begin : g_no_gate
      assign duration_q[c]   = '0;
      assign close_left_q[c] = '0;
      assign close_wire_q[c] = '0;
      assign close_q[c]      = '0;

      logic unused_duration;
      assign unused_duration = ^{duration_in, lead_hold_q, end_hold_q, now_hold_q,
                                 lead_hold_p_q, end_hold_p_q, now_hold_p_q, tas_hold_first[c],
                                 hold_express_q, tas_close[c]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gates_q         <= '0;
      never_q         <= '0;
      in_entry_q      <= 1'b0;
      in_entry_p_q    <= 1'b0;
      wire_judged_q   <= 1'b0;
      wire_judged_p_q <= 1'b0;
      entry_bounded_q <= 1'b0;
      walk_ok_q       <= 1'b0;
      hold_left_q     <= '0;
      hold_wire_q     <= '0;
      hold_never_q    <= 1'b1;
    end else begin
      gates_q <= tas_gates;
      never_q <= tas_never;
      in_entry_q <= tas_valid && pick_flag(
          gg_etime_after(
              tas_entry_end, lead_now_q
          ),
          gg_etime_after(
              tas_entry_end, port_end_q
          ),
          gg_etime_after(
              tas_entry_end, now_q)
      ) && (!wire_late || gg_etime_after(
          tas_entry_end, wire_end_q
      ));
      in_entry_p_q <= tas_valid && pick_flag_p(
          gg_etime_after(
              tas_entry_end, lead_now_q
          ),
          gg_etime_after(
              tas_entry_end, port_end_p_q
          ),
          gg_etime_after(
              tas_entry_end, now_q)
      ) && (!wire_late_p || gg_etime_after(
          tas_entry_end, wire_port_end
      ));
      wire_judged_q <= wire_late;
      wire_judged_p_q <= wire_late_p;
      entry_bounded_q <= tas_entry_bounded;
      walk_ok_q <= tas_valid;
      hold_left_q <= pick_time_p(
          etime_sub(
              tas_hold_close, lead_hold_p_q
          ),
          etime_sub(
              tas_hold_close, end_hold_p_q
          ),
          etime_sub(
              tas_hold_close, now_hold_p_q)
      );
      hold_wire_q <= etime_sub(tas_hold_close, wire_port_end);
      hold_never_q <= tas_hold_never;
    end
  end

  // Release after the next hold, for the preemptable view. The open time
  // after the release is reduced by one preemption overhead and the
  // first-beat hold here, so the qualify stage compares it with the frame
  // time alone.
  logic [NUM_CLASSES-1:0] release_gates_q;
  logic [NUM_CLASSES-1:0] hold_first_q;
  gg_etime_t release_left_q[NUM_CLASSES];

  if (PMAC && EN_TAS) begin : g_release
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_ok_q    <= 1'b0;
        release_here_q  <= 1'b0;
        release_gates_q <= '0;
        release_never_q <= '0;
        hold_first_q    <= '0;
        release_hold_q  <= '0;
        release_floor_q <= '0;
      end else begin
        release_ok_q    <= tas_release_ok;
        release_here_q  <= tas_release_here;
        release_gates_q <= tas_release_gates;
        release_never_q <= tas_release_never;
        hold_first_q    <= tas_hold_first;
        release_hold_q  <= tas_release_end - HOLD_TIME;
        release_floor_q <= etime_add(tas_release_end, overhead_time_q);
      end
    end

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_span
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          release_span_q[c] <= '0;
          release_left_q[c] <= '0;
        end else begin
          release_span_q[c] <= tas_release_span[c];
          release_left_q[c] <= etime_sub(
              ETIME_W'({tas_release_span[c], TIME_FRAC_W'(0)}), overhead_hold_q
          );
        end
      end
    end
  end else begin : g_no_release
    assign release_ok_q    = 1'b0;
    assign release_here_q  = 1'b0;
    assign release_gates_q = '0;
    assign release_never_q = '0;
    assign hold_first_q    = '0;
    assign release_hold_q  = '0;
    assign release_floor_q = '0;

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_span
      assign release_span_q[c] = '0;
      assign release_left_q[c] = '0;
    end

    logic unused_release;
    assign unused_release = ^{tas_release_ok, tas_release_here, tas_release_end, tas_release_gates,
                              tas_release_span, tas_release_never, overhead_hold_q,
                              overhead_time_q};
  end

  // Qualify and pick by strict priority on each channel
  logic [NUM_CLASSES-1:0] class_ok;
  logic [NUM_CLASSES-1:0] gate_ok;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_qualify
    logic fits;
    logic fits_wire;
    logic fits_hold;
    logic fits_release;
    logic judged;

    // The gate is judged only while J lies in the current entry
    assign judged = use_p_q[c] ? wire_judged_p_q : wire_judged_q;
    assign fits_wire = !judged ||
        (!close_wire_q[c][ETIME_W-1] && close_wire_q[c] >= ETIME_W'(duration_q[c]));
    assign fits = never_q[c] || (!close_left_q[c][ETIME_W-1] &&
        close_left_q[c] >= ETIME_W'(duration_q[c]) && fits_wire);
    assign fits_hold = !use_p_q[c] || (!hold_q && (hold_never_q ||
        (!hold_left_q[ETIME_W-1] && hold_left_q >= ETIME_W'(duration_q[c]) &&
         (!wire_judged_p_q ||
          (!hold_wire_q[ETIME_W-1] && hold_wire_q >= ETIME_W'(duration_q[c]))))));
    assign plain_ok[c] = gates_q[c] && fits && fits_hold;

    // A preemptable frame that may be cut by the hold qualifies when it is
    // open at the release and its whole frame time plus one preemption
    // overhead fits after it. While the hold is up, the release is the end
    // of the current entry.
    assign fits_release = release_never_q[c] ||
        (!release_left_q[c][ETIME_W-1] && release_left_q[c] >= ETIME_W'(duration_q[c]));
    assign relaxed[c] = use_p_q[c] && release_ok_q && release_gates_q[c] && fits_release &&
        (hold_q ? release_here_q :
         (!release_here_q && gates_q[c] && !hold_never_q && hold_first_q[c]));

    assign gate_ok[c] = (!entry_bounded_q || (use_p_q[c] ? in_entry_p_q : in_entry_q)) &&
        (plain_ok[c] || relaxed[c]);
    // A class waiting to move to its new channel is not committed on the
    // old one, so a class with a backlog still moves once its last frame has
    // left the old channel. In the cycle after a move or a mode change, the
    // judged view still belongs to the old channel, so the class waits one
    // cycle more.
    assign class_ok[c] = head_q[c].valid && status_q[c] == chan_q[c] && use_p_q[c] == use_p[c] &&
        (oversize_q[c] || (elig_ok_q[c] && credit_ok[c] && gate_ok[c]));
  end

  always_comb begin
    winner   = '0;
    any_ok   = 1'b0;
    winner_p = '0;
    any_ok_p = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_ok[c] && !use_p_q[c]) begin
        winner = gg_class_t'(c);
        any_ok = 1'b1;
      end
      if (class_ok[c] && use_p_q[c]) begin
        winner_p = gg_class_t'(c);
        any_ok_p = 1'b1;
      end
    end
  end

endmodule
