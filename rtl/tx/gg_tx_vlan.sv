// Tag edit and output register of one transmit port.
// We cut each source beat into 2-byte units and push them into a small unit
// queue. Behind the SA the stored VLAN tag and R-TAG units are skipped and the
// sent tags are pushed in their place, so every combination of edits is a
// shift by an even number of bytes. Output beats pop four units at a time, and
// the first beat of a frame waits for its start permission and for enough
// queued units to run to the end without a gap.
module gg_tx_vlan
  import gg_pkg::*;
  import gg_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic [BEAT_W-1:0] beat_data,
    input  logic [       1:0] beat_index,
    input  logic              beat_last,
    input  logic [       2:0] beat_units,

    input  logic     edit_valid,
    input  gg_edit_t edit,
    output logic     edit_pop,

    input  logic              start_ok,
    input  logic              hold,
    input  logic [KEEP_W-1:0] last_keep,
    output logic              start_release,

    output logic              m_tvalid,
    input  logic              m_tready,
    output logic [BEAT_W-1:0] m_tdata,
    output logic [KEEP_W-1:0] m_tkeep,
    output logic              m_tlast,
    output logic              out_first
);

  localparam int DEPTH = 16;
  localparam int PUSH_MAX = 7;
  // A beat gives at most nine units. The list is sized for both pushes and
  // rounded up so that every index the second push can form is in range.
  localparam int LIST_MAX = 16;
  localparam int TAG_UNITS = 5;
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int IDX_W = $clog2(DEPTH);

  typedef struct packed {
    logic [UNIT_W-1:0] data;
    logic first;
    logic last;
  } unit_t;

  unit_t queue_q[DEPTH];
  logic [CNT_W-1:0] count_q;

  // Sent tags
  logic dei;
  logic vlan_out;
  logic [UNIT_W-1:0] tag_unit[TAG_UNITS];
  logic [2:0] tag_cnt;

  assign dei = edit.yellow || (edit.mode == EDIT_REWRITE && beat_data[52]);
  assign vlan_out = edit.mode == EDIT_INSERT || edit.mode == EDIT_REWRITE;

  always_comb begin
    logic [UNIT_W-1:0] rtag[3];
    rtag[0] = {ETYPE_RTAG[7:0], ETYPE_RTAG[15:8]};
    rtag[1] = '0;
    rtag[2] = {edit.seq[7:0], edit.seq[15:8]};
    for (int i = 0; i < TAG_UNITS; i++) begin
      tag_unit[i] = '0;
    end
    tag_cnt = '0;
    if (vlan_out) begin
      tag_unit[0] = {8'h00, 8'h81};
      tag_unit[1] = {edit.vid[7:0], edit.pcp, dei, edit.vid[11:8]};
      tag_cnt = 3'd2;
    end
    if (edit.rtag_send) begin
      for (int i = 0; i < 3; i++) begin
        tag_unit[int'(tag_cnt)+i] = rtag[i];
      end
      tag_cnt = tag_cnt + 3'd3;
    end
  end

  // Units of one source beat after the edit
  unit_t list[LIST_MAX];
  logic [3:0] list_cnt;

  always_comb begin
    logic [2:0] skip_here;
    skip_here = '0;
    if (beat_index == 2'd1) begin
      skip_here = (edit.skip > 3'd2) ? 3'd2 : edit.skip;
    end else if (beat_index == 2'd2 && edit.skip > 3'd2) begin
      skip_here = edit.skip - 3'd2;
    end
    for (int i = 0; i < LIST_MAX; i++) begin
      list[i] = '0;
    end
    list_cnt = '0;
    for (int k = 0; k < UNITS_PER_BEAT; k++) begin
      logic keep;
      keep = 3'(k) < beat_units;
      if (beat_index == 2'd1 && k >= 2 && 3'(k - 2) < skip_here) begin
        keep = 1'b0;
      end
      if (beat_index == 2'd2 && 3'(k) < skip_here) begin
        keep = 1'b0;
      end
      if (keep) begin
        list[list_cnt].data = beat_data[k*UNIT_W+:UNIT_W];
        list_cnt = list_cnt + 1'b1;
      end
      if (beat_index == 2'd1 && k == 1) begin
        for (int t = 0; t < TAG_UNITS; t++) begin
          if (3'(t) < tag_cnt) begin
            list[list_cnt].data = tag_unit[t];
            list_cnt = list_cnt + 1'b1;
          end
        end
      end
    end
    list[0].first = beat_index == 2'd0;
    for (int i = 0; i < LIST_MAX; i++) begin
      if (4'(i + 1) == list_cnt) begin
        list[i].last = beat_last;
      end
    end
  end

  // Push, in two cycles when the beat gains more units than one push takes
  logic split_q;
  logic room;
  logic push;
  logic consume;
  logic two_pushes;
  logic [3:0] push_cnt;
  logic [1:0] pushed_q;

  assign two_pushes = list_cnt > 4'(PUSH_MAX);
  assign room = edit_valid && count_q <= CNT_W'(DEPTH - PUSH_MAX);
  assign push = beat_valid && room;
  assign beat_ready = room && (split_q || !two_pushes);
  assign consume = beat_valid && beat_ready;
  assign edit_pop = consume && beat_last;
  assign push_cnt = split_q ? list_cnt - 4'(PUSH_MAX) : (two_pushes ? 4'(PUSH_MAX) : list_cnt);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q  <= 1'b0;
      pushed_q <= '0;
    end else begin
      if (push) begin
        split_q <= !split_q && two_pushes;
      end
      if (consume) begin
        pushed_q <= beat_last ? '0 : ((pushed_q == 2'd3) ? pushed_q : pushed_q + 1'b1);
      end
    end
  end

  // Output beat, up to the end of its frame
  logic [2:0] pop_cnt;
  logic pop;
  logic end_in_beat;
  logic beat_formed;
  logic end_queued;
  logic [UNIT_CNT_W-1:0] need;
  logic start_room;
  logic load;

  always_comb begin
    pop_cnt = 3'd4;
    end_in_beat = 1'b0;
    for (int i = UNITS_PER_BEAT - 1; i >= 0; i--) begin
      if (CNT_W'(i) < count_q && queue_q[i].last) begin
        pop_cnt = 3'(i + 1);
        end_in_beat = 1'b1;
      end
    end
    end_queued = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (CNT_W'(i) < count_q && queue_q[i].last) begin
        end_queued = 1'b1;
      end
    end
  end

  // The edit record at the head still belongs to the frame at the queue head
  // while that frame's end is not queued.
  assign need = (pushed_q == 2'd1) ? edit.need_one :
      (pushed_q == 2'd2) ? edit.need_two : UNIT_CNT_W'(UNITS_PER_BEAT);
  assign start_room = end_queued || (edit_valid && count_q >= CNT_W'(need));
  assign beat_formed = count_q >= CNT_W'(UNITS_PER_BEAT) || end_in_beat;

  assign load = beat_formed && (!m_tvalid || m_tready) && !hold &&
      (!queue_q[0].first || (start_ok && start_room));
  assign pop = load;
  assign start_release = load && queue_q[0].first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_tvalid <= 1'b0;
    end else if (!m_tvalid || m_tready) begin
      m_tvalid <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int i = 0; i < UNITS_PER_BEAT; i++) begin
        m_tdata[i*UNIT_W+:UNIT_W] <= (3'(i) < pop_cnt) ? queue_q[i].data : '0;
      end
      m_tlast   <= end_in_beat;
      m_tkeep   <= end_in_beat ? last_keep : '1;
      out_first <= queue_q[0].first;
    end
  end

  // Unit queue. Both next states are formed ahead of tready, which then only
  // picks one of them, to keep the MAC input off the long shift path.
  unit_t queue_pop[DEPTH];
  unit_t queue_hold[DEPTH];
  logic [CNT_W-1:0] count_pop;
  logic [CNT_W-1:0] count_hold;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic [CNT_W:0] src;
      logic [CNT_W:0] slot;
      logic [CNT_W:0] slot_pop;
      queue_hold[i] = queue_q[i];
      slot = (CNT_W + 1)'(i) - (CNT_W + 1)'(count_q);
      if (push && slot < (CNT_W + 1)'(push_cnt)) begin
        queue_hold[i] = list[(split_q?PUSH_MAX : 0)+int'(slot[2:0])];
      end
      queue_pop[i] = queue_q[i];
      src = (CNT_W + 1)'(i) + (CNT_W + 1)'(pop_cnt);
      slot_pop = (CNT_W + 1)'(i) + (CNT_W + 1)'(pop_cnt) - (CNT_W + 1)'(count_q);
      if (src < (CNT_W + 1)'(count_q)) begin
        queue_pop[i] = queue_q[src[IDX_W-1:0]];
      end else if (push && slot_pop < (CNT_W + 1)'(push_cnt)) begin
        queue_pop[i] = list[(split_q?PUSH_MAX : 0)+int'(slot_pop[2:0])];
      end
    end
    count_pop  = count_q - CNT_W'(pop_cnt) + (push ? CNT_W'(push_cnt) : '0);
    count_hold = count_q + (push ? CNT_W'(push_cnt) : '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push || pop) begin
      count_q <= pop ? count_pop : count_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (push || pop) begin
      for (int i = 0; i < DEPTH; i++) begin
        queue_q[i] <= pop ? queue_pop[i] : queue_hold[i];
      end
    end
  end

endmodule
