// Transmission selection of one egress port.
// Every cycle we judge the class heads at the projected start, which is the
// estimated end of the frame on the wire or now plus the lead on an idle port.
// The highest class whose head is eligible, whose gate stays open until the
// frame ends and whose shaper credit is not negative is dequeued, at most the
// lead before its start, and gg_tx gets the window in which it may start. A
// head above its class's maximum SDU is dequeued for a drop.
module gg_txsel
  import gg_pkg::*;
  import gg_tx_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter bit EN_CBS = 1'b1,
    parameter bit EN_TAS = 1'b1,
    parameter int LEAD_CYCLES = 24
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  gg_time_t                   tb_now,
    input  logic         [EPOCH_W-1:0] tb_epoch,
    input  gg_ptp_time_t               tb_ptp_now,
    input  logic                       csr_dcmd_valid,
    input  gg_cmd_t                    csr_dcmd,
    output gg_rsp_t                    txsel_csr_rsp,

    input  gg_head_t [NUM_CLASSES-1:0] qm_txsel_head,
    output logic                       txsel_qm_deq_valid,
    output gg_deq_t                    txsel_qm_deq,

    input  logic                  tx_txsel_ready,
    input  logic                  tx_txsel_started,
    input  logic                  tx_txsel_dropped,
    input  logic                  tx_txsel_busy,
    input  gg_class_t             tx_txsel_busy_class,
    input  gg_etime_t             tx_txsel_busy_end,
    output logic                  txsel_tx_start_valid,
    output logic                  txsel_tx_start_drop,
    output gg_etime_t             txsel_tx_start_time,
    output logic                  txsel_tx_start_bounded,
    output gg_etime_t             txsel_tx_start_latest,
    output logic      [TPB_W-1:0] txsel_tx_tpb
);

  // One cycle is taken as 3.125 ns for the lead
  localparam gg_etime_t LEAD_TIME = (ETIME_W'(LEAD_CYCLES) * ETIME_W'(3125) <<
                                     TIME_FRAC_W) / ETIME_W'(1000);
  localparam gg_etime_t CYCLE_TIME = (ETIME_W'(3125) << TIME_FRAC_W) / ETIME_W'(1000);
  localparam int FIRST_BEAT_HOLD_CYCLES = 16;
  localparam gg_etime_t HOLD_TIME = (ETIME_W'(FIRST_BEAT_HOLD_CYCLES) * ETIME_W'(3125) <<
                                     TIME_FRAC_W) / ETIME_W'(1000);
  localparam int GAP_CYCLES = QM_HEAD_LAT + 2;
  localparam int GAP_W = $clog2(GAP_CYCLES + 1);
  localparam int MIN_WIRE_BYTES = 60;
  localparam int OVERHEAD_BYTES = 24;
  localparam int TAG_BYTES = 4;
  localparam int DIV_W = 30;
  localparam logic [31:0] BYTE_NS = 32'(8000) << TIME_FRAC_W;
  localparam int DIV_CNT_W = $clog2(DIV_W + 1);
  localparam logic [TPB_W-1:0] TPB_RESET = TPB_W'(52429);
  localparam int TPB_DROP_W = 8;
  localparam int TPB_COARSE_W = TPB_W - TPB_DROP_W;
  localparam logic [TPB_COARSE_W-1:0] TPB_COARSE_RESET =
      TPB_COARSE_W'((32'(TPB_RESET) + 32'((1 << TPB_DROP_W) - 1)) >> TPB_DROP_W);

  gg_etime_t now_ext;
  gg_etime_t now_q;
  assign now_ext = {tb_epoch, tb_now};

  // Time per byte from the port rate, by restoring division
  logic div_busy_q;
  logic [DIV_CNT_W-1:0] div_bit_q;
  logic [15:0] div_rate_q;
  logic [15:0] div_rem_q;
  logic [DIV_W-2:0] div_quot_q;
  logic [16:0] div_diff;
  logic [TPB_W-1:0] tpb_q;
  logic [TPB_W-1:0] tpb_next_q;
  logic tpb_load_q;
  logic [TPB_COARSE_W-1:0] tpb_coarse_q;
  logic [16:0] div_shift;
  logic div_ge;
  logic rate_write;
  gg_port_out_t port_out_wr;

  assign port_out_wr = gg_port_out_t'(csr_dcmd.data);
  assign rate_write = csr_dcmd_valid && csr_dcmd.op == CMD_WRITE &&
      csr_dcmd.table_id == TBL_PORT_OUT && csr_dcmd.index == CMD_INDEX_W'(PORT_ID);
  assign div_shift = {div_rem_q[15:0], BYTE_NS[div_bit_q[4:0]]};
  assign div_ge = div_shift >= {1'b0, div_rate_q};
  assign div_diff = div_shift - {1'b0, div_rate_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy_q <= 1'b0;
      div_bit_q  <= '0;
      div_rate_q <= '0;
      div_rem_q  <= '0;
      div_quot_q <= '0;
      tpb_next_q <= TPB_RESET;
    end else if (rate_write) begin
      div_busy_q <= 1'b1;
      div_bit_q  <= DIV_CNT_W'(DIV_W - 1);
      div_rate_q <= port_out_wr.rate_mbps;
      div_rem_q  <= '0;
      div_quot_q <= '0;
    end else if (div_busy_q) begin
      div_rem_q  <= div_ge ? div_diff[15:0] : div_shift[15:0];
      div_quot_q <= {div_quot_q[DIV_W-3:0], div_ge};
      div_bit_q  <= div_bit_q - 1'b1;
      if (div_bit_q == '0) begin
        div_busy_q <= 1'b0;
        if (|div_quot_q[DIV_W-2:TPB_W-1]) begin
          tpb_next_q <= '1;
        end else begin
          tpb_next_q <= TPB_W'({div_quot_q[DIV_W-2:0], div_ge}) +
              TPB_W'((div_ge ? div_diff : div_shift) != '0);
        end
      end
    end
  end

  // The guard band multiplies by the time per byte rounded up to 8 fraction
  // bits, which shortens the multiplier on the head path. It overstates a
  // 1,522-byte frame by at most 6 ns. Both values are loaded a cycle after
  // the division, so they change together.
  logic [TPB_COARSE_W:0] tpb_coarse_next;

  assign tpb_coarse_next = (TPB_COARSE_W + 1)'(tpb_next_q[TPB_W-1:TPB_DROP_W]) +
      (TPB_COARSE_W + 1)'(tpb_next_q[TPB_DROP_W-1:0] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpb_load_q   <= 1'b0;
      tpb_q        <= TPB_RESET;
      tpb_coarse_q <= TPB_COARSE_RESET;
    end else begin
      tpb_load_q <= div_busy_q && div_bit_q == '0 && !rate_write;
      if (tpb_load_q) begin
        tpb_q        <= tpb_next_q;
        tpb_coarse_q <= tpb_coarse_next[TPB_COARSE_W] ? '1 : tpb_coarse_next[TPB_COARSE_W-1:0];
      end
    end
  end

  assign txsel_tx_tpb = tpb_q;

  logic unused_port_out;
  assign unused_port_out = ^{port_out_wr.reserved, port_out_wr.tx_enable, port_out_wr.pcp_remap,
                             port_out_wr.prio_to_class};

  // Committed frame until its first beat or its drop
  logic pending_q;
  gg_class_t pending_class_q;

  // Heads as judged, one register after gg_qm
  gg_head_t head_q[NUM_CLASSES];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_head
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[c] <= '0;
      end else begin
        head_q[c] <= qm_txsel_head[c];
      end
    end
  end

  // Shaper
  logic [NUM_CLASSES-1:0] credit_ok;
  logic [NUM_CLASSES-1:0] class_waiting;
  logic [NUM_CLASSES-1:0] class_sending;
  logic start_seen_q;
  logic [NUM_CLASSES-1:0] charge_on_q;
  logic [NUM_CLASSES-1:0] charge_left;
  gg_etime_t charge_end_q[NUM_CLASSES];
  gg_rsp_t cbs_csr_rsp;

  // After a dequeue gg_qm hides the port's heads until they are up to date,
  // which takes up to QM_HEAD_LAT + MAX_PORTS - 1 cycles. We hold the credit
  // of the dequeued class over that gap, so a hidden head is not taken for an
  // empty queue.
  localparam int HIDE_CYCLES = QM_HEAD_LAT + MAX_PORTS - 1;
  localparam int HIDE_W = $clog2(HIDE_CYCLES + 1);

  logic [HIDE_W-1:0] hide_left_q;
  gg_class_t hide_class_q;
  logic [NUM_CLASSES-1:0] class_hidden;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hide_left_q  <= '0;
      hide_class_q <= '0;
    end else if (txsel_qm_deq_valid) begin
      hide_left_q  <= HIDE_W'(HIDE_CYCLES);
      hide_class_q <= txsel_qm_deq.tclass;
    end else if (hide_left_q != '0) begin
      hide_left_q <= hide_left_q - 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cbs_state
    assign class_hidden[c] = hide_left_q != '0 && hide_class_q == gg_class_t'(c);
    assign class_waiting[c] = head_q[c].valid || (pending_q && pending_class_q == gg_class_t'(c));
    assign charge_left[c] = charge_on_q[c] && gg_etime_after(charge_end_q[c], now_q);
    assign class_sending[c] = charge_left[c] ||
        (start_seen_q && tx_txsel_busy_class == gg_class_t'(c));
  end

  // A class is charged from the cycle after its first beat to its estimated
  // end, also when the next frame starts before that end. Drains never start
  // a charge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q <= 1'b0;
    end else begin
      start_seen_q <= tx_txsel_started;
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_charge
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        charge_on_q[c]  <= 1'b0;
        charge_end_q[c] <= '0;
      end else if (start_seen_q && tx_txsel_busy_class == gg_class_t'(c)) begin
        charge_on_q[c]  <= 1'b1;
        charge_end_q[c] <= tx_txsel_busy_end;
      end else if (charge_on_q[c] && !charge_left[c]) begin
        charge_on_q[c] <= 1'b0;
      end
    end
  end

  if (EN_CBS) begin : g_cbs
    gg_txsel_cbs #(
        .PORT_ID    (PORT_ID),
        .LEAD_CYCLES(LEAD_CYCLES)
    ) u_cbs (
        .clk           (clk),
        .rst_n         (rst_n),
        .csr_dcmd_valid(csr_dcmd_valid),
        .csr_dcmd      (csr_dcmd),
        .cbs_csr_rsp   (cbs_csr_rsp),
        .class_waiting (class_waiting),
        .class_sending (class_sending),
        .class_hidden  (class_hidden),
        .credit_ok     (credit_ok)
    );
  end else begin : g_no_cbs
    assign credit_ok = '1;

    logic unused_cbs;
    assign unused_cbs = ^{class_waiting, class_sending, class_hidden};
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cbs_csr_rsp <= '0;
      end else begin
        cbs_csr_rsp.valid <= csr_dcmd_valid && csr_dcmd.op == CMD_READ &&
            csr_dcmd.table_id == TBL_CBS &&
            csr_dcmd.index[CMD_INDEX_W-1:CLASS_W] == (CMD_INDEX_W - CLASS_W)'(PORT_ID);
      end
    end
  end

  // Time-aware gate
  logic tas_entry_bounded;
  logic tas_valid;
  logic [NUM_CLASSES-1:0] tas_gates;
  gg_etime_t tas_entry_end;
  gg_etime_t [NUM_CLASSES-1:0] tas_close;
  logic [NUM_CLASSES-1:0] tas_never;
  gg_len_t [NUM_CLASSES-1:0] tas_max_sdu;
  gg_rsp_t tas_csr_rsp;

  if (EN_TAS) begin : g_tas
    gg_txsel_tas #(
        .PORT_ID(PORT_ID)
    ) u_tas (
        .clk              (clk),
        .rst_n            (rst_n),
        .tb_now           (tb_now),
        .tb_epoch         (tb_epoch),
        .tb_ptp_now       (tb_ptp_now),
        .csr_dcmd_valid   (csr_dcmd_valid),
        .csr_dcmd         (csr_dcmd),
        .tas_csr_rsp      (tas_csr_rsp),
        .tas_entry_bounded(tas_entry_bounded),
        .tas_valid        (tas_valid),
        .tas_gates        (tas_gates),
        .tas_entry_end    (tas_entry_end),
        .tas_close        (tas_close),
        .tas_never        (tas_never),
        .tas_max_sdu      (tas_max_sdu)
    );
  end else begin : g_no_tas
    localparam int GCL_ENTRY_W = $clog2(TAS_LIST);

    assign tas_entry_bounded = 1'b0;
    assign tas_valid         = 1'b1;
    assign tas_gates         = '1;
    assign tas_entry_end     = '0;
    assign tas_close         = '0;
    assign tas_never         = '1;
    assign tas_max_sdu       = '0;

    logic unused_ptp;
    assign unused_ptp = ^{tb_ptp_now, tas_close};
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tas_csr_rsp <= '0;
      end else begin
        tas_csr_rsp.valid <= csr_dcmd_valid && csr_dcmd.op == CMD_READ &&
            ((csr_dcmd.table_id == TBL_TAS && csr_dcmd.index == CMD_INDEX_W'(PORT_ID)) ||
             (csr_dcmd.table_id == TBL_TAS_GCL &&
              csr_dcmd.index[CMD_INDEX_W-1:GCL_ENTRY_W] ==
              (CMD_INDEX_W - GCL_ENTRY_W)'(PORT_ID)) ||
             (csr_dcmd.table_id == TBL_TAS_MAXSDU &&
              csr_dcmd.index[CMD_INDEX_W-1:CLASS_W] == (CMD_INDEX_W - CLASS_W)'(PORT_ID)));
      end
    end
  end

  assign txsel_csr_rsp = '{
          valid: cbs_csr_rsp.valid | tas_csr_rsp.valid,
          data: cbs_csr_rsp.data | tas_csr_rsp.data
      };

  // Judged start. J is the later of now and the estimated end of the frame
  // on the wire, or now plus the lead on an idle port. We take now, now plus
  // the lead and the port state from registers, a cycle old, to keep the time
  // base and gg_tx out of the compares. The commit window carries one cycle
  // more, because a commit made a cycle later than the full lead costs line
  // rate on a loaded port. Each compare against J is made for all three
  // candidates and picked afterwards, so the registers below see one subtract
  // and a select.
  gg_etime_t lead_now_q;
  gg_etime_t window_edge_q;
  logic port_busy_q;
  gg_etime_t port_end_q;
  gg_etime_t lead_hold_q;
  gg_etime_t end_hold_q;
  gg_etime_t now_hold_q;
  logic busy_ahead;
  logic pick_idle;
  logic pick_end;
  logic window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q         <= '0;
      lead_now_q    <= LEAD_TIME;
      window_edge_q <= LEAD_TIME + CYCLE_TIME;
      port_busy_q   <= 1'b0;
      port_end_q    <= '0;
    end else begin
      now_q         <= now_ext;
      lead_now_q    <= now_ext + LEAD_TIME;
      window_edge_q <= now_ext + LEAD_TIME + CYCLE_TIME;
      port_busy_q   <= tx_txsel_busy;
      port_end_q    <= tx_txsel_busy_end;
    end
  end

  // The MAC may hold tready low on a first beat for up to
  // FIRST_BEAT_HOLD_CYCLES, so the gate is judged from J plus that hold, and
  // the latest start is moved the same hold earlier. The wire end needs no
  // hold, because a frame behind it goes on the wire after it anyway.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_hold_q <= LEAD_TIME + HOLD_TIME;
      end_hold_q  <= HOLD_TIME;
      now_hold_q  <= HOLD_TIME;
    end else begin
      lead_hold_q <= now_ext + LEAD_TIME + HOLD_TIME;
      end_hold_q  <= tx_txsel_busy_end + HOLD_TIME;
      now_hold_q  <= now_ext + HOLD_TIME;
    end
  end

  assign busy_ahead = gg_etime_after(port_end_q, now_q);
  assign pick_idle  = !port_busy_q;
  assign pick_end   = port_busy_q && busy_ahead;

  // Split add and subtract for the wide times. Synthesis builds a 48-bit sum
  // or difference as one ripple chain, which the layout estimate misses, so
  // the upper half is formed for both carries and the lower half picks one.
  localparam int SPLIT_LOW_W = ETIME_W / 2;
  localparam int SPLIT_HIGH_W = ETIME_W - SPLIT_LOW_W;

  function automatic gg_etime_t etime_sub(gg_etime_t a, gg_etime_t b);
    logic [SPLIT_LOW_W:0] low;
    logic [SPLIT_HIGH_W-1:0] high_plain;
    logic [SPLIT_HIGH_W-1:0] high_borrow;
    low = {1'b0, a[SPLIT_LOW_W-1:0]} - {1'b0, b[SPLIT_LOW_W-1:0]};
    high_plain = a[ETIME_W-1:SPLIT_LOW_W] + ~b[ETIME_W-1:SPLIT_LOW_W] + 1'b1;
    high_borrow = a[ETIME_W-1:SPLIT_LOW_W] + ~b[ETIME_W-1:SPLIT_LOW_W];
    return {low[SPLIT_LOW_W] ? high_borrow : high_plain, low[SPLIT_LOW_W-1:0]};
  endfunction

  function automatic gg_etime_t etime_add(gg_etime_t a, gg_etime_t b);
    logic [SPLIT_LOW_W:0] low;
    logic [SPLIT_HIGH_W-1:0] high_plain;
    logic [SPLIT_HIGH_W-1:0] high_carry;
    low = {1'b0, a[SPLIT_LOW_W-1:0]} + {1'b0, b[SPLIT_LOW_W-1:0]};
    high_plain = a[ETIME_W-1:SPLIT_LOW_W] + b[ETIME_W-1:SPLIT_LOW_W];
    high_carry = a[ETIME_W-1:SPLIT_LOW_W] + b[ETIME_W-1:SPLIT_LOW_W] + 1'b1;
    return {low[SPLIT_LOW_W] ? high_carry : high_plain, low[SPLIT_LOW_W-1:0]};
  endfunction

  // Wire end. A MAC with a FIFO takes a frame's beats before the frame ahead
  // of it has left, so the frame goes on the wire at the end of that one, up
  // to the lead after its first beat. We chain the estimated ends as the wire
  // sends the frames, and the gate is judged from the later of J and that
  // end. A drain leaves the wire alone. In the cycle after a start, now_q is
  // the time of the first beat.
  gg_etime_t wire_end_q;
  gg_etime_t wire_gap_q;
  gg_etime_t wire_sum;
  logic wire_on_q;
  logic wire_late;
  logic wire_gap_late;

  assign wire_late = wire_on_q && gg_etime_after(wire_end_q, now_q);

  // The time from now_q to the wire end is registered a cycle ahead from
  // now_ext, so the chained end is one add and the local time stays out of
  // it. Starts are a frame apart, so the wire end never changes in the cycle
  // before a start is seen and wire_gap_q is exact where it is used.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_gap_q <= '0;
    end else begin
      wire_gap_q <= etime_sub(wire_end_q, now_ext);
    end
  end

  assign wire_gap_late = wire_on_q && wire_gap_q != '0 && !wire_gap_q[ETIME_W-1];
  assign wire_sum = etime_add(tx_txsel_busy_end, wire_gap_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_on_q  <= 1'b0;
      wire_end_q <= '0;
    end else if (start_seen_q) begin
      wire_on_q  <= 1'b1;
      wire_end_q <= wire_gap_late ? wire_sum : tx_txsel_busy_end;
    end else if (!wire_late) begin
      wire_on_q <= 1'b0;
    end
  end

  function automatic gg_etime_t pick_time(gg_etime_t idle_value, gg_etime_t end_value,
                                          gg_etime_t now_value);
    return pick_idle ? idle_value : (pick_end ? end_value : now_value);
  endfunction

  function automatic logic pick_flag(logic idle_value, logic end_value, logic now_value);
    return pick_idle ? idle_value : (pick_end ? end_value : now_value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= 1'b0;
    end else begin
      window_q <= !port_busy_q || !gg_etime_after(port_end_q, window_edge_q);
    end
  end

  // Per class: eligibility, the time left to the gate close and the frame
  // time, all at J
  logic [NUM_CLASSES-1:0] elig_ok_q;
  logic [NUM_CLASSES-1:0] oversize_q;
  gg_etime_t close_left_q[NUM_CLASSES];
  gg_etime_t close_wire_q[NUM_CLASSES];
  gg_etime_t close_q[NUM_CLASSES];
  gg_time_t duration_q[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] gates_q;
  logic [NUM_CLASSES-1:0] never_q;
  logic in_entry_q;
  logic wire_judged_q;
  logic entry_bounded_q;
  logic walk_ok_q;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_judge
    gg_len_t len_in;
    logic [LEN_W:0] wire_bytes;
    logic [LEN_W+TPB_COARSE_W:0] duration_product;
    gg_time_t duration_in;
    gg_etime_t elig_in;

    assign len_in = qm_txsel_head[c].len;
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
        oversize_q[c] <= tas_max_sdu[c] != '0 && len_in > tas_max_sdu[c];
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
          close_q[c] <= tas_close[c] - HOLD_TIME;
        end
      end
    end else begin : g_no_gate
      assign duration_q[c]   = '0;
      assign close_left_q[c] = '0;
      assign close_wire_q[c] = '0;
      assign close_q[c]      = '0;

      logic unused_duration;
      assign unused_duration = ^{duration_in, lead_hold_q, end_hold_q, now_hold_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gates_q         <= '0;
      never_q         <= '0;
      in_entry_q      <= 1'b0;
      wire_judged_q   <= 1'b0;
      entry_bounded_q <= 1'b0;
      walk_ok_q       <= 1'b0;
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
      wire_judged_q <= wire_late;
      entry_bounded_q <= tas_entry_bounded;
      walk_ok_q <= tas_valid;
    end
  end

  // Qualify and pick by strict priority
  logic [NUM_CLASSES-1:0] class_ok;
  logic [NUM_CLASSES-1:0] gate_ok;
  gg_class_t winner;
  logic any_ok;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_qualify
    logic fits;

    // The gate is judged only while J lies in the current entry
    assign fits = never_q[c] || (!close_left_q[c][ETIME_W-1] &&
        close_left_q[c] >= ETIME_W'(duration_q[c]) && (!wire_judged_q ||
        (!close_wire_q[c][ETIME_W-1] && close_wire_q[c] >= ETIME_W'(duration_q[c]))));
    assign gate_ok[c] = gates_q[c] && (!entry_bounded_q || in_entry_q) && fits;
    assign class_ok[c] = head_q[c].valid && (oversize_q[c] ||
        (elig_ok_q[c] && credit_ok[c] && gate_ok[c]));
  end

  always_comb begin
    winner = '0;
    any_ok = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_ok[c]) begin
        winner = gg_class_t'(c);
        any_ok = 1'b1;
      end
    end
  end

  // Commit
  logic [GAP_W-1:0] gap_q;
  logic [1:0] started_q;
  logic commit;

  // J, the wire end and the credit see a frame's start or drop two cycles
  // after the pending flag clears, so no commit is made in those cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
    end else begin
      started_q <= {started_q[0], tx_txsel_started || tx_txsel_dropped};
    end
  end

  assign commit = !pending_q && started_q == '0 && tx_txsel_ready && gap_q == GAP_W'(GAP_CYCLES) &&
      window_q && walk_ok_q && any_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (commit) begin
      gap_q <= '0;
    end else if (gap_q != GAP_W'(GAP_CYCLES)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= 1'b0;
      pending_class_q <= '0;
    end else if (commit) begin
      pending_q       <= 1'b1;
      pending_class_q <= winner;
    end else if (tx_txsel_started || tx_txsel_dropped) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txsel_qm_deq_valid <= 1'b0;
      txsel_qm_deq       <= '0;
    end else begin
      txsel_qm_deq_valid <= commit;
      if (commit) begin
        txsel_qm_deq <= '{tclass: winner, shaped_queue: head_q[winner].shaped_queue};
      end
    end
  end

  // Start window. The latest start is formed in the cycle after the commit,
  // to keep the subtract off the priority pick, so the window reaches gg_tx
  // one cycle after the dequeue. The copy comes from gg_qm later still.
  logic start_pending_q;
  logic start_drop_q;
  gg_etime_t start_time_q;
  logic start_bounded_q;
  gg_etime_t start_close_q;
  gg_time_t start_duration_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending_q  <= 1'b0;
      start_drop_q     <= 1'b0;
      start_time_q     <= '0;
      start_bounded_q  <= 1'b0;
      start_close_q    <= '0;
      start_duration_q <= '0;
    end else begin
      start_pending_q <= commit;
      if (commit) begin
        start_drop_q     <= oversize_q[winner];
        start_time_q     <= head_q[winner].elig;
        start_bounded_q  <= !never_q[winner];
        start_close_q    <= close_q[winner];
        start_duration_q <= duration_q[winner];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txsel_tx_start_valid   <= 1'b0;
      txsel_tx_start_drop    <= 1'b0;
      txsel_tx_start_time    <= '0;
      txsel_tx_start_bounded <= 1'b0;
      txsel_tx_start_latest  <= '0;
    end else begin
      txsel_tx_start_valid <= start_pending_q;
      if (start_pending_q) begin
        txsel_tx_start_drop    <= start_drop_q;
        txsel_tx_start_time    <= start_time_q;
        txsel_tx_start_bounded <= start_bounded_q;
        txsel_tx_start_latest  <= start_close_q - ETIME_W'(start_duration_q);
      end
    end
  end

endmodule
