// Receive port. We pack four 64-bit beats into a 256-bit word and stage the words in a small
// ring until gg_bm takes the cell's write op, taking each new cell from a queue of pre-allocated
// cells so that a cell start never waits. The header is parsed on the fly, and at the last beat
// the frame's record is closed and held until the write op of its last cell has been granted.
// On a pMAC interface the frame arrives in fragments, and one that took longer than the port's
// reception time limit is dropped. On a network port with cut-through enabled gg_rx_cut also
// sends a header item once the first cell is complete, publishes the write frontier and ends a
// frame that outlasts the reception bound.
module gg_rx
  import gg_pkg::*;
#(
    parameter int PORT_ID = 0,
    parameter bit HOST = 1'b0,
    parameter bit PMAC = 1'b0,
    parameter bit EN_CUT = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input gg_cfg_t csr_rx_cfg,
    input logic csr_dcmd_valid,
    input gg_cmd_t csr_dcmd,
    input gg_time_t tb_now,
    input gg_ptp_time_t tb_ptp_now,
    input gg_cut_cfg_t csr_cut_cfg,
    input logic [TPB_W-1:0] txsel_rx_tpb,

    input  logic              s_tvalid,
    output logic              s_tready,
    input  logic [BEAT_W-1:0] s_tdata,
    input  logic [KEEP_W-1:0] s_tkeep,
    input  logic              s_tlast,
    input  logic              s_tuser,
    input  logic [  PORT_W:0] s_tdest,

    output logic       rx_bm_alloc_req,
    input  logic       bm_rx_alloc_gnt,
    input  logic       bm_rx_alloc_ok,
    input  gg_cell_t   bm_rx_alloc_cell,
    output logic       rx_bm_wr_req,
    output gg_wr_req_t rx_bm_wr,
    input  logic       bm_rx_wr_gnt,
    output gg_word_t   rx_bm_wr_data,

    output logic    rx_psfp_last,
    output logic    rx_psfp_eof_valid,
    input  logic    psfp_rx_eof_ready,
    output gg_eof_t rx_psfp_eof,

    output logic       rx_tb_ts_valid,
    output gg_ts_evt_t rx_tb_ts,

    output gg_frontier_t rx_tx_frontier,
    output logic         rx_csr_bound_evt
);

  localparam int RING_DEPTH = 8;
  localparam int RING_W = $clog2(RING_DEPTH);
  localparam int OPQ_DEPTH = 8;
  localparam int EOFQ_DEPTH = RX_RECORD_DEPTH;
  localparam int SPARE_DEPTH = 2;
  localparam int BEATS_PER_WORD = WORD_W / BEAT_W;
  localparam int BEAT_IDX_W = LEN_W - 3;
  localparam int TAG_W = CELL_CNT_W + 2;
  localparam bit CUT_UNIT = EN_CUT && !HOST && !PMAC;
  localparam int HEADER_BEAT = CELL_BYTES / (BEAT_W / 8) - 1;
  localparam int LANE_W = $clog2(BEATS_PER_WORD);
  localparam int VLAN_TAG_BYTES = 4;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    gg_eof_t eof;
  } eof_entry_t;

  function automatic logic [7:0] beat_byte(logic [BEAT_W-1:0] beat, int index);
    return beat[8*index+:8];
  endfunction

  logic unused_cfg;

  // Only the port's own enable bit is used
  assign unused_cfg = ^{
          csr_rx_cfg.age_period, csr_rx_cfg.time_incr, csr_rx_cfg.ptp_incr, csr_cut_cfg
      };

  // Beat acceptance
  // After the reception bound has ended a frame, its remaining beats are accepted and dropped
  // up to tlast.
  logic ready_q;
  logic drain_q;
  logic bound_end;
  logic beat_in;
  logic beat_take;
  logic last_take;
  logic eof_push;
  logic header_push;
  logic record_push;

  assign s_tready = ready_q;
  assign beat_in = s_tvalid && ready_q;
  assign beat_take = beat_in && !drain_q && !bound_end;
  assign last_take = beat_take && s_tlast;
  assign eof_push = last_take || bound_end;
  assign record_push = eof_push || header_push;
  assign rx_psfp_last = record_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (bound_end) begin
      drain_q <= !(beat_in && s_tlast);
    end else if (beat_in && s_tlast) begin
      drain_q <= 1'b0;
    end
  end

  // Frame position
  logic in_frame_q;
  logic [BEAT_IDX_W-1:0] beat_idx_q;
  gg_len_t byte_count_q;
  logic [BEAT_IDX_W-1:0] beat_idx;
  logic [LANE_W-1:0] lane;
  logic [1:0] word_in_cell;
  logic cell_start;
  logic [3:0] keep_bytes;
  logic [LEN_W:0] byte_total;
  gg_len_t frame_len;
  gg_len_t len_base;
  logic [LEN_W-3:0] len_high;
  logic [LEN_W-3:0] len_high_next;
  logic [LEN_W:0] len_full;
  logic [3:0] len_low;
  logic [LEN_W:0] max_len;
  logic over_high;
  logic over_high_next;
  logic at_high;
  logic at_high_next;
  logic over_low;

  assign beat_idx = in_frame_q ? beat_idx_q : '0;
  assign lane = beat_idx[LANE_W-1:0];
  assign word_in_cell = beat_idx[LANE_W+:2];
  assign cell_start = beat_idx[LANE_W+1:0] == '0;

  always_comb begin
    keep_bytes = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      keep_bytes = keep_bytes + 4'(s_tkeep[i]);
    end
    if (!s_tlast) begin
      keep_bytes = 4'(KEEP_W);
    end
  end

  // The length is a carry-select add. The high part, its increment and their compares with the
  // maximum come from registers, so only three low bits and a select wait for tkeep, which
  // arrives late in the cycle.
  assign len_base = in_frame_q ? byte_count_q : '0;
  assign len_high = {1'b0, len_base[LEN_W-1:3]};
  assign len_high_next = len_high + 1'b1;
  assign len_low = {1'b0, len_base[2:0]} + keep_bytes;
  assign byte_total = {len_low[3] ? len_high_next : len_high, len_low[2:0]};
  assign frame_len = byte_total[LEN_W] ? '1 : byte_total[LEN_W-1:0];
  assign max_len = (LEN_W + 1)'(csr_rx_cfg.max_frame_len);
  assign over_high = len_high > max_len[LEN_W:3];
  assign over_high_next = len_high_next > max_len[LEN_W:3];
  assign at_high = len_high == max_len[LEN_W:3];
  assign at_high_next = len_high_next == max_len[LEN_W:3];
  assign len_full = {len_high_next, len_base[2:0]};

  // Storage decisions
  logic storing_q;
  logic nobuf_q;
  logic oversize_q;
  logic cell_open_q;
  logic cell_open_next;
  logic frame_first;
  logic cell_end;
  logic next_want;
  logic first_take;
  logic next_take;
  logic storing_now;
  logic over_now;
  logic nobuf_now;
  logic store;
  logic take_spare;
  logic close_store;
  logic close_drop;
  logic push_word;
  logic push_op;
  logic spare_empty;
  gg_cell_t spare_cell;
  logic [1:0] spare_count;
  logic spare_full;

  // The first cell is taken at the first beat. Every further cell is taken at the last beat of
  // the cell before, so that the write op of that cell can carry the link. No further cell is
  // taken once the frame has reached max_frame_len, because the next beat would be oversize.
  assign frame_first = !in_frame_q;
  assign cell_end = lane == LANE_W'(BEATS_PER_WORD - 1) && word_in_cell == 2'd3;
  assign storing_now = in_frame_q ? storing_q : 1'b1;
  assign over_low = len_low[2:0] > max_len[2:0];
  assign over_now = len_low[3] ? over_high_next || (at_high_next && over_low) :
      over_high || (at_high && over_low);
  assign nobuf_now = storing_now && !over_now &&
      (frame_first ? spare_empty : cell_start && !cell_open_q);
  assign store = beat_take && storing_now && !over_now && !nobuf_now;
  assign first_take = store && frame_first;
  assign next_want = store && cell_end && !s_tlast && len_full < max_len;
  assign next_take = next_want && !spare_empty;
  assign take_spare = first_take || next_take;
  assign close_store = store && (s_tlast || cell_end);
  assign close_drop = cell_open_q && ((beat_take && over_now) || bound_end);
  // A cell taken ahead that gets no beat still gets a write op of one word
  assign push_word = (store && (s_tlast || lane == LANE_W'(BEATS_PER_WORD - 1))) ||
      (close_drop && (lane != '0 || word_in_cell == 2'd0));
  assign push_op = close_store || close_drop;
  assign cell_open_next = next_take || (first_take && !push_op) || (cell_open_q && !push_op);

  // Cells of the frame
  gg_cell_t head_cell_q;
  gg_cell_t cur_cell_q;
  logic frame_cut_q;
  logic frame_cut;
  logic [CELL_CNT_W-1:0] cell_cnt_q;
  gg_len_t stored_len_q;
  gg_len_t stored_len;
  logic [CELL_CNT_W-1:0] frame_cells;
  logic [CELL_CNT_W-1:0] cell_cnt_next;
  gg_wr_req_t op_new;

  assign frame_cells   = in_frame_q ? cell_cnt_q : '0;
  assign stored_len    = in_frame_q ? stored_len_q : '0;
  assign cell_cnt_next = frame_cells + CELL_CNT_W'(take_spare);

  // The enable is sampled with the first beat
  assign frame_cut = CUT_UNIT && (in_frame_q ? frame_cut_q : csr_cut_cfg.enable[PORT_ID]);

  always_comb begin
    op_new.cell_index = first_take ? spare_cell : cur_cell_q;
    op_new.next_cell = spare_cell;
    op_new.link_en = next_take;
    op_new.urgent = frame_cut;
    if (close_store) begin
      op_new.words = WORD_CNT_W'(word_in_cell) + 1'b1;
    end else if (word_in_cell == 2'd0 && lane == '0) begin
      op_new.words = WORD_CNT_W'(1);
    end else begin
      op_new.words = WORD_CNT_W'(word_in_cell) + WORD_CNT_W'(lane != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      beat_idx_q <= '0;
      byte_count_q <= '0;
      storing_q <= 1'b0;
      nobuf_q <= 1'b0;
      oversize_q <= 1'b0;
      cell_open_q <= 1'b0;
      head_cell_q <= '0;
      cur_cell_q <= '0;
      frame_cut_q <= 1'b0;
      cell_cnt_q <= '0;
      stored_len_q <= '0;
    end else if (bound_end) begin
      in_frame_q  <= 1'b0;
      cell_open_q <= 1'b0;
    end else if (beat_take) begin
      in_frame_q <= !s_tlast;
      frame_cut_q <= frame_cut;
      if (beat_idx != '1) begin
        beat_idx_q <= beat_idx + 1'b1;
      end
      byte_count_q <= frame_len;
      storing_q <= storing_now && !over_now && !nobuf_now;
      nobuf_q <= (in_frame_q && nobuf_q) || nobuf_now;
      oversize_q <= (in_frame_q && oversize_q) || over_now;
      cell_cnt_q <= cell_cnt_next;
      stored_len_q <= store ? frame_len : stored_len;
      cell_open_q <= cell_open_next;
      if (take_spare) begin
        cur_cell_q <= spare_cell;
      end
      if (first_take) begin
        head_cell_q <= spare_cell;
      end
    end
  end

  // Pre-allocated cells
  logic spare_push;

  assign spare_push = bm_rx_alloc_gnt && bm_rx_alloc_ok;
  // Spares are fetched during initialization too, so every port has its cells when tready rises
  assign rx_bm_alloc_req = spare_count < 2'(SPARE_DEPTH);

  gg_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(SPARE_DEPTH)
  ) u_spare (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (spare_push),
      .push_data(bm_rx_alloc_cell),
      .full     (spare_full),
      .pop      (take_spare),
      .pop_data (spare_cell),
      .empty    (spare_empty),
      .count    (spare_count)
  );

  // Word assembly and ring
  logic [BEATS_PER_WORD-1:0][BEAT_W-1:0] acc_q;
  logic [BEATS_PER_WORD-1:0][BEAT_W-1:0] word_new;
  gg_word_t ring_q[RING_DEPTH];
  logic [RING_W-1:0] ring_wr_ptr_q;
  logic [RING_W-1:0] ring_rd_ptr_q;
  logic [RING_W:0] ring_count_q;
  logic [RING_W:0] ring_count_next;
  logic ring_pop;

  always_comb begin
    word_new = acc_q;
    if (store) begin
      word_new[lane] = s_tdata;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      acc_q[lane] <= s_tdata;
    end
    if (push_word) begin
      ring_q[ring_wr_ptr_q] <= word_new;
    end
  end

  // Write ops
  logic opq_empty;
  logic opq_full;
  logic [$clog2(OPQ_DEPTH+1)-1:0] opq_count;
  logic [WORD_CNT_W-1:0] drive_left_q;
  logic wr_take;
  logic [TAG_W-1:0] ops_pushed_q;
  logic [TAG_W-1:0] ops_granted_q;
  gg_word_t wr_data_q;

  assign rx_bm_wr_req = !opq_empty && drive_left_q == '0;
  assign wr_take = rx_bm_wr_req && bm_rx_wr_gnt;
  assign ring_pop = wr_take || drive_left_q != '0;
  assign ring_count_next = ring_count_q + (RING_W + 1)'(push_word) - (RING_W + 1)'(ring_pop);

  gg_fifo #(
      .WIDTH($bits(gg_wr_req_t)),
      .DEPTH(OPQ_DEPTH)
  ) u_opq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_op),
      .push_data(op_new),
      .full     (opq_full),
      .pop      (wr_take),
      .pop_data (rx_bm_wr),
      .empty    (opq_empty),
      .count    (opq_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_ptr_q <= '0;
      ring_rd_ptr_q <= '0;
      ring_count_q  <= '0;
      drive_left_q  <= '0;
      ops_pushed_q  <= '0;
      ops_granted_q <= '0;
    end else begin
      if (push_word) begin
        ring_wr_ptr_q <= ring_wr_ptr_q + 1'b1;
      end
      if (ring_pop) begin
        ring_rd_ptr_q <= ring_rd_ptr_q + 1'b1;
      end
      ring_count_q <= ring_count_next;
      if (wr_take) begin
        drive_left_q  <= rx_bm_wr.words - 1'b1;
        ops_granted_q <= ops_granted_q + 1'b1;
      end else if (drive_left_q != '0) begin
        drive_left_q <= drive_left_q - 1'b1;
      end
      if (push_op) begin
        ops_pushed_q <= ops_pushed_q + 1'b1;
      end
    end
  end

  // Word k of a granted op leaves the ring in cycle T+k and is on the bus in cycle T+1+k
  always_ff @(posedge clk) begin
    if (ring_pop) begin
      wr_data_q <= ring_q[ring_rd_ptr_q];
    end
  end

  assign rx_bm_wr_data = wr_data_q;

  // Header parse
  gg_hdr_t hdr_q;
  gg_hdr_t hdr_new;
  logic [ETYPE_W-1:0] tpid;
  logic [ETYPE_W-1:0] inner_type;

  always_comb begin
    hdr_new = in_frame_q ? hdr_q : '0;
    tpid = {beat_byte(s_tdata, 4), beat_byte(s_tdata, 5)};
    inner_type = {beat_byte(s_tdata, 0), beat_byte(s_tdata, 1)};
    case (beat_idx)
      BEAT_IDX_W'(0): begin
        hdr_new.da = {
          beat_byte(s_tdata, 0),
          beat_byte(s_tdata, 1),
          beat_byte(s_tdata, 2),
          beat_byte(s_tdata, 3),
          beat_byte(s_tdata, 4),
          beat_byte(s_tdata, 5)
        };
        hdr_new.sa[47:32] = {beat_byte(s_tdata, 6), beat_byte(s_tdata, 7)};
      end
      BEAT_IDX_W'(1): begin
        hdr_new.sa[31:0] = {
          beat_byte(s_tdata, 0), beat_byte(s_tdata, 1), beat_byte(s_tdata, 2), beat_byte(s_tdata, 3)
        };
        if (tpid == ETYPE_VLAN) begin
          hdr_new.vlan_tagged = 1'b1;
          hdr_new.pcp = beat_byte(s_tdata, 6) [7:5];
          hdr_new.dei = beat_byte(s_tdata, 6) [4];
          hdr_new.vid = {beat_byte(s_tdata, 6) [3:0], beat_byte(s_tdata, 7)};
        end else if (tpid == ETYPE_RTAG) begin
          hdr_new.rtag = 1'b1;
        end else begin
          hdr_new.etype = tpid;
          hdr_new.ptp_msg_type = beat_byte(s_tdata, 6) [3:0];
        end
      end
      BEAT_IDX_W'(2): begin
        if (hdr_new.vlan_tagged && inner_type == ETYPE_RTAG) begin
          hdr_new.rtag = 1'b1;
          hdr_new.rtag_seq = {beat_byte(s_tdata, 4), beat_byte(s_tdata, 5)};
          hdr_new.etype = {beat_byte(s_tdata, 6), beat_byte(s_tdata, 7)};
        end else if (hdr_new.vlan_tagged) begin
          hdr_new.etype = inner_type;
          hdr_new.ptp_msg_type = beat_byte(s_tdata, 2) [3:0];
        end else if (hdr_new.rtag) begin
          hdr_new.rtag_seq = inner_type;
          hdr_new.etype = {beat_byte(s_tdata, 2), beat_byte(s_tdata, 3)};
          hdr_new.ptp_msg_type = beat_byte(s_tdata, 4) [3:0];
        end
      end
      BEAT_IDX_W'(3): begin
        if (hdr_new.vlan_tagged && hdr_new.rtag) begin
          hdr_new.ptp_msg_type = beat_byte(s_tdata, 0) [3:0];
        end
      end
      BEAT_IDX_W'(5): begin
        if (!hdr_new.vlan_tagged && !hdr_new.rtag) begin
          hdr_new.ptp_seq_id = {beat_byte(s_tdata, 4), beat_byte(s_tdata, 5)};
        end
      end
      BEAT_IDX_W'(6): begin
        case ({
          hdr_new.vlan_tagged, hdr_new.rtag
        })
          2'b10:   hdr_new.ptp_seq_id = {beat_byte(s_tdata, 0), beat_byte(s_tdata, 1)};
          2'b01:   hdr_new.ptp_seq_id = {beat_byte(s_tdata, 2), beat_byte(s_tdata, 3)};
          2'b11:   hdr_new.ptp_seq_id = {beat_byte(s_tdata, 6), beat_byte(s_tdata, 7)};
          default: ;
        endcase
      end
      default: ;
    endcase
    hdr_new.ptp = hdr_new.etype == ETYPE_PTP;
  end

  // Arrival stamps and host destination
  gg_time_t arrival_q;
  gg_ptp_time_t ptp_arrival_q;
  logic [PORT_W:0] tdest_q;
  gg_time_t arrival;
  gg_ptp_time_t ptp_arrival;
  logic [PORT_W:0] tdest;

  assign arrival = in_frame_q ? arrival_q : tb_now;
  assign ptp_arrival = in_frame_q ? ptp_arrival_q : tb_ptp_now;
  assign tdest = !HOST ? '0 : (in_frame_q ? tdest_q : s_tdest);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q <= '0;
      arrival_q <= '0;
      ptp_arrival_q <= '0;
      tdest_q <= '0;
    end else if (beat_take) begin
      hdr_q <= hdr_new;
      arrival_q <= arrival;
      ptp_arrival_q <= ptp_arrival;
      tdest_q <= tdest;
    end
  end

  // Reception time limit
  logic limit_hit;

  if (PMAC) begin : g_limit
    logic [PMAC_LIMIT_W-1:0] limit_ns_q;
    gg_time_t deadline_q;
    gg_time_t deadline_left;
    logic expired_q;
    logic limit_write;
    assign limit_write = csr_dcmd_valid && csr_dcmd.op == CMD_WRITE &&
        csr_dcmd.table_id == TBL_PREEMPT && csr_dcmd.index == CMD_INDEX_W'(PORT_ID);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit_ns_q <= PMAC_LIMIT_RESET;
      end else if (limit_write) begin
        limit_ns_q <= csr_dcmd.data[PMAC_LIMIT_LSB+:PMAC_LIMIT_W];
      end
    end

    // The deadline is a + limit, fixed at the first beat. A frame held across the wrap of local
    // time would compare wrong at its last beat, so we test every cycle and keep the result.
    assign deadline_left = deadline_q - tb_now;
    assign limit_hit = in_frame_q && (expired_q || deadline_left[TIME_W-1]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deadline_q <= '0;
        expired_q  <= 1'b0;
      end else begin
        if (beat_take && !in_frame_q) begin
          deadline_q <= tb_now + TIME_W'({limit_ns_q, TIME_FRAC_W'(0)});
        end
        if (beat_take && !in_frame_q) begin
          expired_q <= 1'b0;
        end else if (in_frame_q) begin
          expired_q <= limit_hit;
        end
      end
    end
  end else begin : g_no_limit
    logic unused_dcmd;

    assign unused_dcmd = ^{csr_dcmd_valid, csr_dcmd};
    assign limit_hit   = 1'b0;
  end

  // Records
  // A header item and an end-of-frame record share the record queue, so the header item of a
  // frame leaves after the record of the frame before and ahead of its own.
  gg_eof_t eof_new;
  gg_eof_t header_new;
  gg_eof_t record_new;
  logic announced_q;
  logic [TAG_W-1:0] record_tag;
  eof_entry_t eof_head;
  logic runt;
  logic [LEN_W:0] hdr_bytes;
  logic eofq_empty;
  logic eofq_full;
  logic eofq_pop;
  logic [$clog2(EOFQ_DEPTH+1)-1:0] eofq_count;
  logic eof_release;
  logic [TAG_W-1:0] tag_lag;

  assign hdr_bytes = (LEN_W + 1)'(HDR_MIN_BYTES) +
      (hdr_new.vlan_tagged ? (LEN_W + 1)'(VLAN_TAG_BYTES) : '0) +
      (hdr_new.rtag ? (LEN_W + 1)'(RTAG_BYTES) : '0);
  assign runt = byte_total < hdr_bytes;

  always_comb begin
    eof_new = '0;
    eof_new.port = PORT_W'(PORT_ID);
    eof_new.cell_cnt = cell_cnt_next;
    if (frame_cells != '0 || take_spare) begin
      eof_new.head_cell = first_take ? spare_cell : head_cell_q;
      eof_new.tail_cell = take_spare ? spare_cell : cur_cell_q;
    end
    eof_new.len = bound_end ? stored_len : frame_len;
    eof_new.arrival = arrival;
    eof_new.t_eof = tb_now;
    eof_new.hdr = hdr_new;
    if (!hdr_new.ptp) begin
      eof_new.hdr.ptp_msg_type = '0;
      eof_new.hdr.ptp_seq_id   = '0;
    end
    eof_new.direct = tdest[PORT_W];
    eof_new.direct_port = tdest[PORT_W-1:0];
    eof_new.pmac = PMAC;
    eof_new.announced = in_frame_q && announced_q;

    // Reasons in priority order
    if (bound_end || s_tuser) begin
      eof_new.drop = DROP_RX_ERROR;
    end else if ((in_frame_q && oversize_q) || over_now) begin
      eof_new.drop = DROP_RX_OVERSIZE;
    end else if (runt) begin
      eof_new.drop = DROP_RX_RUNT;
    end else if ((in_frame_q && nobuf_q) || nobuf_now) begin
      eof_new.drop = DROP_RX_NOBUF;
    end else if (limit_hit) begin
      eof_new.drop = DROP_RX_PMAC_LIMIT;
    end else begin
      eof_new.drop = DROP_NONE;
    end
  end

  assign record_new = header_push ? header_new : eof_new;
  assign record_tag = ops_pushed_q + TAG_W'(push_op);

  gg_fifo #(
      .WIDTH($bits(eof_entry_t)),
      .DEPTH(EOFQ_DEPTH)
  ) u_eofq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data({record_tag, record_new}),
      .full     (eofq_full),
      .pop      (eofq_pop),
      .pop_data (eof_head),
      .empty    (eofq_empty),
      .count    (eofq_count)
  );

  // The record waits until the grant count has reached the op count it was tagged with
  assign tag_lag = ops_granted_q - eof_head.tag;
  assign eof_release = !eofq_empty && !tag_lag[TAG_W-1];
  assign rx_psfp_eof_valid = eof_release;
  assign rx_psfp_eof = eof_head.eof;
  assign eofq_pop = eof_release && psfp_rx_eof_ready;

  // Staging room
  logic ready_next;

  assign ready_next = init_done && ring_count_next < (RING_W + 1)'(RING_DEPTH) &&
      (opq_count + $bits(
      opq_count
  )'(push_op) - $bits(
      opq_count
  )'(wr_take)) < $bits(
      opq_count
  )'(OPQ_DEPTH) && (eofq_count + $bits(
      eofq_count
  )'(record_push) - $bits(
      eofq_count
  )'(eofq_pop)) < $bits(
      eofq_count
  )'(EOFQ_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_next;
    end
  end

  // Cut-through
  // The frontier shows a frame ended as soon as it stops being stored, which for an oversize
  // frame, a missing cell or the bound is long before its record. Started copies then end at
  // once instead of waiting for bytes that will never be written.
  logic frontier_load;
  logic front_end;
  gg_len_t front_len;
  logic front_error;

  assign front_end = storing_now && cell_cnt_next != '0 &&
      (eof_push || (beat_take && (over_now || nobuf_now)));
  assign front_len = store ? frame_len : stored_len;
  assign front_error = !eof_push || eof_new.drop != DROP_NONE;

  gg_rx_cut #(
      .CUT_UNIT   (CUT_UNIT),
      .TAG_W      (TAG_W),
      .HEADER_BEAT(HEADER_BEAT)
  ) u_cut (
      .clk             (clk),
      .rst_n           (rst_n),
      .max_frame_len   (csr_rx_cfg.max_frame_len),
      .txsel_rx_tpb    (txsel_rx_tpb),
      .tb_now          (tb_now),
      .ready_q         (ready_q),
      .in_frame_q      (in_frame_q),
      .beat_take       (beat_take),
      .beat_idx        (beat_idx),
      .frame_cut       (frame_cut),
      .frame_cut_q     (frame_cut_q),
      .first_take      (first_take),
      .next_take       (next_take),
      .spare_cell      (spare_cell),
      .head_cell_q     (head_cell_q),
      .eof_push        (eof_push),
      .eof_new         (eof_new),
      .front_end       (front_end),
      .front_len       (front_len),
      .front_error     (front_error),
      .record_tag      (record_tag),
      .ops_pushed_q    (ops_pushed_q),
      .ops_granted_q   (ops_granted_q),
      .wr_take         (wr_take),
      .op_last         (push_op && !op_new.link_en),
      .bound_end       (bound_end),
      .header_push     (header_push),
      .header_new      (header_new),
      .announced_q     (announced_q),
      .frontier_load   (frontier_load),
      .rx_tx_frontier  (rx_tx_frontier),
      .rx_csr_bound_evt(rx_csr_bound_evt)
  );

  // PTP event timestamps
  logic ts_valid_q;
  gg_ts_evt_t ts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_valid_q <= 1'b0;
      ts_q <= '0;
    end else begin
      ts_valid_q <= last_take && eof_new.drop == DROP_NONE && hdr_new.ptp &&
          !hdr_new.ptp_msg_type[3];
      if (last_take) begin
        ts_q.msg_type <= hdr_new.ptp_msg_type;
        ts_q.seq_id <= hdr_new.ptp_seq_id;
        ts_q.ts <= ptp_arrival;
      end
    end
  end

  assign rx_tb_ts_valid = ts_valid_q;
  assign rx_tb_ts = ts_q;

endmodule
