// VLAN tag edit and output register of one transmit port.
// We cut each source beat into 4-byte halves and push them into a small half
// queue, adding the tag half after bytes 0..11, dropping the received tag
// half, or replacing it. Output beats are popped two halves at a time, so a
// 4-byte shift costs no extra pass, and the first beat of a frame waits for
// its start permission.
module gg_tx_vlan
  import gg_pkg::*;
  import gg_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic [BEAT_W-1:0] beat_data,
    input  logic              beat_first,
    input  logic              beat_edit,
    input  logic              beat_last,
    input  logic              beat_two_halves,

    input  logic     edit_valid,
    input  gg_edit_t edit,
    output logic     edit_pop,

    input  logic              start_ok,
    input  logic [KEEP_W-1:0] last_keep,
    output logic              start_release,

    output logic              m_tvalid,
    input  logic              m_tready,
    output logic [BEAT_W-1:0] m_tdata,
    output logic [KEEP_W-1:0] m_tkeep,
    output logic              m_tlast,
    output logic              out_first
);

  localparam int HALF_W = BEAT_W / 2;
  localparam int DEPTH = 8;
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int IDX_W = $clog2(DEPTH);

  typedef struct packed {
    logic [HALF_W-1:0] data;
    logic first;
    logic last;
  } half_t;

  half_t queue_q[DEPTH];
  logic [CNT_W-1:0] count_q;

  half_t push_half[4];
  logic [1:0] push_cnt;
  logic push;
  logic [1:0] pop_cnt;
  logic pop;
  logic beat_formed;
  logic start_room;
  logic load;
  logic [HALF_W-1:0] tag_half;
  logic dei;

  // Tag half, bytes 12..15 of the sent frame
  assign dei = edit.yellow || (edit.mode == EDIT_REWRITE && beat_data[HALF_W+20]);
  assign tag_half = {edit.vid[7:0], edit.pcp, dei, edit.vid[11:8], 8'h00, 8'h81};

  // Halves of one source beat
  always_comb begin
    push_half[0] = '{data: beat_data[HALF_W-1:0], first: beat_first, last: 1'b0};
    push_half[1] = '{data: beat_data[BEAT_W-1:HALF_W], first: 1'b0, last: beat_last};
    push_half[2] = '0;
    push_half[3] = '0;
    push_cnt = beat_two_halves ? 2'd2 : 2'd1;
    if (!beat_two_halves) begin
      push_half[0].last = beat_last;
    end
    if (beat_edit) begin
      unique case (edit.mode)
        EDIT_INSERT: begin
          push_half[1] = '{data: tag_half, first: 1'b0, last: 1'b0};
          push_half[2] = '{data: beat_data[BEAT_W-1:HALF_W], first: 1'b0, last: beat_last};
          push_cnt = 2'd3;
        end
        EDIT_STRIP: begin
          push_half[0].last = beat_last;
          push_cnt = 2'd1;
        end
        EDIT_REWRITE: begin
          push_half[1].data = tag_half;
        end
        default: begin
        end
      endcase
    end
  end

  // Three halves may be pushed, so we accept a beat only with three free slots
  assign beat_ready = edit_valid && count_q <= CNT_W'(DEPTH - 3);
  assign push = beat_valid && beat_ready;
  assign edit_pop = push && beat_last;

  // Output beat
  assign beat_formed = count_q != '0 && (queue_q[0].last || count_q >= CNT_W'(2));
  // A stripped tag leaves a one-half gap behind the first beat, so we release
  // such a frame only with three halves queued or its end in sight. The edit
  // record at the head still belongs to the released frame while its second
  // beat is not pushed.
  always_comb begin
    start_room = count_q >= CNT_W'(3) ||
        (count_q == CNT_W'(2) && edit_valid && edit.mode != EDIT_STRIP);
    for (int i = 0; i < 3; i++) begin
      if (CNT_W'(i) < count_q && queue_q[i].last) begin
        start_room = 1'b1;
      end
    end
  end

  assign load = beat_formed && (!m_tvalid || m_tready) &&
      (!queue_q[0].first || (start_ok && start_room));
  assign pop = load;
  assign pop_cnt = queue_q[0].last ? 2'd1 : 2'd2;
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
      m_tdata   <= queue_q[0].last ? {{HALF_W{1'b0}}, queue_q[0].data} :
          {queue_q[1].data, queue_q[0].data};
      m_tlast <= queue_q[0].last || queue_q[1].last;
      m_tkeep <= (queue_q[0].last || queue_q[1].last) ? last_keep : '1;
      out_first <= queue_q[0].first;
    end
  end

  // Half queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push || pop) begin
      count_q <= count_q - (pop ? CNT_W'(pop_cnt) : '0) + (push ? CNT_W'(push_cnt) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (push || pop) begin
      for (int i = 0; i < DEPTH; i++) begin
        logic [CNT_W:0] src;
        logic [CNT_W:0] slot;
        src  = (CNT_W + 1)'(i) + (pop ? (CNT_W + 1)'(pop_cnt) : '0);
        slot = (CNT_W + 1)'(i) - ((CNT_W + 1)'(count_q) - (pop ? (CNT_W + 1)'(pop_cnt) : '0));
        if (src < (CNT_W + 1)'(count_q)) begin
          queue_q[i] <= queue_q[src[IDX_W-1:0]];
        end else if (push && slot < (CNT_W + 1)'(push_cnt)) begin
          queue_q[i] <= push_half[slot[1:0]];
        end
      end
    end
  end

endmodule
